// Gate-cancel pacing for one session

module szp_egress_cancel
  import szp_pkg::*;
#(
    parameter int unsigned SESSION = 0,
    parameter int unsigned DEPTH   = 4
) (
    input  logic                            clk,
    input  logic                            rst,
           szp_gate_cancel_if.egress        gate_cancel,
    input  logic                     [15:0] gap,
    output logic                            cancel_valid,
    output order_rec_t                      cancel_rec,
    input  logic                            cancel_ready,
    input  logic                            cancel_started
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic                push;
  logic                pop;
  logic                empty;
  logic [        15:0] elapsed;
  logic [RECORD_W-1:0] head;
  logic                unused_full;
  logic [ COUNT_W-1:0] unused_count;
  logic                unused_almost_full;

  // Queue this session's accepted gate cancels
  assign push = gate_cancel.send_valid && gate_cancel.send_session == SESSION_W'(SESSION);
  assign pop  = cancel_valid && cancel_ready;

  szp_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(RECORD_W)
  ) u_queue (
      .clk              (clk),
      .rst              (rst),
      .push             (push),
      .push_data        (gate_cancel.send_rec),
      .full             (unused_full),
      .pop              (pop),
      .pop_data         (head),
      .empty            (empty),
      .count            (unused_count),
      .almost_full_level(COUNT_W'(DEPTH)),
      .almost_full      (unused_almost_full)
  );

  // Count cycles since the last gate cancel started, saturating
  always_ff @(posedge clk) begin
    if (rst) begin
      elapsed <= '1;
    end else if (cancel_started) begin
      elapsed <= 16'd1;
    end else if (elapsed != '1) begin
      elapsed <= elapsed + 1'b1;
    end
  end

  // Offer the next one when its first beat would come a full gap after the last one's
  assign cancel_valid = !empty && elapsed >= gap - 16'd1;
  assign cancel_rec = order_rec_t'(head);

  assign gate_cancel.started[SESSION] = cancel_started;

endmodule
