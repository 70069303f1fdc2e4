// Suizhou-PTR gate top level

module szp_gate #(
    parameter int unsigned NUM_SESSIONS = 4,
    parameter int unsigned NUM_ACCOUNTS = 4096,
    parameter int unsigned NUM_INSTRUMENTS = 32768,
    parameter int unsigned NUM_HANDLES = 65536
) (
    input  logic clk,
    input  logic rst,


    input  logic [NUM_SESSIONS-1:0]        s_ord_tvalid,
    output logic [NUM_SESSIONS-1:0]        s_ord_tready,
    input  logic [NUM_SESSIONS-1:0][63:0]  s_ord_tdata,
    input  logic [NUM_SESSIONS-1:0][7:0]   s_ord_tkeep,
    input  logic [NUM_SESSIONS-1:0]        s_ord_tlast,

    output logic [NUM_SESSIONS-1:0]        m_ord_tvalid,
    input  logic [NUM_SESSIONS-1:0]        m_ord_tready,
    output logic [NUM_SESSIONS-1:0][63:0]  m_ord_tdata,
    output logic [NUM_SESSIONS-1:0][7:0]   m_ord_tkeep,
    output logic [NUM_SESSIONS-1:0]        m_ord_tlast,

    output logic [NUM_SESSIONS-1:0]        m_rsp_tvalid,
    input  logic [NUM_SESSIONS-1:0]        m_rsp_tready,
    output logic [NUM_SESSIONS-1:0][63:0]  m_rsp_tdata,
    output logic [NUM_SESSIONS-1:0][7:0]   m_rsp_tkeep,
    output logic [NUM_SESSIONS-1:0]        m_rsp_tlast,

    input  logic [NUM_SESSIONS-1:0]        s_exe_tvalid,
    output logic [NUM_SESSIONS-1:0]        s_exe_tready,
    input  logic [NUM_SESSIONS-1:0][63:0]  s_exe_tdata,
    input  logic [NUM_SESSIONS-1:0][7:0]   s_exe_tkeep,
    input  logic [NUM_SESSIONS-1:0]        s_exe_tlast,
    input  logic [NUM_SESSIONS-1:0]        link_up,

    input  logic                           s_ref_tvalid,
    output logic                           s_ref_tready,
    input  logic [63:0]                    s_ref_tdata,
    input  logic [7:0]                     s_ref_tkeep,
    input  logic                           s_ref_tlast,

    output logic                           m_aud_tvalid,
    input  logic                           m_aud_tready,
    output logic [1023:0]                  m_aud_tdata,
    output logic [127:0]                   m_aud_tkeep,
    output logic                           m_aud_tlast,

    input  logic                           s_axil_awvalid,
    output logic                           s_axil_awready,
    input  logic [15:0]                    s_axil_awaddr,
    input  logic                           s_axil_wvalid,
    output logic                           s_axil_wready,
    input  logic [31:0]                    s_axil_wdata,
    input  logic [3:0]                     s_axil_wstrb,
    output logic                           s_axil_bvalid,
    input  logic                           s_axil_bready,
    output logic [1:0]                     s_axil_bresp,
    input  logic                           s_axil_arvalid,
    output logic                           s_axil_arready,
    input  logic [15:0]                    s_axil_araddr,
    output logic                           s_axil_rvalid,
    input  logic                           s_axil_rready,
    output logic [31:0]                    s_axil_rdata,
    output logic [1:0]                     s_axil_rresp,

    input  logic [63:0]                    ptp_time,
    output logic                           irq
);

  import szp_pkg::*;

  // Block busy until every table sweep ends
  logic config_busy;
  logic config_irq;
  logic lookup_busy;
  logic static_busy;
  logic exposure_busy;
  logic order_busy;
  logic units_busy;
  logic rate_busy;
  logic [EPOCH_W-1:0] epoch;
  logic [NUM_SESSIONS-1:0] stall_hold;
  logic [NUM_SESSIONS-1:0][SEQ_W-1:0] order_sequence;
  logic [NUM_SESSIONS-1:0][SEQ_W-1:0] execution_sequence;
  logic [NUM_SESSIONS-1:0] order_framed;
  logic reference_written;
  logic [NUM_SESSIONS-1:0] kill_hold;
  logic [NUM_SESSIONS-1:0] kill_report_hold;
  logic [3:0] kill_accounts_waiting;
  logic kill_init_busy;
  logic kill_global_state;
  logic [NUM_SESSIONS-1:0] kill_session_state;
  logic kill_account_command;
  logic kill_account_kill;
  logic [$clog2(NUM_ACCOUNTS)-1:0] kill_account_index;
  logic [NUM_SESSIONS-1:0] cancel_on_disconnect;
  logic [NUM_SESSIONS-1:0][15:0] cancel_gap;
  logic [NUM_SESSIONS-1:0] kill_disconnect;
  logic kill_busy;
  logic kill_done;
  logic kill_done_event;
  logic [NUM_SESSIONS-1:0] kill_waiting;
  logic kill_account_waiting;
  logic audit_hold;
  logic audit_busy;
  logic commit_pulse;
  logic commit_hold;
  logic [EPOCH_FIELD_W-1:0] committed_epoch;
  logic [31:0] reference_dropped;
  logic [ANOMALY_W-1:0] anomaly;

  assign units_busy = lookup_busy | static_busy | exposure_busy | order_busy | audit_busy
      | kill_init_busy | rate_busy;

  // Note the first record, which locks the epoch preset registers
  logic record_done;

  assign record_done = |(s_ord_tvalid & s_ord_tready & s_ord_tlast)
      | |(s_exe_tvalid & s_exe_tready & s_exe_tlast);

  // Unit interfaces
  szp_rec_if ord_rec[NUM_SESSIONS] (.clk(clk));
  szp_rec_if exe_rec[NUM_SESSIONS] (.clk(clk));
  szp_rec_if #(.WIDTH(REF_W)) ref_rec (.clk(clk));
  szp_slot_if slot (.clk(clk));
  szp_lookup_if lookup (.clk(clk));
  szp_limit_read_if #(.INDEX_W(16)) account_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(16)) instrument_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(16)) session_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(16)) static_global_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(16)) rate_global_limits (.clk(clk));
  szp_verdict_if static_verdict (.clk(clk));
  szp_verdict_if order_verdict (.clk(clk));
  szp_verdict_if exposure_verdict (.clk(clk));
  szp_verdict_if rate_verdict (.clk(clk));
  szp_verdict_if kill_verdict (.clk(clk));
  szp_order_ctx_if order_ctx (.clk(clk));
  szp_exec_delta_if exec_delta (.clk(clk));
  szp_recancel_if recancel (.clk(clk));
  szp_order_exec_if order_exec (.clk(clk));
  szp_ledger_if ledger (.clk(clk));
  szp_handoff_if handoff (.clk(clk));
  szp_hash_update_if hash_update (.clk(clk));
  szp_cmd_if instrument_command (.clk(clk));
  szp_readback_if readback (.clk(clk));
  szp_readback_if exposure_readback (.clk(clk));
  szp_readback_if order_readback (.clk(clk));
  szp_readback_if counter_readback (.clk(clk));
  szp_handoff_if gate_cancel (.clk(clk));
  szp_axil_if axil (.clk(clk));
  szp_gate_cancel_if #(.NUM_SESSIONS(NUM_SESSIONS)) cancel_path (.clk(clk));

  // Connect the configuration slave
  assign axil.awvalid = s_axil_awvalid;
  assign s_axil_awready = axil.awready;
  assign axil.awaddr = s_axil_awaddr;
  assign axil.wvalid = s_axil_wvalid;
  assign s_axil_wready = axil.wready;
  assign axil.wdata = s_axil_wdata;
  assign axil.wstrb = s_axil_wstrb;
  assign s_axil_bvalid = axil.bvalid & ~rst;
  assign axil.bready = s_axil_bready;
  assign s_axil_bresp = axil.bresp;
  assign axil.arvalid = s_axil_arvalid;
  assign s_axil_arready = axil.arready;
  assign axil.araddr = s_axil_araddr;
  assign s_axil_rvalid = axil.rvalid & ~rst;
  assign axil.rready = s_axil_rready;
  assign s_axil_rdata = axil.rdata;
  assign s_axil_rresp = axil.rresp;

  // Hold the interrupt low in reset, as the stream valids are
  assign irq = config_irq & ~rst;

  // Merge readback responses; only the owner of the requested table answers
  assign readback.resp_valid = exposure_readback.resp_valid | order_readback.resp_valid
      | counter_readback.resp_valid;
  assign readback.resp_hit = exposure_readback.resp_valid & exposure_readback.resp_hit
      | order_readback.resp_valid & order_readback.resp_hit
      | counter_readback.resp_valid & counter_readback.resp_hit;
  assign readback.resp_data = (exposure_readback.resp_valid ? exposure_readback.resp_data : '0)
      | (order_readback.resp_valid ? order_readback.resp_data : '0)
      | (counter_readback.resp_valid ? counter_readback.resp_data : '0);
  assign counter_readback.req_ready = 1'b0;
  assign counter_readback.req_valid = 1'b0;
  assign counter_readback.req_table = '0;
  assign counter_readback.req_index = '0;
  assign counter_readback.req_key = '0;
  assign exposure_readback.req_ready = 1'b0;
  assign order_readback.req_ready = 1'b0;
  assign exposure_readback.req_valid = 1'b0;
  assign exposure_readback.req_table = '0;
  assign exposure_readback.req_index = '0;
  assign exposure_readback.req_key = '0;
  assign order_readback.req_valid = 1'b0;
  assign order_readback.req_table = '0;
  assign order_readback.req_index = '0;
  assign order_readback.req_key = '0;

  // Rate buckets
  szp_rate #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_ACCOUNTS(NUM_ACCOUNTS)
  ) u_rate (
      .clk(clk),
      .rst(rst),
      .slot(slot),
      .ledger(ledger),
      .session_limits(session_limits),
      .global_limits(rate_global_limits),
      .verdict(rate_verdict),
      .init_busy(rate_busy)
  );

  // Framers, one per stream
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    szp_framer #(
        .KIND(FRAMER_ORDER),
        .SESSION(s)
    ) u_order_framer (
        .clk(clk),
        .rst(rst),
        .hold(config_busy | stall_hold[s] | kill_hold[s] | audit_hold),
        .s_tvalid(s_ord_tvalid[s]),
        .s_tready(s_ord_tready[s]),
        .s_tdata(s_ord_tdata[s]),
        .s_tkeep(s_ord_tkeep[s]),
        .s_tlast(s_ord_tlast[s]),
        .epoch(epoch),
        .out(ord_rec[s]),
        .expected_seq(order_sequence[s]),
        .update_written(1'b0)
    );

    szp_framer #(
        .KIND(FRAMER_EXECUTION),
        .SESSION(s)
    ) u_execution_framer (
        .clk(clk),
        .rst(rst),
        .hold(config_busy | kill_report_hold[s] | audit_hold),
        .s_tvalid(s_exe_tvalid[s]),
        .s_tready(s_exe_tready[s]),
        .s_tdata(s_exe_tdata[s]),
        .s_tkeep(s_exe_tkeep[s]),
        .s_tlast(s_exe_tlast[s]),
        .epoch(epoch),
        .out(exe_rec[s]),
        .expected_seq(execution_sequence[s]),
        .update_written(1'b0)
    );

    assign order_framed[s] = ord_rec[s].valid;

    logic cancel_valid;
    order_rec_t cancel_rec;
    logic cancel_ready;
    logic cancel_started;

    szp_egress_cancel #(
        .SESSION(s)
    ) u_egress_cancel (
        .clk(clk),
        .rst(rst),
        .gate_cancel(cancel_path),
        .gap(cancel_gap[s]),
        .cancel_valid(cancel_valid),
        .cancel_rec(cancel_rec),
        .cancel_ready(cancel_ready),
        .cancel_started(cancel_started)
    );

    szp_egress #(
        .SESSION(s)
    ) u_egress (
        .clk(clk),
        .rst(rst),
        .handoff(handoff),
        .ord_framed(order_framed[s]),
        .cancel_valid(cancel_valid),
        .cancel_rec(cancel_rec),
        .cancel_ready(cancel_ready),
        .window_free(),
        .cancel_started(cancel_started),
        .stall_hold(stall_hold[s]),
        .m_ord_tvalid(m_ord_tvalid[s]),
        .m_ord_tready(m_ord_tready[s]),
        .m_ord_tdata(m_ord_tdata[s]),
        .m_ord_tkeep(m_ord_tkeep[s]),
        .m_ord_tlast(m_ord_tlast[s]),
        .m_rsp_tvalid(m_rsp_tvalid[s]),
        .m_rsp_tready(m_rsp_tready[s]),
        .m_rsp_tdata(m_rsp_tdata[s]),
        .m_rsp_tkeep(m_rsp_tkeep[s]),
        .m_rsp_tlast(m_rsp_tlast[s])
    );
  end

  szp_framer #(
      .KIND(FRAMER_REFERENCE),
      .SESSION(0),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_reference_framer (
      .clk(clk),
      .rst(rst),
      .hold(config_busy | static_busy),
      .s_tvalid(s_ref_tvalid),
      .s_tready(s_ref_tready),
      .s_tdata(s_ref_tdata),
      .s_tkeep(s_ref_tkeep),
      .s_tlast(s_ref_tlast),
      .epoch(epoch),
      .out(ref_rec),
      .expected_seq(),
      .update_written(reference_written)
  );

  // Slot issue
  szp_issue #(
      .NUM_SESSIONS(NUM_SESSIONS)
  ) u_issue (
      .clk(clk),
      .rst(rst),
      .ord_rec(ord_rec),
      .exe_rec(exe_rec),
      .readback(readback),
      .gate_cancel(cancel_path),
      .slot(slot)
  );

  // Hash tables
  szp_lookup #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_HANDLES(NUM_HANDLES)
  ) u_lookup (
      .clk(clk),
      .rst(rst),
      .slot(slot),
      .ledger(ledger),
      .order_ctx(order_ctx),
      .exec_delta(exec_delta),
      .hash_update(hash_update),
      .cmd(instrument_command),
      .lookup(lookup),
      .init_busy(lookup_busy)
  );

  // Static checks and reference prices
  szp_static #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_static (
      .clk(clk),
      .rst(rst),
      .slot(slot),
      .lookup(lookup),
      .instrument_limits(instrument_limits),
      .global_limits(static_global_limits),
      .reference(ref_rec),
      .ptp_time(ptp_time),
      .verdict(static_verdict),
      .reference_written(reference_written),
      .reference_dropped(reference_dropped),
      .init_busy(static_busy)
  );

  // Order state
  szp_order_table #(
      .NUM_HANDLES(NUM_HANDLES)
  ) u_order_table (
      .clk(clk),
      .rst(rst),
      .slot(slot),
      .lookup(lookup),
      .ledger(ledger),
      .link(order_exec),
      .verdict(order_verdict),
      .ctx(order_ctx),
      .hash_update(hash_update),
      .readback(order_readback),
      .init_busy(order_busy)
  );

  // Execution reports
  szp_exec #(
      .NUM_HANDLES(NUM_HANDLES)
  ) u_exec (
      .clk(clk),
      .rst(rst),
      .slot(slot),
      .lookup(lookup),
      .ledger(ledger),
      .link(order_exec),
      .delta(exec_delta),
      .anomaly(anomaly),
      .recancel(recancel)
  );

  // Ledgers, check and reserve
  szp_exposure #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_HANDLES(NUM_HANDLES)
  ) u_exposure (
      .clk(clk),
      .rst(rst),
      .slot(slot),
      .lookup(lookup),
      .account_limits(account_limits),
      .instrument_limits(instrument_limits),
      .order_ctx(order_ctx),
      .exec_delta(exec_delta),
      .ledger(ledger),
      .verdict(exposure_verdict),
      .hash_update(hash_update),
      .readback(exposure_readback),
      .init_busy(exposure_busy)
  );

  // Decision
  szp_decision u_decision (
      .clk(clk),
      .rst(rst),
      .slot(slot),
      .lookup(lookup),
      .static_verdict(static_verdict),
      .order_verdict(order_verdict),
      .exposure_verdict(exposure_verdict),
      .rate_verdict(rate_verdict),
      .kill_verdict(kill_verdict),
      .order_ctx(order_ctx),
      .ledger(ledger),
      .handoff(handoff),
      .gate_cancel(cancel_path)
  );

  // Kill switch and mass cancel
  szp_kill #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_HANDLES (NUM_HANDLES)
  ) u_kill (
      .clk(clk),
      .rst(rst),
      .slot(slot),
      .ledger(ledger),
      .order_ctx(order_ctx),
      .recancel(recancel),
      .free_valid(order_exec.free_valid),
      .free_handle(order_exec.free_handle),
      .link_up(link_up),
      .global_killed(kill_global_state),
      .session_killed(kill_session_state),
      .account_command(kill_account_command),
      .account_kill(kill_account_kill),
      .account(kill_account_index),
      .cancel_on_disconnect(cancel_on_disconnect),
      .disconnect(kill_disconnect),
      .busy(kill_busy),
      .done(kill_done),
      .done_event(kill_done_event),
      .waiting(kill_waiting),
      .order_hold(kill_hold),
      .report_hold(kill_report_hold),
      .account_waiting(kill_account_waiting),
      .accounts_waiting(kill_accounts_waiting),
      .verdict(kill_verdict),
      .gate_cancel(cancel_path),
      .cancel_hold(audit_hold),
      .init_busy(kill_init_busy)
  );

  // Registers, limit tables and epochs
  szp_config #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_HANDLES(NUM_HANDLES)
  ) u_config (
      .clk(clk),
      .rst(rst),
      .axil(axil),
      .account_limits(account_limits),
      .instrument_limits(instrument_limits),
      .session_limits(session_limits),
      .static_global_limits(static_global_limits),
      .rate_global_limits(rate_global_limits),
      .record_done(record_done),
      .epoch(epoch),
      .commit(commit_pulse),
      .committed_epoch(committed_epoch),
      .commit_hold(commit_hold),
      .instrument_command(instrument_command),
      .readback(readback),
      .anomaly(anomaly),
      .reference_dropped(reference_dropped),
      .order_sequence(order_sequence),
      .execution_sequence(execution_sequence),
      .kill_global_state(kill_global_state),
      .kill_session_state(kill_session_state),
      .kill_account_command(kill_account_command),
      .kill_account_kill(kill_account_kill),
      .kill_account_index(kill_account_index),
      .cancel_on_disconnect(cancel_on_disconnect),
      .cancel_gap(cancel_gap),
      .kill_disconnect(kill_disconnect),
      .kill_busy(kill_busy),
      .kill_done(kill_done),
      .kill_done_event(kill_done_event),
      .kill_waiting(kill_waiting),
      .kill_account_waiting(kill_account_waiting),
      .kill_accounts_waiting(kill_accounts_waiting),
      .units_busy(units_busy),
      .busy(config_busy),
      .irq(config_irq),
      .init_busy()
  );

  // Audit accepted gate cancels at their hand-off
  assign gate_cancel.valid = cancel_path.send_valid;
  assign gate_cancel.session = cancel_path.send_session;
  assign gate_cancel.accept = 1'b1;
  assign gate_cancel.rec = cancel_path.send_rec;
  assign gate_cancel.launch = '0;

  // Audit stream and per-account counters
  szp_audit #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS)
  ) u_audit (
      .clk(clk),
      .rst(rst),
      .slot(slot),
      .handoff(handoff),
      .gate_cancel(gate_cancel),
      .readback(counter_readback),
      .anomaly(anomaly),
      .epoch(epoch[EPOCH_FIELD_W-1:0]),
      .ptp_time(ptp_time),
      .commit(commit_pulse),
      .committed_epoch(committed_epoch),
      .commit_hold(commit_hold),
      .audit_hold(audit_hold),
      .init_busy(audit_busy),
      .m_aud_tvalid(m_aud_tvalid),
      .m_aud_tready(m_aud_tready),
      .m_aud_tdata(m_aud_tdata),
      .m_aud_tkeep(m_aud_tkeep),
      .m_aud_tlast(m_aud_tlast)
  );

endmodule
