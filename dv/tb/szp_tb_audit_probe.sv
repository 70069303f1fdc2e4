// Audit stream probe

module szp_tb_audit_probe (
    input logic clk,
    input logic rst,
    input longint cycle,
    input logic tvalid,
    input logic tready,
    input logic [szp_pkg::AUDIT_BEAT_W-1:0] tdata,
    input logic [szp_pkg::AUDIT_BEAT_W/8-1:0] tkeep,
    input logic tlast
);
  import szp_tb_pkg::szp_tb_audit_monitor;

  initial szp_tb_audit_monitor::probe_bound = 1;

  // Hand every accepted beat to the monitor
  always @(posedge clk) begin
    if (!rst && tvalid && tready) szp_tb_audit_monitor::take_beat(cycle, tdata, tkeep, tlast);
  end
endmodule

bind tb_gate szp_tb_audit_probe audit_probe (
    .clk   (clk),
    .rst   (rst),
    .cycle (cycle),
    .tvalid(m_aud_tvalid),
    .tready(misc.audit_tready),
    .tdata (m_aud_tdata),
    .tkeep (m_aud_tkeep),
    .tlast (m_aud_tlast)
);
