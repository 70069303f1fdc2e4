// Audit stream and counters

module szp_audit
  import szp_pkg::*;
#(
    parameter int unsigned NUM_ACCOUNTS = 4096
) (
    input logic clk,
    input logic rst,

    szp_slot_if.unit          slot,
    szp_handoff_if.egress     handoff,
    szp_handoff_if.egress     gate_cancel,
    szp_readback_if.responder readback,

    input logic [    ANOMALY_W-1:0] anomaly,
    input logic [EPOCH_FIELD_W-1:0] epoch,
    input logic [  TIMESTAMP_W-1:0] ptp_time,
    input logic                     commit,
    input logic [EPOCH_FIELD_W-1:0] committed_epoch,

    output logic commit_hold,
    output logic audit_hold,
    output logic init_busy,

    output logic                      m_aud_tvalid,
    input  logic                      m_aud_tready,
    output logic [  AUDIT_BEAT_W-1:0] m_aud_tdata,
    output logic [AUDIT_BEAT_W/8-1:0] m_aud_tkeep,
    output logic                      m_aud_tlast
);

  localparam int unsigned BANK_DEPTH = 56;
  localparam int unsigned COMMIT_DEPTH = 16;
  localparam int unsigned HIGH_WATER = 80;
  localparam int unsigned COMMIT_W = TIMESTAMP_W + EPOCH_FIELD_W + 32 + 32;
  localparam logic [AUDIT_RECORD_W-1:0] COMMIT_FILL = AUDIT_RECORD_W'({AUDIT_COMMIT, COMMIT_W'(0)});
  localparam int unsigned CARRY_DEPTH = 16;
  localparam int unsigned CARRY_ADDR_W = $clog2(CARRY_DEPTH);
  localparam int unsigned STAGE_AUDIT = STAGE_HANDOFF;
  localparam int unsigned EXEC_REC_W = $bits(exec_rec_t);
  localparam int unsigned CARRY_W = 1 + 32 + EXEC_REC_W;

  logic       [                    31:0]                     cycle;

  logic       [STAGE_AUDIT:STAGE_SLOT+1]                     exe_valid_q;
  logic       [STAGE_AUDIT:STAGE_SLOT+1]                     counter_read_q;
  logic       [STAGE_AUDIT:STAGE_SLOT+1][     SESSION_W-1:0] session_q;
  logic                                                      counter_read;

  logic       [             CARRY_W-1:0]                     carry_write;
  logic       [             CARRY_W-1:0]                     carry_read;
  // Reserved bytes are not recorded
  /* verilator lint_off UNUSEDSIGNAL */
  exec_rec_t                                                 report;
  order_rec_t                                                lane_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [                    31:0]                     rb_index;
  logic                                                      rb_clear;

  logic       [           ANOMALY_W-1:0]                     anomaly_q;
  logic       [       EPOCH_FIELD_W-1:0]                     epoch_q;
  logic       [         TIMESTAMP_W-1:0]                     ptp_q;
  logic       [                    31:0]                     slot_number;

  logic                                                      exe_flagged;
  logic                                                      order_lane;
  logic                                                      ord_counted;
  logic                                                      exe_fill;
  logic       [           SESSION_W-1:0]                     lane_session;
  logic       [                     7:0]                     lane_kind;
  audit_rec_t                                                exe_audit;
  audit_rec_t                                                ord_audit;
  logic       [            COMMIT_W-1:0]                     commit_fields;

  logic       [                     1:0]                     record_count;
  audit_rec_t [                     1:0]                     record;

  // Count cycles for the slot number and the carry address
  always_ff @(posedge clk) begin
    if (rst) cycle <= '0;
    else cycle <= cycle + 1'b1;
  end

  // Carry lane flags from the slot to the audit stage
  assign counter_read = slot.rb_valid && slot.rb_table == readback.TABLE_COUNTERS;

  always_ff @(posedge clk) begin
    if (rst) begin
      exe_valid_q    <= '0;
      counter_read_q <= '0;
    end else begin
      exe_valid_q    <= {exe_valid_q[STAGE_AUDIT-1:STAGE_SLOT+1], slot.exe_valid};
      counter_read_q <= {counter_read_q[STAGE_AUDIT-1:STAGE_SLOT+1], counter_read};
    end
  end

  always_ff @(posedge clk) begin
    session_q <= {session_q[STAGE_AUDIT-1:STAGE_SLOT+1], slot.session};
  end

  // Carry the report and the readback request in a RAM
  assign carry_write = {slot.rb_key[0], slot.rb_index, slot.exe};

  szp_ram_1r1w #(
      .DEPTH(CARRY_DEPTH),
      .WIDTH(CARRY_W)
  ) u_carry (
      .clk    (clk),
      .rst    (rst),
      .rd_en  (exe_valid_q[STAGE_LEDGER] || counter_read_q[STAGE_LEDGER]),
      .rd_addr(cycle[CARRY_ADDR_W-1:0] - CARRY_ADDR_W'(STAGE_LEDGER)),
      .rd_data(carry_read),
      .wr_en  (slot.exe_valid || counter_read),
      .wr_addr(cycle[CARRY_ADDR_W-1:0]),
      .wr_data(carry_write)
  );

  assign report   = exec_rec_t'(carry_read[EXEC_REC_W-1:0]);
  assign rb_index = carry_read[EXEC_REC_W+:32];
  assign rb_clear = carry_read[CARRY_W-1];

  // Sample the ledger stage
  always_ff @(posedge clk) begin
    anomaly_q <= anomaly;
    epoch_q   <= epoch;
    ptp_q     <= ptp_time;
  end

  assign slot_number = cycle - 32'(STAGE_AUDIT);

  // Build the execution lane record
  assign exe_flagged = exe_valid_q[STAGE_AUDIT] && anomaly_q != '0;

  always_comb begin
    exe_audit = '0;
    exe_audit.timestamp = ptp_q;
    exe_audit.epoch = epoch_q;
    exe_audit.slot = slot_number;
    exe_audit.kind = AUDIT_EXEC_FLAGGED;
    exe_audit.session = 8'(session_q[STAGE_AUDIT]);
    exe_audit.seq_num = report.seq_num;
    exe_audit.handle = report.handle;
    exe_audit.generation = report.generation;
    exe_audit.msg_type = report.msg_type;
    exe_audit.coid = report.coid;
    exe_audit.account = report.account;
    exe_audit.side = report.side;
    exe_audit.anomaly = anomaly_q;
    exe_audit.instrument = report.instrument;
    exe_audit.price = report.last_price;
    exe_audit.quantity = report.last_qty;
  end

  // Build the order lane record, a decision or a gate cancel
  assign order_lane = handoff.valid || gate_cancel.valid;

  always_comb begin
    if (handoff.valid) begin
      lane_rec = handoff.rec;
      lane_session = handoff.session;
      if (handoff.rec.flags[FLAG_GATE_CANCEL]) lane_kind = AUDIT_GATE_CANCEL;
      else if (handoff.accept) lane_kind = AUDIT_ACCEPT;
      else lane_kind = AUDIT_REJECT;
    end else begin
      lane_rec = gate_cancel.rec;
      lane_session = gate_cancel.session;
      lane_kind = AUDIT_GATE_CANCEL;
    end
  end

  always_comb begin
    ord_audit = '0;
    ord_audit.timestamp = ptp_q;
    ord_audit.epoch = lane_rec.epoch;
    ord_audit.slot = slot_number;
    ord_audit.kind = lane_kind;
    ord_audit.session = 8'(lane_session);
    ord_audit.reason = lane_rec.reason;
    ord_audit.seq_num = lane_rec.seq_num;
    ord_audit.handle = lane_rec.handle;
    ord_audit.generation = lane_rec.generation;
    ord_audit.msg_type = lane_rec.msg_type;
    ord_audit.coid = lane_rec.coid;
    ord_audit.account = lane_rec.account;
    ord_audit.side = lane_rec.side;
    ord_audit.tif = lane_rec.tif;
    ord_audit.flags = lane_rec.flags;
    ord_audit.instrument = lane_rec.instrument;
    ord_audit.price = lane_rec.price;
    ord_audit.quantity = lane_rec.quantity;
  end

  // Take the commit record's fields in the write cycle, the sequence left to the FIFO
  assign commit_fields = {cycle, 32'd0, committed_epoch + 1'b1, ptp_time};

  // Pack the slot's records in stream order; the FIFO numbers them as they leave
  always_comb begin
    if (exe_flagged) record[0] = exe_audit;
    else record[0] = ord_audit;
    record[1] = ord_audit;
    record_count = 2'(exe_flagged) + 2'(order_lane);
  end

  // Slot records in two banks, commit records in their own queue
  szp_audit_fifo #(
      .RECORD_W    (AUDIT_RECORD_W),
      .BANK_DEPTH  (BANK_DEPTH),
      .COMMIT_DEPTH(COMMIT_DEPTH),
      .HIGH_WATER  (HIGH_WATER),
      .COMMIT_W    (COMMIT_W),
      .COMMIT_FILL (COMMIT_FILL),
      .SEQUENCE_LSB(TIMESTAMP_W + EPOCH_FIELD_W),
      .SEQUENCE_W  (32)
  ) u_fifo (
      .clk          (clk),
      .rst          (rst),
      .record_count (record_count),
      .record       (record),
      .commit       (commit),
      .commit_fields(commit_fields),
      .hold         (audit_hold),
      .commit_full  (commit_hold),
      .m_aud_tvalid (m_aud_tvalid),
      .m_aud_tready (m_aud_tready),
      .m_aud_tdata  (m_aud_tdata),
      .m_aud_tkeep  (m_aud_tkeep),
      .m_aud_tlast  (m_aud_tlast)
  );

  // Per-account counters
  assign ord_counted = handoff.valid && !handoff.rec.flags[FLAG_GATE_CANCEL];
  assign exe_fill = report.msg_type inside {EXEC_PARTIAL_FILL, EXEC_FILL}
      && !anomaly_q[ANOMALY_MALFORMED];

  szp_audit_counters #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS)
  ) u_counters (
      .clk        (clk),
      .rst        (rst),
      .ord_valid  (ord_counted),
      .ord_account(handoff.rec.account),
      .ord_accept (handoff.accept),
      .ord_reason (reason_e'(handoff.rec.reason)),
      .exe_valid  (exe_valid_q[STAGE_AUDIT]),
      .exe_account(report.account),
      .exe_fill   (exe_fill),
      .exe_flagged(exe_flagged),
      .rb_valid   (counter_read_q[STAGE_AUDIT]),
      .rb_index   (rb_index),
      .rb_clear   (rb_clear),
      .readback   (readback),
      .init_busy  (init_busy)
  );

endmodule
