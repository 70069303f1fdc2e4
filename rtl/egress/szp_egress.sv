// Session egress

module szp_egress
  import szp_pkg::*;
#(
    parameter int unsigned SESSION = 0
) (
    input  logic                              clk,
    input  logic                              rst,
           szp_handoff_if.egress              handoff,
    input  logic                              ord_framed,
    input  logic                              cancel_valid,
    input  order_rec_t                        cancel_rec,
    output logic                              cancel_ready,
    output logic                              window_free,
    output logic                              cancel_started,
    output logic                              stall_hold,
    output logic                              m_ord_tvalid,
    input  logic                              m_ord_tready,
    output logic                 [BEAT_W-1:0] m_ord_tdata,
    output logic                 [KEEP_W-1:0] m_ord_tkeep,
    output logic                              m_ord_tlast,
    output logic                              m_rsp_tvalid,
    input  logic                              m_rsp_tready,
    output logic                 [BEAT_W-1:0] m_rsp_tdata,
    output logic                 [KEEP_W-1:0] m_rsp_tkeep,
    output logic                              m_rsp_tlast
);

  // Size the buffers. Hand-off comes at most 15 cycles after completion, so at most 3 records
  // of a session are still in flight when the hold rises, and a buffer never holds more than
  // HOLD_LEVEL - 1 + IN_FLIGHT decisions. The m_ord buffer has one more entry for a gate cancel.
  localparam int unsigned IN_FLIGHT = 3;
  localparam int unsigned HOLD_LEVEL = 3;
  localparam int unsigned RSP_DEPTH = HOLD_LEVEL - 1 + IN_FLIGHT;
  localparam int unsigned ORD_DEPTH = RSP_DEPTH + 1;
  localparam int unsigned RESERVE_LAST = DECISION_LATENCY - 2;
  localparam int unsigned WINDOW_LAST = RECORD_BEATS + 1;
  localparam int unsigned ORD_COUNT_W = $clog2(ORD_DEPTH + 1);
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_DEPTH + 1);

  logic                   own_handoff;
  logic                   push_ord;
  logic                   push_rsp;
  logic                   insert;
  logic [    STAMP_W-1:0] cycle;
  logic [ RESERVE_LAST:1] reserve;
  logic [    STAMP_W-1:0] lead;
  logic                   cancel_queued;

  logic [ORD_COUNT_W-1:0] ord_count;
  logic                   ord_busy;
  logic                   ord_started;
  logic                   ord_pop;
  logic [RSP_COUNT_W-1:0] rsp_count;
  logic                   rsp_busy;
  logic                   rsp_started;
  logic                   rsp_pop;
  logic                   unused_rsp;

  // Count cycles for launch compares
  always_ff @(posedge clk) begin
    if (rst) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  // Route this session's hand-offs
  assign own_handoff = handoff.valid && (handoff.session == SESSION_W'(SESSION));
  assign push_ord = own_handoff && handoff.accept;
  assign push_rsp = own_handoff && !handoff.accept;

  // Reserve m_ord from framing until the decision says reject. Bit k stands for a launch k
  // cycles ahead, so the window check needs no compare on launch stamps.
  assign lead = handoff.launch - cycle;

  for (genvar offset = 1; offset < RESERVE_LAST; offset++) begin : g_reserve
    always_ff @(posedge clk) begin
      if (rst) begin
        reserve[offset] <= 1'b0;
      end else begin
        reserve[offset] <= reserve[offset+1] && !(push_rsp && lead == STAMP_W'(offset + 1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      reserve[RESERVE_LAST] <= 1'b0;
    end else begin
      reserve[RESERVE_LAST] <= ord_framed;
    end
  end

  // Offer a window when m_ord is free from the next cycle and has no launch reserved before a
  // cancel taken now would end
  assign window_free = !rst && !ord_busy && (reserve[WINDOW_LAST:1] == '0);
  assign cancel_ready = window_free;
  assign insert = cancel_valid && window_free;

  always_ff @(posedge clk) begin
    if (rst) begin
      cancel_queued <= 1'b0;
    end else if (insert) begin
      cancel_queued <= 1'b1;
    end else if (ord_pop) begin
      cancel_queued <= 1'b0;
    end
  end

  // An inserted gate cancel is at the head, so the next start is its first beat
  assign cancel_started = cancel_queued && ord_started;

  // Hold the framers while a buffer could not take every record in flight
  assign stall_hold = (ord_count - ORD_COUNT_W'(cancel_queued) >= ORD_COUNT_W'(HOLD_LEVEL)) ||
      (rsp_count >= RSP_COUNT_W'(HOLD_LEVEL));

  szp_egress_queue #(
      .DEPTH(ORD_DEPTH)
  ) u_ord (
      .clk        (clk),
      .rst        (rst),
      .cycle      (cycle),
      .push       (push_ord),
      .push_rec   (handoff.rec),
      .push_launch(handoff.launch),
      .insert     (insert),
      .insert_rec (cancel_rec),
      .m_tvalid   (m_ord_tvalid),
      .m_tready   (m_ord_tready),
      .m_tdata    (m_ord_tdata),
      .m_tkeep    (m_ord_tkeep),
      .m_tlast    (m_ord_tlast),
      .count      (ord_count),
      .busy       (ord_busy),
      .started    (ord_started),
      .pop        (ord_pop)
  );

  szp_egress_queue #(
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk        (clk),
      .rst        (rst),
      .cycle      (cycle),
      .push       (push_rsp),
      .push_rec   (handoff.rec),
      .push_launch(handoff.launch),
      .insert     (1'b0),
      .insert_rec (cancel_rec),
      .m_tvalid   (m_rsp_tvalid),
      .m_tready   (m_rsp_tready),
      .m_tdata    (m_rsp_tdata),
      .m_tkeep    (m_rsp_tkeep),
      .m_tlast    (m_rsp_tlast),
      .count      (rsp_count),
      .busy       (rsp_busy),
      .started    (rsp_started),
      .pop        (rsp_pop)
  );

  // Only m_ord offers windows to gate cancels
  assign unused_rsp = rsp_busy ^ rsp_pop ^ rsp_started;

endmodule
