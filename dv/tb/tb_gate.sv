// Gate top-level testbench

module tb_gate #(
    parameter int unsigned NUM_SESSIONS = 4,
    parameter int unsigned NUM_ACCOUNTS = 4096,
    parameter int unsigned NUM_INSTRUMENTS = 32768,
    parameter int unsigned NUM_HANDLES = 65536
);
  import szp_pkg::*;
  import szp_model_pkg::*;
  import szp_tb_pkg::*;
  import szp_test_pkg::*;

  logic   clk = 0;
  logic   rst;
  longint cycle;

  // Clock and cycle count, with cycle 0 at the first edge with reset low
  initial forever #1 clk = ~clk;

  szp_tb_misc_if misc (.clk(clk));
  assign rst = misc.rst;
  assign misc.cycle = cycle;

  always_ff @(posedge clk) begin
    if (rst) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Flat ports
  logic [NUM_SESSIONS-1:0] s_ord_tvalid;
  logic [NUM_SESSIONS-1:0] s_ord_tready;
  logic [NUM_SESSIONS-1:0][63:0] s_ord_tdata;
  logic [NUM_SESSIONS-1:0][7:0] s_ord_tkeep;
  logic [NUM_SESSIONS-1:0] s_ord_tlast;
  logic [NUM_SESSIONS-1:0] m_ord_tvalid;
  logic [NUM_SESSIONS-1:0] m_ord_tready;
  logic [NUM_SESSIONS-1:0][63:0] m_ord_tdata;
  logic [NUM_SESSIONS-1:0][7:0] m_ord_tkeep;
  logic [NUM_SESSIONS-1:0] m_ord_tlast;
  logic [NUM_SESSIONS-1:0] m_rsp_tvalid;
  logic [NUM_SESSIONS-1:0] m_rsp_tready;
  logic [NUM_SESSIONS-1:0][63:0] m_rsp_tdata;
  logic [NUM_SESSIONS-1:0][7:0] m_rsp_tkeep;
  logic [NUM_SESSIONS-1:0] m_rsp_tlast;
  logic [NUM_SESSIONS-1:0] s_exe_tvalid;
  logic [NUM_SESSIONS-1:0] s_exe_tready;
  logic [NUM_SESSIONS-1:0][63:0] s_exe_tdata;
  logic [NUM_SESSIONS-1:0][7:0] s_exe_tkeep;
  logic [NUM_SESSIONS-1:0] s_exe_tlast;
  logic [NUM_SESSIONS-1:0] link_up;
  logic m_aud_tvalid;
  logic [1023:0] m_aud_tdata;
  logic [127:0] m_aud_tkeep;
  logic m_aud_tlast;
  logic [63:0] ptp_time;
  logic irq;

  szp_tb_stream_if reference_in (
      .clk  (clk),
      .rst  (rst),
      .cycle(cycle)
  );
  szp_tb_axil_if axil (
      .clk  (clk),
      .rst  (rst),
      .cycle(cycle)
  );

  virtual szp_tb_stream_if order_vifs[MAX_SESSIONS];
  virtual szp_tb_stream_if forward_vifs[MAX_SESSIONS];
  virtual szp_tb_stream_if reject_vifs[MAX_SESSIONS];
  virtual szp_tb_stream_if exec_vifs[MAX_SESSIONS];

  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_session
    szp_tb_stream_if order_in (
        .clk  (clk),
        .rst  (rst),
        .cycle(cycle)
    );
    szp_tb_stream_if forward_out (
        .clk  (clk),
        .rst  (rst),
        .cycle(cycle)
    );
    szp_tb_stream_if reject_out (
        .clk  (clk),
        .rst  (rst),
        .cycle(cycle)
    );
    szp_tb_stream_if exec_in (
        .clk  (clk),
        .rst  (rst),
        .cycle(cycle)
    );

    assign s_ord_tvalid[session] = order_in.tvalid;
    assign s_ord_tdata[session] = order_in.tdata;
    assign s_ord_tkeep[session] = order_in.tkeep;
    assign s_ord_tlast[session] = order_in.tlast;
    assign order_in.tready = s_ord_tready[session];

    assign forward_out.tvalid = m_ord_tvalid[session];
    assign forward_out.tdata = m_ord_tdata[session];
    assign forward_out.tkeep = m_ord_tkeep[session];
    assign forward_out.tlast = m_ord_tlast[session];
    assign m_ord_tready[session] = forward_out.tready;

    assign reject_out.tvalid = m_rsp_tvalid[session];
    assign reject_out.tdata = m_rsp_tdata[session];
    assign reject_out.tkeep = m_rsp_tkeep[session];
    assign reject_out.tlast = m_rsp_tlast[session];
    assign m_rsp_tready[session] = reject_out.tready;

    assign s_exe_tvalid[session] = exec_in.tvalid;
    assign s_exe_tdata[session] = exec_in.tdata;
    assign s_exe_tkeep[session] = exec_in.tkeep;
    assign s_exe_tlast[session] = exec_in.tlast;
    assign exec_in.tready = s_exe_tready[session];

    assign link_up[session] = misc.link_up[session];

    initial begin
      order_vifs[session] = order_in;
      forward_vifs[session] = forward_out;
      reject_vifs[session] = reject_out;
      exec_vifs[session] = exec_in;
    end
  end

  // PTP time advances 2.56 ns per cycle
  assign ptp_time = misc.ptp_base + 64'((cycle * 256) / 100);
  assign misc.irq = irq;

  // Audit stream for the environment's monitor
  assign misc.audit_tvalid = m_aud_tvalid;
  assign misc.audit_tdata = m_aud_tdata;
  assign misc.audit_tkeep = m_aud_tkeep;
  assign misc.audit_tlast = m_aud_tlast;

  szp_gate #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_HANDLES(NUM_HANDLES)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_ord_tvalid(s_ord_tvalid),
      .s_ord_tready(s_ord_tready),
      .s_ord_tdata(s_ord_tdata),
      .s_ord_tkeep(s_ord_tkeep),
      .s_ord_tlast(s_ord_tlast),
      .m_ord_tvalid(m_ord_tvalid),
      .m_ord_tready(m_ord_tready),
      .m_ord_tdata(m_ord_tdata),
      .m_ord_tkeep(m_ord_tkeep),
      .m_ord_tlast(m_ord_tlast),
      .m_rsp_tvalid(m_rsp_tvalid),
      .m_rsp_tready(m_rsp_tready),
      .m_rsp_tdata(m_rsp_tdata),
      .m_rsp_tkeep(m_rsp_tkeep),
      .m_rsp_tlast(m_rsp_tlast),
      .s_exe_tvalid(s_exe_tvalid),
      .s_exe_tready(s_exe_tready),
      .s_exe_tdata(s_exe_tdata),
      .s_exe_tkeep(s_exe_tkeep),
      .s_exe_tlast(s_exe_tlast),
      .link_up(link_up),
      .s_ref_tvalid(reference_in.tvalid),
      .s_ref_tready(reference_in.tready),
      .s_ref_tdata(reference_in.tdata),
      .s_ref_tkeep(reference_in.tkeep),
      .s_ref_tlast(reference_in.tlast),
      .m_aud_tvalid(m_aud_tvalid),
      .m_aud_tready(misc.audit_tready),
      .m_aud_tdata(m_aud_tdata),
      .m_aud_tkeep(m_aud_tkeep),
      .m_aud_tlast(m_aud_tlast),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_bresp(axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr(axil.araddr),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .ptp_time(ptp_time),
      .irq(irq)
  );

  // Build the environment and run the test named by +test
  initial begin
    string name;
    int unsigned seed = 1;
    szp_tb_env env;
    szp_test test;
    if (!$value$plusargs("test=%s", name)) name = "accept_basic";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else void'($urandom(seed));
    misc.rst = 1;
    misc.ptp_base = 64'd1_000_000_000;
    $display("test %s, seed %0d, %0d sessions, %0d accounts, %0d instruments, %0d handles", name,
             seed, NUM_SESSIONS, NUM_ACCOUNTS, NUM_INSTRUMENTS, NUM_HANDLES);
    @(posedge clk);
    env = new(name, NUM_SESSIONS, NUM_ACCOUNTS, NUM_INSTRUMENTS, NUM_HANDLES, misc);
    env.seed = seed;
    env.model.ptp_base = misc.ptp_base;
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      env.attach_session(session, order_vifs[session], forward_vifs[session], reject_vifs[session],
                         exec_vifs[session]);
    end
    env.attach_shared(reference_in, axil);
    test = szp_test_catalog::create(name, env);
    if (test == null) begin
      $display("ERROR unknown test %s", name);
      $finish;
    end
    env.start();
    test.run();
    env.finish();
  end
endmodule
