// Audit stream checks

module szp_audit_chk
  import szp_pkg::*;
(
    input logic                      clk,
    input logic                      rst,
    input logic                      m_aud_tvalid,
    input logic                      m_aud_tready,
    input logic [  AUDIT_BEAT_W-1:0] m_aud_tdata,
    input logic [AUDIT_BEAT_W/8-1:0] m_aud_tkeep,
    input logic                      m_aud_tlast,
    input logic                      decision_valid,
    input logic                      cancel_valid,
    input logic                      commit,
    input logic                      commit_hold,
    input logic [               1:0] record_count
);

  localparam int unsigned RECORD_KEEP_W = AUDIT_RECORD_W / 8;

  // Check the stream handshake
  assert property (@(posedge clk) disable iff (rst)
      m_aud_tvalid && !m_aud_tready |=> m_aud_tvalid && $stable(
      m_aud_tdata
  ) && $stable(
      m_aud_tkeep
  ))
  else $error("szp_audit_chk: audit beat changed while stalled");

  assert property (@(posedge clk) disable iff (rst)
      m_aud_tvalid |-> m_aud_tlast && m_aud_tkeep[RECORD_KEEP_W-1:0] == '1
      && (m_aud_tkeep[AUDIT_BEAT_W/8-1:RECORD_KEEP_W] == '1
      || m_aud_tkeep[AUDIT_BEAT_W/8-1:RECORD_KEEP_W] == '0
      && m_aud_tdata[AUDIT_BEAT_W-1:AUDIT_RECORD_W] == '0))
  else $error("szp_audit_chk: malformed audit beat");

  // Check the order lane has one source a cycle
  assert property (@(posedge clk) disable iff (rst) !(decision_valid && cancel_valid))
  else $error("szp_audit_chk: gate cancel in the cycle of a decision");

  // Check commits come only while a commit record can wait
  assert property (@(posedge clk) disable iff (rst) commit |-> !commit_hold)
  else $error("szp_audit_chk: commit while 16 commit records wait");

  assert property (@(posedge clk) disable iff (rst) record_count <= 2'd2)
  else $error("szp_audit_chk: %0d records in one cycle", record_count);

endmodule

bind szp_audit szp_audit_chk u_audit_chk (
    .clk           (clk),
    .rst           (rst),
    .m_aud_tvalid  (m_aud_tvalid),
    .m_aud_tready  (m_aud_tready),
    .m_aud_tdata   (m_aud_tdata),
    .m_aud_tkeep   (m_aud_tkeep),
    .m_aud_tlast   (m_aud_tlast),
    .decision_valid(handoff.valid),
    .cancel_valid  (gate_cancel.valid),
    .commit        (commit),
    .commit_hold   (commit_hold),
    .record_count  (record_count)
);
