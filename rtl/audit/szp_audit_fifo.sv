// Audit FIFO, two records a cycle

module szp_audit_fifo
  import szp_pkg::*;
#(
    parameter int unsigned BANK_DEPTH = 64,
    localparam int unsigned COUNT_W = $clog2(2 * BANK_DEPTH + 1)
) (
    input logic clk,
    input logic rst,

    input  logic [        1:0]                     push_count,
    input  logic [        1:0][AUDIT_RECORD_W-1:0] push_record,
    output logic [COUNT_W-1:0]                     count,

    output logic                      m_aud_tvalid,
    input  logic                      m_aud_tready,
    output logic [  AUDIT_BEAT_W-1:0] m_aud_tdata,
    output logic [AUDIT_BEAT_W/8-1:0] m_aud_tkeep,
    output logic                      m_aud_tlast
);

  localparam int unsigned BANK_COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam int unsigned RECORD_KEEP_W = AUDIT_RECORD_W / 8;

  logic                           write_bank;
  logic                           read_bank;
  logic [1:0]                     bank_push;
  logic [1:0][AUDIT_RECORD_W-1:0] bank_push_data;
  logic [1:0]                     bank_pop;
  // The high-water hold keeps pushes off a full bank, which its checker confirms
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0]                     bank_full;
  logic [1:0]                     bank_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0][AUDIT_RECORD_W-1:0] bank_pop_data;
  logic [1:0]                     bank_empty;
  logic [1:0][  BANK_COUNT_W-1:0] bank_count;

  logic                           beat_load;
  logic                           head_ready;
  logic                           next_ready;
  logic                           beat_valid;
  logic                           beat_pair;
  logic [1:0][AUDIT_RECORD_W-1:0] beat_record;

  // Record k of the stream lives in bank k mod 2
  always_comb begin
    bank_push = '0;
    bank_push_data[0] = write_bank ? push_record[1] : push_record[0];
    bank_push_data[1] = write_bank ? push_record[0] : push_record[1];
    if (push_count != 2'd0) bank_push[write_bank] = 1'b1;
    if (push_count == 2'd2) bank_push[!write_bank] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      write_bank <= 1'b0;
    end else if (push_count == 2'd1) begin
      write_bank <= !write_bank;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    szp_fifo #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(AUDIT_RECORD_W)
    ) u_bank (
        .clk              (clk),
        .rst              (rst),
        .push             (bank_push[bank]),
        .push_data        (bank_push_data[bank]),
        .full             (bank_full[bank]),
        .pop              (bank_pop[bank]),
        .pop_data         (bank_pop_data[bank]),
        .empty            (bank_empty[bank]),
        .count            (bank_count[bank]),
        .almost_full_level('0),
        .almost_full      (bank_almost_full[bank])
    );
  end

  assign count = COUNT_W'(bank_count[0]) + COUNT_W'(bank_count[1]);

  // Fill the output beat from the bank heads in stream order
  assign beat_load = !beat_valid || m_aud_tready;
  assign head_ready = !bank_empty[read_bank];
  assign next_ready = !bank_empty[!read_bank];

  always_comb begin
    bank_pop = '0;
    if (beat_load && head_ready) begin
      bank_pop[read_bank]  = 1'b1;
      bank_pop[!read_bank] = next_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_bank  <= 1'b0;
      beat_valid <= 1'b0;
      beat_pair  <= 1'b0;
    end else if (beat_load) begin
      beat_valid <= head_ready;
      beat_pair  <= head_ready && next_ready;
      if (head_ready && !next_ready) read_bank <= !read_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load && head_ready) begin
      beat_record[0] <= bank_pop_data[read_bank];
      beat_record[1] <= next_ready ? bank_pop_data[!read_bank] : '0;
    end
  end

  // Drive the stream
  assign m_aud_tvalid = beat_valid;
  assign m_aud_tdata  = {beat_record[1], beat_record[0]};
  assign m_aud_tkeep  = {{RECORD_KEEP_W{beat_pair}}, {RECORD_KEEP_W{1'b1}}};
  assign m_aud_tlast  = 1'b1;

endmodule
