// Testbench environment and register-level API

class szp_tb_env;
  int num_sessions;
  int num_accounts;
  int num_instruments;
  int num_handles;
  string test_name;
  int unsigned seed;

  virtual szp_tb_misc_if misc;
  szp_tb_stream_driver order_drivers[MAX_SESSIONS];
  szp_tb_stream_driver exec_drivers[MAX_SESSIONS];
  szp_tb_stream_driver reference_driver;
  szp_tb_input_monitor order_inputs[MAX_SESSIONS];
  szp_tb_input_monitor exec_inputs[MAX_SESSIONS];
  szp_tb_input_monitor reference_input;
  szp_tb_output_monitor forward_sinks[MAX_SESSIONS];
  szp_tb_output_monitor reject_sinks[MAX_SESSIONS];
  szp_tb_axil_driver axil;
  szp_tb_command_monitor commands;
  szp_gate_model model;
  szp_tb_scoreboard board;
  szp_tb_client clients[MAX_SESSIONS];
  szp_tb_venue venues[MAX_SESSIONS];

  longint cycle;
  longint last_commit;
  longint init_cycle;
  int watchdog_limit;
  longint max_cycles;
  int progress_period;
  bit finished;
  szp_txn decided[MAX_SESSIONS][u64_t];
  szp_txn last_report[MAX_SESSIONS];
  int active_sessions;
  int audit_stall_percent;
  int audit_stall_left;

  // Reset sampled at the previous edge, and faults seen at the ports in reset
  bit reset_sampled;
  int reset_faults;

  // A test can stall m_aud outright or keep it ready
  bit audit_sink_stalled;
  bit audit_sink_ready;

  // Register fields of this release
  localparam int STATUS_BUSY = 0;
  localparam int STAGE_BUSY = 0;
  localparam int INSTR_BUSY = 0;
  localparam int INSTR_OK = 0;
  localparam int INSTR_DUPLICATE = 1;
  localparam int INSTR_FULL = 2;
  localparam int INSTR_NOT_FOUND = 3;
  localparam int INSTR_BAD_INDEX = 4;
  localparam int COUNTER_TABLE = 3;
  localparam int READ_COUNTERS = 1;
  localparam int CLEAR_COUNTERS = 2;

  function new(string test_name, int num_sessions, int num_accounts, int num_instruments,
               int num_handles, virtual szp_tb_misc_if misc);
    this.test_name = test_name;
    this.num_sessions = num_sessions;
    this.num_accounts = num_accounts;
    this.num_instruments = num_instruments;
    this.num_handles = num_handles;
    this.misc = misc;
    model = new(num_sessions, num_accounts, num_instruments, num_handles);
    board = new(model, num_sessions);
    commands = new();
    watchdog_limit = 20000;
    max_cycles = 50_000_000;
    progress_period = 100000;
    last_commit = -1000;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 20000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 50_000_000;
    if (!$value$plusargs("sessions=%d", active_sessions)) active_sessions = 1;
    if (active_sessions > num_sessions) active_sessions = num_sessions;
  endfunction

  // Attach the interfaces of one session
  function void attach_session(
      int session, virtual szp_tb_stream_if order_in, virtual szp_tb_stream_if forward_out,
      virtual szp_tb_stream_if reject_out, virtual szp_tb_stream_if exec_in);
    order_drivers[session] = new($sformatf("s_ord[%0d]", session), order_in);
    exec_drivers[session] = new($sformatf("s_exe[%0d]", session), exec_in);
    order_inputs[session] = new($sformatf("s_ord[%0d]", session), order_in, KIND_ORDER, session);
    exec_inputs[session] = new($sformatf("s_exe[%0d]", session), exec_in, KIND_EXEC, session);
    order_inputs[session].commands = commands;
    exec_inputs[session].commands = commands;
    forward_sinks[session] = new($sformatf("m_ord[%0d]", session), forward_out, session, 0);
    reject_sinks[session] = new($sformatf("m_rsp[%0d]", session), reject_out, session, 1);
    clients[session] = new(session, order_drivers[session], model);
    venues[session] = new(session, exec_drivers[session]);
  endfunction

  function void attach_shared(virtual szp_tb_stream_if reference_in,
                              virtual szp_tb_axil_if axil_if);
    reference_driver = new("s_ref", reference_in);
    reference_input = new("s_ref", reference_in, KIND_REF, 0);
    reference_input.references = model.references;
    axil = new(axil_if);
    axil.registers = model.registers;
    axil.commands = commands;
  endfunction

  task start();
    board.audit = new(model.ptp_base, num_sessions);
    if (!$value$plusargs("audit_stall=%d", audit_stall_percent)) audit_stall_percent = 0;
    misc.rst <= 1;
    misc.link_up <= '1;
    misc.audit_tready <= 1;
    axil.idle_outputs();
    for (int session = 0; session < num_sessions; session++) begin
      automatic int index = session;
      fork
        order_drivers[index].run();
        exec_drivers[index].run();
        forward_sinks[index].run();
        reject_sinks[index].run();
      join_none
    end
    fork
      reference_driver.run();
      tick_loop();
    join_none
  endtask

  // Sample every monitor once per cycle, then advance the model
  task tick_loop();
    forever begin
      @(posedge misc.clk);
      cycle = misc.cycle;
      check_reset_ports();
      if (misc.rst) begin
        commands.reset();
        sample_all();
        continue;
      end
      sample_all();
      for (int session = 0; session < num_sessions; session++) begin
        venues[session].tick(cycle);
        if (cycle % 10000 == 0) venues[session].prune(cycle);
      end
      board.step(cycle);
      audit_step();
      watchdog();
      misc.audit_tready <= audit_ready();
    end
  endtask

  // Check that no input is ready in reset and the initialization sweep, and that no output is
  // valid and irq is low in reset. The edge at which reset is first sampled is skipped here,
  // because registered outputs clear at that edge, and reset_first_edge checks it.
  function void check_reset_ports();
    bit ready = reference_input.vif.tready || axil.vif.awready || axil.vif.wready ||
        axil.vif.arready;
    bit valid = misc.audit_tvalid || axil.vif.bvalid || axil.vif.rvalid || misc.irq;
    for (int session = 0; session < num_sessions; session++) begin
      ready |= order_inputs[session].vif.tready || exec_inputs[session].vif.tready;
      valid |= forward_sinks[session].vif.tvalid || reject_sinks[session].vif.tvalid;
    end
    if (misc.rst) begin
      if (reset_sampled && (ready || valid) && reset_faults++ < 5)
        szp_tb_log::error($sformatf("ready %0b, valid or irq %0b while rst is high", ready, valid));
      reset_sampled = 1;
    end else begin
      reset_sampled = 0;
      if (cycle < num_handles + 4 && ready && reset_faults++ < 5)
        szp_tb_log::error($sformatf("a port is ready in cycle %0d of the initialization sweep",
                                    cycle));
    end
  endfunction

  // Gate cancel records that can be in the audit FIFO. A gate cancel's record is written at its L,
  // before the gate cancel is seen on m_ord, so the count seen there is raised by the four that
  // each session's credits let wait between slot and first beat and the one that can be between
  // its first and last beat.
  function int gate_records_bound();
    int bound = model.kill.wire_count;
    if (model.kill.armed()) bound += 5 * num_sessions;
    return bound;
  endfunction

  // Check the audit stream, and let the inputs stall while the audit FIFO can be at its high water
  function void audit_step();
    board.audit.step(cycle);
    if (board.audit.occupancy_bound(cycle, gate_records_bound()) < board.audit.high_water) return;
    if (model.kill.armed()) begin
      board.audit_full[cycle] = 1;
      model.kill.audit_hold(cycle);
    end
    for (int session = 0; session < num_sessions; session++) begin
      if (order_inputs[session].stall_allowed_until < cycle + 2)
        order_inputs[session].stall_allowed_until = cycle + 2;
      if (exec_inputs[session].stall_allowed_until < cycle + 2)
        exec_inputs[session].stall_allowed_until = cycle + 2;
    end
  endfunction

  // Audit sink stalls of 50 to 600 cycles. The +audit_stall value is the chance, in thousandths,
  // that a stall starts in a ready cycle.
  function bit audit_ready();
    if (audit_sink_stalled) return 0;
    if (audit_sink_ready) return 1;
    if (audit_stall_percent == 0) return $urandom_range(3) != 0;
    if (audit_stall_left > 0) begin
      audit_stall_left--;
      return 0;
    end
    if ($urandom_range(999) < audit_stall_percent) audit_stall_left = $urandom_range(600, 50);
    return audit_stall_left == 0;
  endfunction

  function void sample_all();
    for (int session = 0; session < num_sessions; session++) begin
      order_inputs[session].sample(cycle);
      exec_inputs[session].sample(cycle);
      forward_sinks[session].sample(cycle);
      reject_sinks[session].sample(cycle);
      if (!misc.rst && exec_inputs[session].vif.tvalid && exec_inputs[session].vif.tready)
        board.exec_beat(session, cycle);
      if (forward_sinks[session].last_stall == cycle || reject_sinks[session].last_stall == cycle) begin
        order_inputs[session].stall_allowed_until = cycle + 64;
        exec_inputs[session].stall_allowed_until  = cycle + 64;
      end
    end
    reference_input.sample(cycle);
    if (misc.rst) return;
    if (misc.audit_tvalid && misc.audit_tready) begin
      board.audit.take_beat(cycle, misc.audit_tdata, misc.audit_tkeep, misc.audit_tlast);
    end

    // Inputs first, in completion order, then decisions
    for (int session = 0; session < num_sessions; session++) begin
      while (exec_inputs[session].completed.size() > 0) begin
        last_report[session] = exec_inputs[session].completed.pop_front();
        board.input_record(last_report[session]);
      end
      while (order_inputs[session].completed.size() > 0)
      board.input_record(order_inputs[session].completed.pop_front());
    end
    while (reference_input.completed.size() > 0)
    board.input_record(reference_input.completed.pop_front());
    for (int session = 0; session < num_sessions; session++) begin
      take_decisions(forward_sinks[session], session, 0);
      take_decisions(reject_sinks[session], session, 1);
    end
  endfunction

  function void take_decisions(szp_tb_output_monitor sink, int session, bit reject_port);
    while (sink.images.size() > 0) begin
      logic [RECORD_W-1:0] image = sink.images.pop_front();
      longint first = sink.firsts.pop_front();
      longint last = sink.lasts.pop_front();
      order_rec_t rec = image;

      // Gate cancels answer no record, and the venue treats them as client cancels
      if (!reject_port && rec.flags[FLAG_GATE_CANCEL]) begin
        board.insert_serial(model.kill.observed(session, image, first, last));
        venues[session].forwarded(rec, cycle);
        continue;
      end
      decided[session][rec.seq_num] = board.decision(session, reject_port, image, first, last);
      if (!reject_port) venues[session].forwarded(rec, cycle);
    end
  endfunction

  function void watchdog();
    bit pending = board.busy();
    for (int session = 0; session < num_sessions; session++) begin
      if (!order_drivers[session].idle() || !exec_drivers[session].idle()) pending = 1;
    end
    if (!pending) board.last_progress = cycle;
    if (cycle - board.last_progress > watchdog_limit) begin
      szp_tb_log::error($sformatf(
                        "watchdog: no progress for %0d cycles, %0d orders without a decision",
                        watchdog_limit,
                        board.pending_orders()
                        ));
      dump_pending();
      finish();
    end
    if (szp_tb_log::errors >= 100) begin
      szp_tb_log::error("too many errors, stopping");
      finish();
    end
    if (cycle > max_cycles) begin
      szp_tb_log::error($sformatf("watchdog: cycle limit %0d reached", max_cycles));
      finish();
    end
    if (progress_period > 0 && cycle % progress_period == 0 && cycle > 0) begin
      $display(
          "progress: cycle %0d, %0d orders and %0d reports applied, %0d accepted, %0d rejected",
          cycle, board.orders_done, board.reports_done, model.accepted_count, model.rejected_count);
      $fflush();
    end
  endfunction

  function void dump_pending();
    int shown = 0;
    foreach (board.serial[position]) begin
      if (shown++ < 5) $display("  pending: %s", board.serial[position].describe());
    end
  endfunction

  // Reset
  task reset_block(int cycles = 4);
    misc.rst <= 1;
    repeat (cycles) @(posedge misc.clk);
    board.reset();
    for (int session = 0; session < num_sessions; session++) begin
      clients[session].reset();
      venues[session].reset();
      order_drivers[session].flush();
      exec_drivers[session].flush();
      decided[session].delete();
    end
    reference_driver.flush();
    last_commit = -1000;
    misc.rst <= 0;
  endtask

  // Wait for the initialization sweep through a status read
  task wait_ready();
    logic [31:0] status;
    longint start = cycle;
    do begin
      read(REG_STATUS, status);
    end while (status[STATUS_BUSY]);
    init_cycle = cycle;
    $display("block ready at cycle %0d", cycle);
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge misc.clk);
  endtask

  task wait_until(longint target);
    while (cycle < target) @(posedge misc.clk);
  endtask

  // Registers
  task write(logic [15:0] address, logic [31:0] data);
    longint data_cycle;
    axil.write(address, data, data_cycle);
  endtask

  task read(logic [15:0] address, output logic [31:0] data);
    axil.read(address, data);
  endtask

  task commit(output longint data_cycle);
    axil.write(REG_COMMIT, 32'd1, data_cycle);
    if (data_cycle >= 0) begin
      model.commit(data_cycle);
      last_commit = data_cycle;
      board.audit.expect_commit(data_cycle, model.committed_epoch(data_cycle));
    end
  endtask

  task commit_and_settle();
    longint data_cycle;
    commit(data_cycle);
    wait_cycles(int'(COMMIT_LAG) + 2);
  endtask

  // Stage a limits entry and wait until it is written
  task stage(logic [TABLE_SEL_W-1:0] table_select, int index, logic [LIMIT_ENTRY_W-1:0] value,
             output int error_code);
    logic [31:0] status;
    int expected;
    wait_until(last_commit + COMMIT_LAG + STAGE_HOLD + 8);
    write(REG_STAGE_TABLE, 32'(table_select));
    write(REG_STAGE_INDEX, 32'(index));
    for (int word = 0; word < LIMIT_ENTRY_W / 32; word++) begin
      write(REG_STAGE_DATA + 16'(4 * word), value[32*word+:32]);
    end
    write(REG_STAGE_CMD, 32'd1);
    do read(REG_STAGE_STATUS, status); while (status[STAGE_BUSY]);
    error_code = int'(status[7:4]);
    expected = model.registers.stage_error(1, 32'(table_select), 32'(index), value);
    if (error_code != expected) begin
      szp_tb_log::error($sformatf("staging table %0d index %0d ended with error %0d, the model gives %0d",
                                  table_select, index, error_code, expected));
    end
    if (error_code == 0) model.stage(table_select, index, value, cycle);
  endtask

  task stage_read(logic [TABLE_SEL_W-1:0] table_select, int index,
                  output logic [LIMIT_ENTRY_W-1:0] value);
    logic [31:0] status;
    logic [31:0] word_value;
    write(REG_STAGE_TABLE, 32'(table_select));
    write(REG_STAGE_INDEX, 32'(index));
    write(REG_STAGE_CMD, 32'd2);
    do read(REG_STAGE_STATUS, status); while (status[STAGE_BUSY]);
    for (int word = 0; word < LIMIT_ENTRY_W / 32; word++) begin
      read(REG_STAGE_DATA + 16'(4 * word), word_value);
      value[32*word+:32] = word_value;
    end
  endtask

  task stage_checked(logic [TABLE_SEL_W-1:0] table_select, int index,
                     logic [LIMIT_ENTRY_W-1:0] value, int expected_error = 0);
    int error_code;
    stage(table_select, index, value, error_code);
    if (error_code != expected_error) begin
      szp_tb_log::error($sformatf(
                        "staging table %0d index %0d: error %0d, expected %0d",
                        table_select,
                        index,
                        error_code,
                        expected_error
                        ));
    end
  endtask

  task stage_account(int account, szp_account_entry entry);
    stage_checked(TABLE_ACCOUNT, account, entry.pack());
  endtask

  task stage_instrument(int index, szp_instrument_entry entry, int expected_error = 0);
    stage_checked(TABLE_INSTRUMENT, index, entry.pack(), expected_error);
  endtask

  task stage_global(logic [31:0] max_reference_age);
    logic [LIMIT_ENTRY_W-1:0] value = '0;
    value[31:0] = max_reference_age;
    stage_checked(TABLE_GLOBAL, 0, value);
  endtask

  // Instrument commands, recorded in the model with the window in which they land
  task instrument_command(int command, u64_t id, int index, output int result);
    logic [31:0] status;
    longint from_cycle;
    szp_instrument_event item = null;
    write(REG_INSTR_ID, id[31:0]);
    write(REG_INSTR_INDEX, 32'(index));
    axil.write(REG_INSTR_CMD, 32'(command), from_cycle);
    if (command != 3) item = model.instruments.start(id, command == 1, index, from_cycle);
    do read(REG_INSTR_STATUS, status); while (status[INSTR_BUSY]);
    result = int'(status[6:4]);
    if (item != null) model.instruments.finish(id, item, result == INSTR_OK, cycle);
  endtask

  task insert_instrument(u64_t id, int index, int expected = INSTR_OK);
    int result;
    instrument_command(1, id, index, result);
    if (result != expected) begin
      szp_tb_log::error(
          $sformatf(
          "instrument insert %0d at %0d: result %0d, expected %0d", id, index, result, expected));
    end
  endtask

  task delete_instrument(u64_t id, int expected = INSTR_OK);
    int result;
    instrument_command(2, id, 0, result);
    if (result != expected) begin
      szp_tb_log::error($sformatf(
                        "instrument delete %0d: result %0d, expected %0d", id, result, expected));
    end
  endtask

  // Default limits: everything generous, so that tests tighten what they need
  function szp_account_entry open_account();
    szp_account_entry entry = new();
    entry.open_buy = 96'd1 << 80;
    entry.open_sell = 96'd1 << 80;
    entry.net_long = 96'd1 << 80;
    entry.net_short = 96'd1 << 80;
    entry.gross = 96'd1 << 80;
    entry.enabled = 1;
    return entry;
  endfunction

  function szp_instrument_entry open_instrument(longint tick = 100);
    szp_instrument_entry entry = new();
    int shift = 0;
    longint odd = tick;
    while (odd != 0 && odd % 2 == 0) begin
      odd /= 2;
      shift++;
    end
    entry.set_tick(odd, shift);
    entry.max_quantity = 32'd1_000_000;
    entry.max_notional = 96'd1 << 80;
    entry.max_long = 64'd1 << 40;
    entry.max_short = 64'd1 << 40;
    entry.collar_bps = 0;
    entry.restricted = 0;
    entry.halted = 0;
    entry.needs_reference = 0;
    return entry;
  endfunction

  // Instrument IDs spread over 32 bits, one per index
  function u64_t instrument_id(int index);
    return u64_t'(32'h1000_0000 + index * 7919);
  endfunction

  task setup_basic(int accounts = 8, int instruments = 8);
    wait_ready();
    stage_global(0);
    for (int account = 0; account < accounts; account++) stage_account(account, open_account());
    for (int index = 0; index < instruments; index++) begin
      stage_instrument(index, open_instrument());
      insert_instrument(instrument_id(index), index);
    end
    commit_and_settle();
    for (int session = 0; session < num_sessions; session++) begin
      clients[session].accounts.delete();
      clients[session].instruments.delete();
      for (int account = 0; account < accounts; account++)
      clients[session].accounts.push_back(account);
      for (int index = 0; index < instruments; index++) begin
        clients[session].instruments.push_back(instrument_id(index));
      end
    end
    $display("configured %0d accounts and %0d instruments at cycle %0d", accounts, instruments,
             cycle);
  endtask

  // Traffic helpers
  task send_order(int session, order_rec_t rec, int gap = 0, longint done_cycle = -1);
    clients[session].send(rec, gap, done_cycle);
  endtask

  task wait_decision(int session, u64_t seq, output szp_txn txn);
    longint start = cycle;
    txn = null;
    while (!decided[session].exists(
        seq[31:0]
    ) || decided[session][seq[31:0]] == null || !decided[session][seq[31:0]].processed) begin
      @(posedge misc.clk);
      if (cycle - start > 2000) begin
        szp_tb_log::error($sformatf("no decision for session %0d sequence %0d", session, seq));
        return;
      end
    end
    txn = decided[session][seq[31:0]];
  endtask

  // Send a record and return its decision once the model has applied it
  task order(int session, order_rec_t rec, output szp_txn txn);
    decided[session].delete(rec.seq_num);
    send_order(session, rec);
    wait_decision(session, rec.seq_num, txn);
  endtask

  // An execution report for an order the gate forwarded
  function exec_rec_t report_for(int session, logic [7:0] msg_type, szp_txn forwarded,
                                 longint quantity = 0, longint price = 0);
    order_rec_t rec = forwarded.out_image;
    return szp_tb_records::report(
        msg_type,
        session,
        venues[session].next_seq++,
        rec.coid,
        rec.account,
        rec.instrument,
        rec.side,
        rec.handle,
        rec.generation,
        quantity,
        price
    );
  endfunction

  function void send_report(int session, exec_rec_t rec, int gap = 0, longint done_cycle = -1);
    szp_tb_packet packet = szp_tb_packet::from_image(rec);
    packet.gap = gap;
    packet.done_cycle_target = done_cycle;
    exec_drivers[session].send(packet);
  endfunction

  function void send_reference(int index, longint price, bit clear = 0, longint done_cycle = -1);
    ref_rec_t rec = '0;
    szp_tb_packet packet;
    rec.msg_type = TYPE_REFERENCE;
    rec.flags[REF_FLAG_CLEAR] = clear;
    rec.instrument_index = 32'(index);
    rec.price = price;
    packet = szp_tb_packet::from_reference(rec);
    packet.done_cycle_target = done_cycle;
    reference_driver.send(packet);
  endfunction

  // Wait until every record is sent, decided and applied
  task wait_quiet(int settle = 40);
    bit quiet;
    int calm = 0;
    while (calm < settle) begin
      @(posedge misc.clk);
      quiet = !board.busy() && reference_driver.idle();
      for (int session = 0; session < num_sessions; session++) begin
        if (!order_drivers[session].idle() || !exec_drivers[session].idle() || !venues[session].idle()) begin
          quiet = 0;
        end
      end
      calm = quiet ? calm + 1 : 0;
    end
  endtask

  // Run random traffic on the given sessions until each has sent its share
  task random_traffic(int sessions, int records, int gap_max = 0, int bubble_percent = 0);
    for (int session = 0; session < sessions; session++) begin
      order_drivers[session].gap_max = gap_max;
    end
    for (int sent = 0; sent < records; sent++) begin
      for (int session = 0; session < sessions; session++) begin
        clients[session].send(clients[session].random_record(), 0, -1, bubble_percent);
      end
      // Hold orders back while reports queue up, so that the venue's answers keep pace
      while (order_drivers[0].queue.size() > 4 || exec_drivers[0].queue.size() > 8)
      @(posedge misc.clk);
      if (sent % 5000 == 4999) begin
        $display("progress: %0d of %0d records sent at cycle %0d", sent + 1, records, cycle);
        $fflush();
      end
    end
  endtask

  // Final checks and verdict
  task finish_checks();
    wait_quiet();
    model.check_invariants("end of test");
    check_registers();
    check_ledgers();
    check_all_counters();
  endtask

  // Read one account's counters, with command 1 to read and 2 to read and clear
  task read_counters(int account, int command, output bit hit,
                     output logic [LIMIT_ENTRY_W-1:0] data);
    logic [31:0] status;
    logic [31:0] word_value;
    write(REG_READ_TABLE, 32'(COUNTER_TABLE));
    write(REG_READ_INDEX, 32'(account));
    write(REG_READ_CMD, 32'(command));
    do read(REG_READ_STATUS, status); while (status[0]);
    hit  = status[1];
    data = '0;
    for (int word = 0; word < szp_tb_scoreboard::COUNTER_WORDS; word++) begin
      read(REG_READ_DATA + 16'(4 * word), word_value);
      data[32*word+:32] = word_value;
    end
  endtask

  // Compare one account's counters with the model's counts
  task check_counters(int account, int command = READ_COUNTERS);
    bit hit;
    logic [LIMIT_ENTRY_W-1:0] data;
    int unsigned want;
    bit in_range = account < num_accounts;
    bit counted = in_range && board.account_counts.exists(account);
    read_counters(account, command, hit, data);
    if (hit != in_range) begin
      szp_tb_log::error($sformatf("counters of account %0d: hit %0b", account, hit));
    end
    for (int word = 0; word < szp_tb_scoreboard::COUNTER_WORDS; word++) begin
      want = counted ? board.account_counts[account][word] : 0;
      if (data[32*word+:32] != want) begin
        szp_tb_log::error($sformatf(
                          "counters of account %0d (command %0d): word %0d is %0d, model %0d",
                          account,
                          command,
                          word,
                          data[32*word+:32],
                          want
                          ));
      end
    end
  endtask

  // Every account that the model counted, a few that it did not, and one out of range
  task check_all_counters(int untouched = 3);
    int accounts  [$];
    int spare = 0;
    foreach (board.account_counts[account]) accounts.push_back(account);
    for (int tries = 0; tries < 64 && spare < untouched; tries++) begin
      int account = int'($urandom_range(num_accounts - 1));
      if (board.account_counts.exists(account) || account inside {accounts}) continue;
      accounts.push_back(account);
      spare++;
    end
    foreach (accounts[k]) check_counters(accounts[k]);
    check_counters(num_accounts);
    $display("counters: %0d accounts compared (%0d untouched) and one out of range",
             accounts.size(), spare);
  endtask

  // Register accesses answered with an error
  task write_refused(logic [15:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF);
    longint data_cycle;
    axil.expected_response = 2'b10;
    axil.strobe = strobe;
    axil.write(address, data, data_cycle);
    axil.strobe = 4'hF;
    axil.expected_response = 2'b00;
  endtask

  task read_refused(logic [15:0] address);
    logic [31:0] data;
    axil.expected_response = 2'b10;
    axil.read(address, data);
    axil.expected_response = 2'b00;
  endtask

  // Read one row through the readback registers
  task read_row(int table_select, int index, u64_t key, int words, output bit hit,
                output logic [LIMIT_ENTRY_W-1:0] data);
    logic [31:0] status;
    logic [31:0] word_value;
    write(REG_READ_TABLE, 32'(table_select));
    write(REG_READ_INDEX, 32'(index));
    write(REG_READ_KEY, key[31:0]);
    write(REG_READ_CMD, 32'd1);
    do read(REG_READ_STATUS, status); while (status[0]);
    hit  = status[1];
    data = '0;
    for (int word = 0; word < words; word++) begin
      read(REG_READ_DATA + 16'(4 * word), word_value);
      data[32*word+:32] = word_value;
    end
  endtask

  // Compare the ledgers and order states with the model at quiescence
  task check_ledgers(int limit = 64);
    bit hit;
    logic [LIMIT_ENTRY_W-1:0] data;
    int accounts[$];
    u64_t pairs[$];
    int handles[$];
    foreach (model.accounts[account]) accounts.push_back(account);
    accounts.shuffle();
    if (accounts.size() > limit) accounts = accounts[0:limit-1];
    accounts.push_back(num_accounts - 1);
    foreach (model.entries[key]) pairs.push_back(key);
    foreach (model.fill_quantity[key]) if (!model.entries.exists(key)) pairs.push_back(key);
    pairs.shuffle();
    if (pairs.size() > limit) pairs = pairs[0:limit-1];
    foreach (model.orders[handle]) handles.push_back(handle);
    handles.shuffle();
    if (handles.size() > limit) handles = handles[0:limit-1];

    foreach (accounts[k]) begin
      szp_model_account row = model.accounts.exists(
          accounts[k]
      ) ? model.accounts[accounts[k]] : null;
      wide_t expected[4];
      read_row(0, accounts[k], 0, 16, hit, data);
      expected[0] = row == null ? 0 : row.open_buy;
      expected[1] = row == null ? 0 : row.open_sell;
      expected[2] = row == null ? 0 : row.net;
      expected[3] = row == null ? 0 : row.gross;
      if (!hit) szp_tb_log::error($sformatf("readback: account %0d missed", accounts[k]));
      for (int field = 0; field < 4; field++) begin
        if (wide_t'(data[128*field+:128]) != expected[field]) begin
          szp_tb_log::error($sformatf(
                            "readback: account %0d field %0d reads %0d, the model holds %0d",
                            accounts[k],
                            field,
                            $signed(
                                data[128*field+:128]
                            ),
                            expected[field]
                            ));
        end
      end
    end
    read_row(0, num_accounts, 0, 1, hit, data);
    if (hit) szp_tb_log::error("readback: an account out of range hits");

    foreach (pairs[k]) begin
      int account = int'(pairs[k] >> 32);
      u64_t instrument = pairs[k] & 64'hFFFF_FFFF;
      szp_model_entry entry = model.entries.exists(pairs[k]) ? model.entries[pairs[k]] : null;
      read_row(1, account, instrument, 12, hit, data);
      if (hit != (entry != null)) begin
        szp_tb_log::error($sformatf(
                          "readback: pair %0d/%0d hit %0d (P %0d OB %0d OS %0d), the model has %0d entry",
                          account,
                          instrument,
                          hit,
                          $signed(
                              data[63:0]
                          ),
                          data[127:64],
                          data[191:128],
                          entry != null
                          ));
      end else if (entry != null) begin
        if (wide_t'($signed(
                data[63:0]
            )) != entry.position || wide_t'(data[127:64]) != entry.open_buy_qty || wide_t'(
                data[191:128]) != entry.open_sell_qty || wide_t'(data[383:256]) != entry.net) begin
          szp_tb_log::error($sformatf(
                            "readback: pair %0d/%0d reads P %0d OB %0d OS %0d net %0d, the model holds %0d %0d %0d %0d",
                            account,
                            instrument,
                            $signed(
                                data[63:0]
                            ),
                            data[127:64],
                            data[191:128],
                            $signed(
                                data[383:256]
                            ),
                            entry.position,
                            entry.open_buy_qty,
                            entry.open_sell_qty,
                            entry.net
                            ));
        end
      end
    end

    foreach (handles[k]) begin
      szp_model_order order = model.orders[handles[k]];
      logic [7:0] flags;
      logic [7:0] expected_flags;
      read_row(2, handles[k], 0, 16, hit, data);
      flags = data[7:0];
      expected_flags = {
        3'b000,
        order.cancel_pending && order.live,
        order.replace_pending && order.live,
        order.sell,
        order.live,
        1'b1
      };
      if (flags[4:0] != expected_flags[4:0] || data[15:8] != 8'(order.generation) ||
          data[23:16] != 8'(order.session) || data[39:24] != 16'(order.account) ||
          data[71:40] != order.instrument[31:0] || data[135:72] != order.coid ||
          wide_t'(data[455:360]) != szp_gate_model::reserved_notional(
              order
          ) || wide_t'(data[487:456]) != szp_gate_model::reserved_quantity(
              order
          )) begin
        szp_tb_log::error($sformatf(
                          "readback: handle %0d reads flags %02h generation %0d R %0d Q %0d, the model holds %02h %0d %0d %0d",
                          handles[k],
                          flags,
                          data[15:8],
                          data[455:360],
                          data[487:456],
                          expected_flags,
                          order.generation,
                          szp_gate_model::reserved_notional(
                              order
                          ),
                          szp_gate_model::reserved_quantity(
                              order
                          )
                          ));
      end else if (order.live && (data[199:136] != 64'(szp_gate_model::magnitude_of(
              order.price
          )) || data[231:200] != 32'(order.quantity) || data[359:328] != 32'(order.filled))) begin
        szp_tb_log::error($sformatf(
                          "readback: handle %0d terms %0d x %0d filled %0d, the model holds %0d x %0d filled %0d",
                          handles[k],
                          data[199:136],
                          data[231:200],
                          data[359:328],
                          szp_gate_model::magnitude_of(
                              order.price
                          ),
                          order.quantity,
                          order.filled
                          ));
      end
    end
    $display("readback: %0d accounts, %0d account-instrument pairs and %0d order states compared",
             accounts.size(), pairs.size(), handles.size());
  endtask

  task check_registers();
    logic [31:0] value;
    read(REG_ID, value);
    if (value != ID_VALUE) szp_tb_log::error($sformatf("ID reads %08h", value));
    read(REG_ANOMALY_COUNT, value);
    if (value != 32'(model.anomaly_count)) begin
      szp_tb_log::error(
          $sformatf("anomaly count reads %0d, the model counts %0d", value, model.anomaly_count));
    end
    read(REG_REF_DROP_COUNT, value);
    if (value != 32'(board.references_dropped)) begin
      szp_tb_log::error(
          $sformatf(
          "dropped reference count reads %0d, the model counts %0d", value, board.references_dropped
          ));
    end
    for (int session = 0; session < num_sessions; session++) begin
      read(REG_SESSION_BASE + REG_SESSION_STRIDE * 16'(session) + 16'h8, value);
      if (value != model.expected_order_seq[session][31:0]) begin
        szp_tb_log::error($sformatf(
                          "session %0d expects order sequence %0d, the model %0d",
                          session,
                          value,
                          model.expected_order_seq[session]
                          ));
      end
      read(REG_SESSION_BASE + REG_SESSION_STRIDE * 16'(session) + 16'hC, value);
      if (value != model.expected_exec_seq[session][31:0]) begin
        szp_tb_log::error($sformatf(
                          "session %0d expects report sequence %0d, the model %0d",
                          session,
                          value,
                          model.expected_exec_seq[session]
                          ));
      end
    end
    $display("registers: %0d flagged reports, %0d dropped reference records", model.anomaly_count,
             board.references_dropped);
  endtask

  function void finish();
    int errors;
    if (finished) return;
    finished = 1;
    board.report_latency();
    board.check_exec_beats();
    board.audit.finish();
    commands.finish(cycle);
    if (board.pending_orders() != 0) begin
      szp_tb_log::error($sformatf("%0d order records have no decision at the end of the test",
                                  board.pending_orders()));
    end
    $display("invariants: %0d accepted orders checked against the limits of their epochs, %0d of them while an instrument command left the index open",
             model.epoch_limit_checks, model.epoch_index_choices);
    $display(
        "orders %0d (accepted %0d, rejected %0d), reports %0d, anomalies %0d, free outcomes %0d",
        board.orders_done, model.accepted_count, model.rejected_count, board.reports_done,
        model.anomaly_count, board.free_outcomes);
    $display("reject reasons:%s", reason_summary());
    $display("reference records %0d, dropped %0d", board.references_done, board.references_dropped);
    $display("s_ref stalls: %0d cycles judged, %0d under a framing hold, %0d with two updates waiting, %0d against the hold rule",
             reference_input.stalls_judged, reference_input.stalls_framing,
             reference_input.stalls_waiting, reference_input.illegal_stalls);
    $display("s_ref holds with two updates waiting: %0d runs, longest %0d cycles",
             reference_input.hold_runs, reference_input.hold_longest);
    $display("register reads checked: %0d of write-only registers, %0d of KILL_SESSION, %0d of STATUS",
             model.registers.write_only_reads, model.registers.kill_session_reads,
             model.registers.status_reads);
    errors = szp_tb_log::errors + model.errors;
    if (errors == 0 && board.orders_done > 0) $display("TEST PASSED %s", test_name);
    else if (errors == 0) szp_tb_log::error("no order was decided");
    else $display("ERROR %s failed with %0d errors", test_name, errors);
    $finish;
  endfunction

  function string reason_summary();
    string text = "";
    foreach (board.reason_seen[reason]) begin
      if (reason != 0) text = {text, $sformatf(" %0d:%0d", reason, board.reason_seen[reason])};
    end
    return text;
  endfunction
endclass
