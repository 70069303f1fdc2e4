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

  localparam int unsigned BANK_DEPTH = 64;
  localparam int unsigned FIFO_COUNT_W = $clog2(2 * BANK_DEPTH + 1);
  localparam int unsigned HIGH_WATER = 80;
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
  audit_rec_t                                                commit_audit;

  logic                                                      commit_pending;
  logic       [         TIMESTAMP_W-1:0]                     commit_time;
  logic       [                    31:0]                     commit_cycle;
  logic       [       EPOCH_FIELD_W-1:0]                     commit_epoch;
  logic                                                      commit_place;

  logic       [                    31:0]                     audit_sequence;
  logic       [                     1:0]                     record_count;
  audit_rec_t [                     1:0]                     record;
  logic       [                     1:0]                     push_count;
  logic       [                     1:0][AUDIT_RECORD_W-1:0] push_record;
  logic       [        FIFO_COUNT_W-1:0]                     fifo_count;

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

  // Hold a commit until a cycle leaves room for its record
  assign commit_place = commit_pending && !(exe_flagged && order_lane);

  always_ff @(posedge clk) begin
    if (rst) begin
      commit_pending <= 1'b0;
    end else if (commit) begin
      commit_pending <= 1'b1;
    end else if (commit_place) begin
      commit_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      commit_time  <= ptp_time;
      commit_cycle <= cycle;
      commit_epoch <= committed_epoch + 1'b1;
    end
  end

  always_comb begin
    commit_audit = '0;
    commit_audit.timestamp = commit_time;
    commit_audit.epoch = commit_epoch;
    commit_audit.slot = commit_cycle;
    commit_audit.kind = AUDIT_COMMIT;
  end

  assign commit_hold = commit_pending || audit_hold;

  // Pack the cycle's records in stream order and number them
  always_comb begin
    if (exe_flagged) record[0] = exe_audit;
    else if (order_lane) record[0] = ord_audit;
    else record[0] = commit_audit;
    if (exe_flagged && order_lane) record[1] = ord_audit;
    else record[1] = commit_audit;
    record[0].audit_sequence = audit_sequence;
    record[1].audit_sequence = audit_sequence + 1'b1;
    record_count = 2'(exe_flagged) + 2'(order_lane) + 2'(commit_place);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      audit_sequence <= '0;
      push_count <= '0;
    end else begin
      audit_sequence <= audit_sequence + 32'(record_count);
      push_count <= record_count;
    end
  end

  always_ff @(posedge clk) begin
    push_record <= record;
  end

  // Two banks, read out two records a beat
  szp_audit_fifo #(
      .BANK_DEPTH(BANK_DEPTH)
  ) u_fifo (
      .clk         (clk),
      .rst         (rst),
      .push_count  (push_count),
      .push_record (push_record),
      .count       (fifo_count),
      .m_aud_tvalid(m_aud_tvalid),
      .m_aud_tready(m_aud_tready),
      .m_aud_tdata (m_aud_tdata),
      .m_aud_tkeep (m_aud_tkeep),
      .m_aud_tlast (m_aud_tlast)
  );

  // Stop ingress while records in flight could overflow the FIFO
  always_ff @(posedge clk) begin
    if (rst) begin
      audit_hold <= 1'b0;
    end else begin
      audit_hold <= 32'(fifo_count) + 32'(push_count) >= HIGH_WATER;
    end
  end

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
