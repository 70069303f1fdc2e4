// Register map and the reset behaviours

// Every register written away from its reset value, then a reset quiet, in mid-traffic, during the
// initialization sweep and for one cycle, with a transfer offered on every port in cycle 0
class szp_test_reset_registers extends szp_test_kill_base;
  localparam logic [31:0] ID_SPEC = 32'h535A_5031;
  localparam logic [31:0] VERSION_SPEC = 32'h0001_0000;

  int init_cycles;
  bit stop_traffic;
  int rounds_done;

  // Read-write registers with the value written and the bits that read back
  logic [15:0] rw_address[$];
  logic [31:0] rw_value[$];
  logic [31:0] rw_mask[$];

  function new(szp_tb_env env);
    super.new(env);
    init_cycles = env.num_handles + 4;
  endfunction

  function void add_rw(logic [15:0] address, logic [31:0] value, logic [31:0] mask = '1);
    rw_address.push_back(address);
    rw_value.push_back(value);
    rw_mask.push_back(mask);
  endfunction

  task expect_register(logic [15:0] address, logic [31:0] expected, string what,
                       logic [31:0] mask = '1);
    logic [31:0] value;
    env.read(address, value);
    if ((value & mask) != (expected & mask))
      szp_tb_log::error($sformatf("%s (%04h) reads %08h, expected %08h", what, address, value,
                                  expected));
  endtask

  // Names of the inputs that are ready and of the outputs that are valid, irq included
  function string port_state(output bit ready, output bit valid);
    string names = "";
    ready = 0;
    valid = 0;
    for (int session = 0; session < env.num_sessions; session++) begin
      if (env.order_inputs[session].vif.tready) names = {names, " s_ord_tready"};
      if (env.exec_inputs[session].vif.tready) names = {names, " s_exe_tready"};
    end
    if (env.reference_input.vif.tready) names = {names, " s_ref_tready"};
    if (env.axil.vif.awready || env.axil.vif.wready || env.axil.vif.arready)
      names = {names, " s_axil ready"};
    ready = names != "";
    for (int session = 0; session < env.num_sessions; session++) begin
      if (env.forward_sinks[session].vif.tvalid) names = {names, " m_ord_tvalid"};
      if (env.reject_sinks[session].vif.tvalid) names = {names, " m_rsp_tvalid"};
    end
    if (env.misc.audit_tvalid) names = {names, " m_aud_tvalid"};
    if (env.axil.vif.bvalid || env.axil.vif.rvalid) names = {names, " s_axil valid"};
    if (env.misc.irq) names = {names, " irq"};
    valid = names != "" && !ready;
    return names;
  endfunction

  // Check every edge at which rst is sampled high. The first edge is checked for outputs only
  // with +strict_reset, because registered outputs clear at that edge.
  task watch_reset();
    int edges = 0;
    bit ready;
    bit valid;
    string names;
    bit strict = $test$plusargs("strict_reset");
    forever begin
      @(posedge env.misc.clk);
      if (!env.misc.rst) begin
        if (edges > 0) return;
        continue;
      end
      names = port_state(ready, valid);
      if (ready || (valid && (strict || edges > 0)))
        szp_tb_log::error($sformatf("reset edge %0d:%s high while rst is high", edges, names));
      edges++;
    end
  endtask

  task reset_watched(int cycles);
    fork
      watch_reset();
    join_none
    env.reset_block(cycles);
  endtask

  // Move every register away from its reset value and check the read-write ones
  task dirty_registers();
    logic [31:0] value;
    logic [31:0] status;
    bit hit;
    logic [LIMIT_ENTRY_W-1:0] data;
    int result;
    szp_txn txn;
    exec_rec_t report;

    step("orders, a flagged report, a dropped reference record and a commit");
    place(0, 1, 0, 5, 1000, txn);
    report = szp_tb_records::report(EXEC_ACK, 0, env.venues[0].next_seq++, 64'hBAD0, 1,
                                    env.instrument_id(0), 0, 0, 0, 0, 0);
    send_exec(0, report);
    env.send_reference(env.num_instruments + 3, 1000);
    env.wait_quiet();
    env.commit_and_settle();

    step("readback, a find and a refused staging write");
    env.read_row(0, 1, 0, 1, hit, data);
    if (!hit || data[31:0] == 0) szp_tb_log::error("readback of account 1 shows no open buy");
    expect_register(16'h0510, 32'h2, "READ_STATUS hit", 32'h3);
    env.instrument_command(3, env.instrument_id(1), 0, result);
    env.write(REG_STAGE_TABLE, 32'd0);
    env.write(REG_STAGE_INDEX, 32'(env.num_accounts));
    env.write(REG_STAGE_CMD, 32'd1);
    do env.read(16'h010C, status); while (status[0]);
    if (status[7:4] != 4'd1)
      szp_tb_log::error($sformatf("staging an account out of range: STAGE_STATUS %08h", status));

    step("kill of every session, of session 0 and of account 3");
    session_control(0, 1);
    cancel_gap(0, 40);
    kill_global(1);
    kill_sessions(32'd1);
    kill_account(3, 1);
    wait_kill_done();

    step("read-write registers");
    rw_address.delete();
    rw_value.delete();
    rw_mask.delete();
    add_rw(16'h0014, 32'h0000_0003, 32'h0000_0003);
    add_rw(16'h0018, 32'h5AC3_96E1 ^ 32'(rounds_done));
    add_rw(16'h0100, 32'd2, 32'h0000_0003);
    add_rw(16'h0104, 32'd5);
    for (int word = 0; word < 16; word++) add_rw(16'h0140 + 16'(4 * word), 32'h1F00_0000 + 32'(word));
    add_rw(16'h0200, 32'hDEAD_0001);
    add_rw(16'h0204, 32'h0000_0123, 32'h0000_FFFF);
    add_rw(16'h0308, 32'd3, 32'h0000_FFFF);
    add_rw(16'h0500, 32'd2, 32'h0000_0003);
    add_rw(16'h0504, 32'd7);
    add_rw(16'h0508, 32'h1234_5678);
    foreach (rw_address[k]) env.write(rw_address[k], rw_value[k]);
    foreach (rw_address[k])
      expect_register(rw_address[k], rw_value[k], "written register", rw_mask[k]);
    expect_register(16'h0400, 32'd1, "SESSION_CONTROL", 32'h1);
    expect_register(16'h0404, 32'd40, "SESSION_CANCEL_GAP", 32'hFFFF);

    step("status registers away from reset");
    env.read(16'h0020, value);
    if (value == 0) szp_tb_log::error("EPOCH_LOW reads 0 after commits");
    expect_register(16'h000C, 32'h2, "STATUS after records", 32'h3);
    expect_register(16'h0010, 32'h3, "IRQ_STATUS after an anomaly and a kill", 32'h3);
    expect_register(16'h0300, 32'h1, "KILL_GLOBAL", 32'h1);
    expect_register(16'h0304, 32'h1, "KILL_SESSION", 32'h1);
    expect_register(16'h0310, 32'h2, "KILL_STATUS done", 32'h3);
    env.read(16'h020C, value);
    if (value[6:4] != 0 || value[31:16] != 16'd1)
      szp_tb_log::error($sformatf("INSTR_STATUS after a find of index 1 reads %08h", value));
    env.read(16'h0600, value);
    if (value == 0) szp_tb_log::error("ANOMALY_COUNT reads 0 after a flagged report");
    env.read(16'h0604, value);
    if (value == 0) szp_tb_log::error("REF_DROP_COUNT reads 0 after a dropped record");
    env.read(16'h0408, value);
    if (value <= 1) szp_tb_log::error("SESSION_ORDER_SEQ did not advance");
    env.read(16'h040C, value);
    if (value <= 1) szp_tb_log::error("SESSION_EXEC_SEQ did not advance");
    env.wait_cycles(2);
    if (env.misc.irq !== 1'b1) szp_tb_log::error("irq low with both status bits and masks set");

    step("IRQ_STATUS clears by writing 1");
    env.write(16'h0010, 32'h2);
    expect_register(16'h0010, 32'h1, "IRQ_STATUS after clearing bit 1", 32'h3);
    env.write(16'h0010, 32'h0);
    expect_register(16'h0010, 32'h1, "IRQ_STATUS after writing 0", 32'h3);
  endtask

  // Records in flight are discarded at the reset
  task start_traffic();
    stop_traffic = 0;
    fork
      begin
        while (!stop_traffic) begin
          env.clients[0].send(env.clients[0].random_record());
          while (!stop_traffic && env.order_drivers[0].queue.size() > 2) env.wait_cycles(1);
        end
      end
    join_none
  endtask

  // Offer a transfer on every port in cycle 0 and check that each is taken in cycle INIT_CYCLES
  task first_access(bit streams);
    logic [31:0] value;
    longint read_taken = -1;
    bit read_done = 0;
    exec_rec_t report;
    ref_rec_t update;
    order_rec_t rec;
    report = szp_tb_records::report(EXEC_ACK, 0, 1, 64'hBAD1, 0, 0, 0, 0, 0, 0, 0);
    update = '0;
    update.msg_type = TYPE_REFERENCE;
    update.instrument_index = 0;
    update.price = 1000;
    rec = szp_tb_records::order(TYPE_NEW, 0, 1, 77, 0, 0, 0, 1, 100);
    fork
      if (streams) begin
        fork
          env.order_drivers[0].drive(szp_tb_packet::from_image(rec));
          env.exec_drivers[0].drive(szp_tb_packet::from_image(report, 2));
          env.reference_driver.drive(szp_tb_packet::from_reference(update));
        join
      end
      begin
        env.axil.read(16'h000C, value);
        read_done = 1;
      end
      while (!read_done) begin
        @(posedge env.misc.clk);
        if (read_taken < 0 && !env.misc.rst && env.axil.vif.arready) read_taken = env.misc.cycle;
      end
    join
    step($sformatf("first transfers after reset: AXI4-Lite read %0d, s_ord %0d, s_exe %0d, s_ref %0d",
                   read_taken, env.order_inputs[0].ready_cycle, env.exec_inputs[0].ready_cycle,
                   env.reference_input.ready_cycle));
    if (read_taken != init_cycles)
      szp_tb_log::error($sformatf("the read offered in cycle 0 was taken in cycle %0d, not %0d",
                                  read_taken, init_cycles));
    if (value[1:0] != 2'b00)
      szp_tb_log::error($sformatf("STATUS reads %08h in the first read after reset", value));
    if (streams) begin
      if (env.order_inputs[0].ready_cycle != init_cycles ||
          env.exec_inputs[0].ready_cycle != init_cycles ||
          env.reference_input.ready_cycle != init_cycles) begin
        szp_tb_log::error($sformatf("streams offered in cycle 0 were first ready in cycles %0d, %0d and %0d, not %0d",
                                    env.order_inputs[0].ready_cycle,
                                    env.exec_inputs[0].ready_cycle,
                                    env.reference_input.ready_cycle, init_cycles));
      end
    end
  endtask

  // Every register at its reset value, except what the records of cycle 0 changed
  task check_reset_values(bit streams);
    logic [31:0] value;
    env.wait_quiet();
    expect_register(16'h0000, ID_SPEC, "ID");
    expect_register(16'h0004, VERSION_SPEC, "VERSION");
    expect_register(16'h0008, {8'($clog2(env.num_handles)), 8'($clog2(env.num_instruments)),
                               8'($clog2(env.num_accounts)), 8'(env.num_sessions)}, "BUILD");
    expect_register(16'h000C, streams ? 32'h2 : 32'h0, "STATUS");
    expect_register(16'h0010, streams ? 32'(env.model.anomaly_count > 0) : 32'h0, "IRQ_STATUS");
    expect_register(16'h0014, 32'h0, "IRQ_MASK");
    expect_register(16'h0018, 32'h0, "SCRATCH");
    expect_register(16'h0020, 32'h0, "EPOCH_LOW");
    expect_register(16'h0024, 32'h0, "EPOCH_HIGH");
    expect_register(16'h0100, 32'h0, "STAGE_TABLE");
    expect_register(16'h0104, 32'h0, "STAGE_INDEX");
    expect_register(16'h010C, 32'h0, "STAGE_STATUS");
    for (int word = 0; word < 16; word++) expect_register(16'h0140 + 16'(4 * word), 32'h0, "STAGE_DATA");
    expect_register(16'h0200, 32'h0, "INSTR_ID");
    expect_register(16'h0204, 32'h0, "INSTR_INDEX");
    expect_register(16'h020C, 32'h0, "INSTR_STATUS");
    expect_register(16'h0300, 32'h0, "KILL_GLOBAL");
    expect_register(16'h0304, 32'h0, "KILL_SESSION");
    expect_register(16'h0308, 32'h0, "KILL_ACCOUNT");
    expect_register(16'h0310, 32'h0, "KILL_STATUS");
    for (int session = 0; session < env.num_sessions; session++) begin
      logic [15:0] base = 16'h0400 + 16'h0010 * 16'(session);
      expect_register(base, 32'h0, "SESSION_CONTROL");
      expect_register(base + 16'h4, 32'd6, "SESSION_CANCEL_GAP");
      expect_register(base + 16'h8, 32'(env.model.expected_order_seq[session]), "SESSION_ORDER_SEQ");
      expect_register(base + 16'hC, 32'(env.model.expected_exec_seq[session]), "SESSION_EXEC_SEQ");
      if (!streams && (env.model.expected_order_seq[session] != 1 ||
                       env.model.expected_exec_seq[session] != 1))
        szp_tb_log::error("the model's sequence numbers are not 1 after reset");
    end
    expect_register(16'h0500, 32'h0, "READ_TABLE");
    expect_register(16'h0504, 32'h0, "READ_INDEX");
    expect_register(16'h0508, 32'h0, "READ_KEY");
    expect_register(16'h0510, 32'h0, "READ_STATUS");
    for (int word = 0; word < 16; word++) expect_register(16'h0540 + 16'(4 * word), 32'h0, "READ_DATA");
    expect_register(16'h0600, 32'(env.model.anomaly_count), "ANOMALY_COUNT");
    expect_register(16'h0604, 32'(env.board.references_dropped), "REF_DROP_COUNT");
    if (env.misc.irq !== 1'b0) szp_tb_log::error("irq high after reset");
    env.clients[0].next_seq = env.model.expected_order_seq[0];
    env.venues[0].next_seq = env.model.expected_exec_seq[0];
  endtask

  // A reset leaves no limit, instrument or kill behind, and the block works after a new setup
  task after_reset();
    szp_txn txn;
    new_order(0, 1, env.instrument_id(0), 0, 5, 1000, REASON_UNKNOWN_ACCOUNT,
              "order before any limit after reset", txn);
    env.setup_basic(4, 4);
    for (int session = 0; session < env.num_sessions; session++)
      expect_open(session, 3, "order on the killed account after reset");
    env.wait_quiet();
  endtask

  task run();
    venue_off();
    bring_up(4, 4);
    kill_setup();
    for (int round = 0; round < 4; round++) begin
      bit streams = round != 0;
      dirty_registers();
      case (round)
        0: begin
          step("round 0: reset with the block quiet");
          reset_watched(4);
        end
        1: begin
          step("round 1: reset in mid-traffic");
          start_traffic();
          env.wait_cycles(300);
          stop_traffic = 1;
          reset_watched(3);
        end
        2: begin
          step("round 2: reset again during the initialization sweep");
          reset_watched(2);
          env.wait_cycles(init_cycles / 3);
          reset_watched(2);
        end
        default: begin
          step("round 3: reset for one cycle");
          reset_watched(1);
        end
      endcase
      first_access(streams);
      check_reset_values(streams);
      after_reset();
      rounds_done++;
    end
    finish_kill_checks();
  endtask
endclass

// Register writes that the block must refuse or flag, and the commit queue at 16
class szp_test_register_refusals extends szp_test;
  localparam int COMMITS_WAITING = 16;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task expect_register(logic [15:0] address, logic [31:0] expected, string what,
                       logic [31:0] mask = '1);
    logic [31:0] value;
    env.read(address, value);
    if ((value & mask) != (expected & mask))
      szp_tb_log::error($sformatf("%s (%04h) reads %08h, expected %08h", what, address, value,
                                  expected));
  endtask

  task stage_error(int table_select, int index, int expected, string what);
    logic [31:0] status;
    env.write(16'h0100, 32'(table_select));
    env.write(16'h0104, 32'(index));
    for (int word = 0; word < 16; word++) env.write(16'h0140 + 16'(4 * word), 32'h0);
    env.write(16'h0108, 32'd1);
    do env.read(16'h010C, status); while (status[0]);
    if (int'(status[7:4]) != expected)
      szp_tb_log::error($sformatf("%s: STAGE_STATUS %08h, expected error %0d", what, status,
                                  expected));
  endtask

  // Offer a read and a write of SCRATCH together. A read taken in the cycle of the write, or
  // before it, returns the old value.
  task read_with_write();
    longint read_taken = -1;
    longint write_taken = -1;
    bit address_done = 0;
    bit read_back = 0;
    bit write_back = 0;
    logic [31:0] data;
    env.write(16'h0018, 32'h1111_1111);
    env.axil.acquire();
    env.axil.vif.awvalid <= 1;
    env.axil.vif.awaddr <= 16'h0018;
    env.axil.vif.wvalid <= 1;
    env.axil.vif.wdata <= 32'h2222_2222;
    env.axil.vif.wstrb <= 4'hF;
    env.axil.vif.bready <= 1;
    env.axil.vif.arvalid <= 1;
    env.axil.vif.araddr <= 16'h0018;
    env.axil.vif.rready <= 1;
    for (int wait_cycle = 0; wait_cycle < 100 && !(read_back && write_back); wait_cycle++) begin
      @(posedge env.misc.clk);
      if (!address_done && env.axil.vif.awready) begin
        address_done = 1;
        env.axil.vif.awvalid <= 0;
      end
      if (write_taken < 0 && env.axil.vif.wready) begin
        write_taken = env.misc.cycle;
        env.axil.vif.wvalid <= 0;
      end
      if (read_taken < 0 && env.axil.vif.arready) begin
        read_taken = env.misc.cycle;
        env.axil.vif.arvalid <= 0;
      end else if (read_taken >= 0 && !read_back && env.axil.vif.rvalid) begin
        read_back = 1;
        data = env.axil.vif.rdata;
        env.axil.vif.rready <= 0;
      end
      if (write_taken >= 0 && !write_back && env.axil.vif.bvalid) begin
        write_back = 1;
        env.axil.vif.bready <= 0;
      end
    end
    env.axil.idle_outputs();
    env.axil.lock = 0;
    step($sformatf("read taken in cycle %0d, write in cycle %0d, read returned %08h", read_taken,
                   write_taken, data));
    if (!(read_back && write_back)) szp_tb_log::error("a read and a write offered together did not both end");
    else if (data != (read_taken <= write_taken ? 32'h1111_1111 : 32'h2222_2222))
      szp_tb_log::error($sformatf("read of SCRATCH returned %08h", data));
    expect_register(16'h0018, 32'h2222_2222, "SCRATCH after the write");
  endtask

  task run();
    longint data_cycle;
    logic [31:0] value;
    u64_t epoch_before;
    szp_txn txn;
    venue_off();
    bring_up(4, 4);

    step($sformatf("%0d commits while m_aud stalls, then one more", COMMITS_WAITING));
    env.wait_quiet();
    env.wait_cycles(100);
    env.audit_sink_stalled = 1;
    env.wait_cycles(4);
    for (int commit = 0; commit < COMMITS_WAITING; commit++) env.commit(data_cycle);
    epoch_before = env.model.committed_epoch(env.cycle);
    env.axil.expected_response = 2'b10;
    env.axil.write(16'h0028, 32'd1, data_cycle);
    env.axil.expected_response = 2'b00;
    env.wait_cycles(4);
    env.read(16'h0020, value);
    if (value != epoch_before[31:0])
      szp_tb_log::error($sformatf("EPOCH_LOW reads %0d after a refused commit, expected %0d", value,
                                  epoch_before));
    env.audit_sink_stalled = 0;
    env.wait_quiet();
    env.commit_and_settle();
    new_order(0, 0, env.instrument_id(0), 0, 5, 1000, REASON_NONE, "order after the commits", txn);

    step("commands and accounts that are not listed");
    env.write_refused(16'h030C, 32'd3);
    env.write(16'h0308, 32'(env.num_accounts));
    env.write_refused(16'h030C, 32'd1);
    env.write(16'h0308, 32'h0);
    env.write_refused(16'h050C, 32'd3);
    env.write_refused(16'h0208, 32'd0);
    env.write_refused(16'h0108, 32'd0);
    expect_register(16'h0300, 32'h0, "KILL_GLOBAL after the refused kill commands");
    expect_register(16'h0310, 32'h0, "KILL_STATUS after the refused kill commands", 32'h000F_0003);

    step("readback registers while a readback runs");
    env.write(16'h0500, 32'd0);
    env.write(16'h0504, 32'd1);
    env.write(16'h050C, 32'd1);
    env.write_refused(16'h0504, 32'd2);
    do env.read(16'h0510, value); while (value[0]);
    expect_register(16'h0504, 32'd1, "READ_INDEX after a write refused while busy");

    step("a read and a write offered in the same cycle");
    read_with_write();

    step("staging errors");
    stage_error(2, env.num_sessions, 1, "session entry out of range");
    stage_error(0, env.num_accounts, 1, "account entry out of range");
    stage_error(1, env.num_instruments, 1, "instrument entry out of range");
    stage_error(4, 0, 3, "table 4");
    new_order(0, 0, env.instrument_id(0), 0, 5, 1000, REASON_NONE, "order after the refusals", txn);
    env.finish_checks();
  endtask
endclass
