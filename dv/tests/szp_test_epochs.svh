// Epochs, commits and lowered limits

// A commit written at every offset around a record's completion
class szp_test_commit_boundary extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    szp_instrument_entry tight;
    szp_instrument_entry open;
    order_rec_t rec;
    szp_txn txn;
    u64_t coid;
    longint target;
    longint commit_cycle;
    int reached[int];
    venue_off();
    bring_up(4, 4);
    open = env.open_instrument();
    tight = env.open_instrument();
    tight.max_quantity = 50;

    for (int offset = -4; offset <= 12; offset++) begin
      for (int round = 0; round < 2; round++) begin
        env.stage_instrument(0, round == 0 ? tight : open);
        target = env.cycle + 40;
        rec = env.clients[0].new_order(0, env.instrument_id(0), 0, 100, 1000, coid);
        env.decided[0].delete(rec.seq_num);
        env.send_order(0, rec, 0, target);
        fork
          begin
            env.wait_until(target - offset - 1);
            env.commit(commit_cycle);
          end
        join
        env.wait_decision(0, rec.seq_num, txn);
        if (txn != null && commit_cycle >= 0) begin
          reached[int'(txn.done_cycle-commit_cycle)] = 1;
          step($sformatf(
               "commit %0d cycles before completion: epoch %0d, reason %0d",
               txn.done_cycle - commit_cycle,
               txn.epoch,
               txn.on_reject_port ? int'(txn.order().reason) : 0
               ));
        end
        env.wait_cycles(10);
      end
    end

    step("stacked commits");
    env.stage_instrument(0, tight);
    for (int index = 0; index < 3; index++) env.commit(commit_cycle);
    env.wait_cycles(10);
    new_order(0, 0, env.instrument_id(0), 0, 100, 1000, REASON_MAX_QUANTITY,
              "after stacked commits", txn);
    expect_reached(reached.exists(2), "commit during the fourth beat");
    expect_reached(reached.exists(7), "commit 7 cycles before completion");
    expect_reached(reached.exists(8), "commit 8 cycles before completion");
    env.finish_checks();
  endtask
endclass

// Limits lowered below the exposure, with risk-reducing orders and cancels flowing
class szp_test_lowered_limits extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    szp_txn txn;
    szp_txn buy;
    szp_txn resting;
    szp_txn sell;
    szp_instrument_entry entry;
    longint big = unlimited();
    venue_off();
    bring_up(8, 8);

    step("build a long position and a resting buy");
    new_order(0, 1, env.instrument_id(0), 0, 100, 1000, REASON_NONE, "buy", buy);
    report(0, EXEC_FILL, buy, 100, 1000);
    new_order(0, 1, env.instrument_id(0), 0, 50, 1000, REASON_NONE, "resting buy", resting);

    step("lower every limit to zero");
    limit_account(1, 0, 0, 0, big, 0);
    entry = env.open_instrument();
    entry.max_long = 0;
    entry.max_short = 0;
    env.stage_instrument(0, entry);
    env.commit_and_settle();

    new_order(0, 1, env.instrument_id(0), 0, 10, 1000, REASON_OPEN_BUY_LIMIT, "risk-increasing buy",
              txn);
    new_order(0, 1, env.instrument_id(0), 1, 10, 1000, REASON_NONE, "risk-reducing sell", sell);
    new_order(0, 1, env.instrument_id(0), 1, 90, 1000, REASON_NONE, "sell to flat", txn);
    new_order(0, 1, env.instrument_id(0), 1, 1, 1000, REASON_OPEN_SELL_LIMIT, "sell past flat",
              txn);
    expect_order(0, replace_of(0, sell, 5, 1000), REASON_NONE, "replace lowering quantity", txn);
    expect_order(0, cancel_of(0, resting), REASON_NONE, "cancel under lowered limits", txn);
    report(0, EXEC_CANCELLED, resting);
    report(0, EXEC_REPLACED, sell);
    new_order(0, 1, env.instrument_id(1), 1, 1, 1000, REASON_OPEN_SELL_LIMIT,
              "sell on a flat instrument", txn);

    step("net short is never skipped");
    limit_account(2, big, big, big, 450_000, big);
    env.commit_and_settle();
    new_order(0, 2, env.instrument_id(2), 0, 100, 1000, REASON_NONE, "long on instrument 2", buy);
    report(0, EXEC_FILL, buy, 100, 1000);
    new_order(0, 2, env.instrument_id(3), 1, 500, 1000, REASON_NONE, "short on instrument 3", sell);
    report(0, EXEC_FILL, sell, 500, 1000);
    new_order(0, 2, env.instrument_id(2), 1, 60, 1000, REASON_NET_SHORT_LIMIT,
              "reducing sell past net short", txn);
    new_order(0, 2, env.instrument_id(2), 1, 50, 1000, REASON_NONE, "reducing sell at net short",
              txn);

    step("buy that reduces a short");
    limit_account(2, 0, big, 0, big, 0);
    env.commit_and_settle();
    new_order(0, 2, env.instrument_id(3), 0, 100, 1000, REASON_NONE, "risk-reducing buy", txn);
    new_order(0, 2, env.instrument_id(3), 0, 401, 1000, REASON_OPEN_BUY_LIMIT, "buy past flat",
              txn);
    env.finish_checks();
  endtask
endclass

// Epoch counter preset near the wrap of the 32-bit field, with an entry left untouched across it
class szp_test_epoch_wrap extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    logic [31:0] low;
    logic [31:0] high;
    u64_t start = 64'hFFFF_FFF0;
    szp_instrument_entry tight;
    szp_txn txn;
    venue_off();
    env.reset_block();
    env.wait_ready();

    step("preset the epoch before any record");
    env.write(REG_EPOCH_LOW, start[31:0]);
    env.write(REG_EPOCH_HIGH, start[63:32]);
    env.read(REG_EPOCH_LOW, low);
    env.read(REG_EPOCH_HIGH, high);
    if ({high, low} != start)
      szp_tb_log::error($sformatf("epoch reads %08h_%08h after the preset", high, low));
    env.model.epoch_base = start;
    env.setup_basic(4, 4);
    tight = env.open_instrument();
    tight.max_quantity = 50;
    env.stage_instrument(1, tight);
    env.commit_and_settle();
    new_order(0, 0, env.instrument_id(1), 0, 100, 1000, REASON_MAX_QUANTITY, "tight entry in force",
              txn);

    step("commit across the wrap, restaging only instrument 0");
    for (int round = 0; round < 24; round++) begin
      tight.max_quantity = round % 2 == 0 ? 32'd5 : 32'd500;
      env.stage_instrument(0, tight);
      env.commit_and_settle();
      new_order(0, 1, env.instrument_id(0), 0, 10, 1000,
                round % 2 == 0 ? REASON_MAX_QUANTITY : REASON_NONE, "restaged entry", txn);
      new_order(0, 1, env.instrument_id(1), 1, 100, 1000, REASON_MAX_QUANTITY, "untouched entry",
                txn);
    end
    env.read(REG_EPOCH_LOW, low);
    env.read(REG_EPOCH_HIGH, high);
    if ({high, low} != env.model.epoch_at(env.cycle)) begin
      szp_tb_log::error(
          $sformatf("epoch reads %08h_%08h, expected %0h", high, low, env.model.epoch_at(env.cycle)
          ));
    end
    expect_reached(env.model.epoch_at(env.cycle) > 64'hFFFF_FFFF, "epoch past the 32-bit wrap");
    env.finish_checks();
  endtask
endclass

// Register map, refused accesses, staging read-back and the staging hold after a commit
class szp_test_register_access extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task expect_register(logic [15:0] address, logic [31:0] expected, string what);
    logic [31:0] value;
    env.read(address, value);
    if (value != expected)
      szp_tb_log::error($sformatf("%s reads %08h, expected %08h", what, value, expected));
  endtask

  task run();
    logic [31:0] value;
    logic [LIMIT_ENTRY_W-1:0] entry_bits;
    logic [LIMIT_ENTRY_W-1:0] read_back;
    szp_instrument_entry entry;
    longint commit_cycle;
    int result;
    szp_txn txn;
    venue_off();
    env.reset_block();
    env.wait_ready();

    step("identification and reset values");
    expect_register(REG_ID, ID_VALUE, "ID");
    expect_register(REG_VERSION, 32'h0001_0000, "VERSION");
    expect_register(REG_BUILD, {
                    8'($clog2(env.num_handles)),
                    8'($clog2(env.num_instruments)),
                    8'($clog2(env.num_accounts)),
                    8'(env.num_sessions)
                    }, "BUILD");
    expect_register(REG_STATUS, 32'd0, "STATUS");
    expect_register(REG_IRQ_STATUS, 32'd0, "IRQ_STATUS");
    expect_register(REG_SCRATCH, 32'd0, "SCRATCH");
    for (int session = 0; session < env.num_sessions; session++) begin
      logic [15:0] base = REG_SESSION_BASE + REG_SESSION_STRIDE * 16'(session);
      expect_register(base, 32'd0, "SESSION_CONTROL");
      expect_register(base + 16'h4, 32'd6, "SESSION_CANCEL_GAP");
      expect_register(base + 16'h8, 32'd1, "SESSION_ORDER_SEQ");
      expect_register(base + 16'hC, 32'd1, "SESSION_EXEC_SEQ");
    end

    step("read-write registers");
    env.write(REG_SCRATCH, 32'hA5C3_0F96);
    expect_register(REG_SCRATCH, 32'hA5C3_0F96, "SCRATCH");
    env.write(REG_IRQ_MASK, 32'd1);
    expect_register(REG_IRQ_MASK, 32'd1, "IRQ_MASK");
    env.write(REG_IRQ_MASK, 32'd0);
    env.write(REG_SESSION_BASE + 16'h4, 32'd2);
    expect_register(REG_SESSION_BASE + 16'h4, 32'd6, "cancel gap below 6");
    env.write(REG_SESSION_BASE + 16'h4, 32'd100);
    expect_register(REG_SESSION_BASE + 16'h4, 32'd100, "cancel gap");
    env.write(REG_SESSION_BASE, 32'd1);
    expect_register(REG_SESSION_BASE, 32'd1, "SESSION_CONTROL");
    env.write(REG_KILL_ACCOUNT, 32'd17);
    expect_register(REG_KILL_ACCOUNT, 32'd17, "KILL_ACCOUNT");
    env.write(REG_KILL_ACCOUNT, 32'd0);

    step("refused accesses");
    env.read_refused(16'h0030);
    env.read_refused(16'h07FC);
    env.write_refused(16'h0030, 32'd1);
    env.write_refused(REG_ID, 32'd1);
    env.write_refused(REG_STATUS, 32'd1);
    env.write_refused(REG_STAGE_STATUS, 32'd1);
    env.write_refused(REG_READ_STATUS, 32'd1);
    env.write_refused(REG_SESSION_BASE + 16'h8, 32'd5);
    env.write_refused(REG_SCRATCH, 32'hFFFF_FFFF, 4'b0011);
    expect_register(REG_SCRATCH, 32'hA5C3_0F96, "SCRATCH after a partial-strobe write");
    env.write_refused(REG_STAGE_CMD, 32'd7);
    env.write_refused(REG_INSTR_CMD, 32'd5);
    env.write_refused(REG_READ_CMD, 32'd2);

    step("instrument find");
    env.setup_basic(4, 4);
    env.instrument_command(3, env.instrument_id(2), 0, result);
    env.read(REG_INSTR_STATUS, value);
    if (result != env.INSTR_OK || value[31:16] != 16'd2) begin
      szp_tb_log::error($sformatf("find of instrument index 2: status %08h", value));
    end
    env.instrument_command(3, 64'h0BAD_0003, 0, result);
    if (result != env.INSTR_NOT_FOUND)
      szp_tb_log::error($sformatf("find of an absent ID: result %0d", result));

    step("staging read-back follows the epoch");
    entry = env.open_instrument();
    entry.max_quantity = 77;
    entry_bits = entry.pack();
    env.stage_instrument(3, entry);
    env.stage_read(TABLE_INSTRUMENT, 3, read_back);
    if (read_back == entry_bits) szp_tb_log::error("staged version is read back before the commit");
    env.commit_and_settle();
    env.stage_read(TABLE_INSTRUMENT, 3, read_back);
    if (read_back != entry_bits) szp_tb_log::error("committed version is not the one read back");
    new_order(0, 0, env.instrument_id(3), 0, 78, 1000, REASON_MAX_QUANTITY,
              "quantity over the new maximum", txn);

    step("staging held after a commit boundary");
    env.commit(commit_cycle);
    env.wait_until(commit_cycle + 10);
    entry.max_quantity = 40;
    env.write(REG_STAGE_TABLE, 32'(TABLE_INSTRUMENT));
    env.write(REG_STAGE_INDEX, 32'd3);
    entry_bits = entry.pack();
    for (int word = 0; word < LIMIT_ENTRY_W / 32; word++) begin
      env.write(REG_STAGE_DATA + 16'(4 * word), entry_bits[32*word+:32]);
    end
    env.write(REG_STAGE_CMD, 32'd1);
    env.read(REG_STAGE_STATUS, value);
    if (!value[0]) szp_tb_log::error("staging inside the hold window is not busy");
    env.write_refused(REG_STAGE_INDEX, 32'd4);
    do env.read(REG_STAGE_STATUS, value); while (value[0]);
    if (env.cycle < commit_cycle + COMMIT_LAG + STAGE_HOLD) begin
      szp_tb_log::error(
          $sformatf("staging finished at cycle %0d, inside the hold", env.cycle - commit_cycle));
    end
    env.model.stage(TABLE_INSTRUMENT, 3, entry_bits, env.cycle);
    new_order(0, 0, env.instrument_id(3), 0, 60, 1000, REASON_NONE, "old maximum until the commit",
              txn);
    env.commit_and_settle();
    new_order(0, 0, env.instrument_id(3), 0, 60, 1000, REASON_MAX_QUANTITY,
              "new maximum after the commit", txn);

    step("status after the first record");
    expect_register(REG_STATUS, 32'd2, "STATUS after a record");
    env.write_refused(REG_EPOCH_LOW, 32'd5);
    env.finish_checks();
  endtask
endclass

// Commits written while m_aud is stalled, first below the high water and then with the audit hold
// up, each timed from its write handshake
class szp_test_commit_audit_stall extends szp_test;
  localparam int SESSIONS_HELD_CYCLES = 3;

  int write_lead;
  bit stop;
  int commits;
  int held_total;
  int reached[int];
  bit held_cycles[longint];

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Cycles from the start of a register write to its data handshake with nothing in the way
  task calibrate();
    longint start = env.cycle;
    longint data_cycle;
    env.axil.write(REG_SCRATCH, 32'h1234, data_cycle);
    write_lead = int'(data_cycle - start);
    step($sformatf("register writes complete %0d cycles after they start", write_lead));
  endtask

  // Write one commit and check that its handshake took no more than any register write
  task timed_commit(string what, output longint commit_cycle);
    longint start = env.cycle;
    env.commit(commit_cycle);
    commits++;
    if (commit_cycle < 0) begin
      szp_tb_log::error($sformatf("%s: the commit write was not taken", what));
      return;
    end
    if (commit_cycle - start != write_lead) begin
      szp_tb_log::error($sformatf("%s: the commit handshake took %0d cycles, a register write %0d",
                                  what, commit_cycle - start, write_lead));
    end
  endtask

  // Clients on every session send back to back until stopped
  task run_clients();
    while (!stop) begin
      for (int session = 0; session < env.num_sessions; session++) begin
        if (env.order_drivers[session].queue.size() < 2)
          env.clients[session].send(env.clients[session].random_record());
      end
      env.wait_cycles(1);
    end
  endtask

  task start_clients();
    stop = 0;
    fork
      run_clients();
    join_none
  endtask

  task stop_clients();
    stop = 1;
    env.audit_sink_stalled = 0;
    env.wait_quiet();
  endtask

  // Every s_ord with a beat waiting has been held for a few cycles, which only the audit hold does
  // to well-formed traffic on ready sinks
  task wait_audit_hold(int limit);
    int held = 0;
    longint start = env.cycle;
    while (held < SESSIONS_HELD_CYCLES && env.cycle - start < limit) begin
      bit all_held = 1;
      env.wait_cycles(1);
      for (int session = 0; session < env.num_sessions; session++) begin
        if (!env.order_inputs[session].vif.tvalid || env.order_inputs[session].vif.tready)
          all_held = 0;
      end
      held = all_held ? held + 1 : 0;
    end
    if (held < SESSIONS_HELD_CYCLES)
      szp_tb_log::error($sformatf("the audit hold did not come up within %0d cycles", limit));
  endtask

  // Records that completed close to a commit carry the epoch of their side of Tc+8
  function void note_offsets(longint commit_cycle, u64_t epoch_before);
    for (int session = 0; session < env.num_sessions; session++) begin
      foreach (env.decided[session][seq]) begin
        szp_txn txn = env.decided[session][seq];
        longint offset;
        order_rec_t out;
        if (txn == null || !txn.processed) continue;
        offset = txn.done_cycle - commit_cycle;
        if (offset < 0 || offset > 16) continue;
        out = txn.out_image;
        reached[int'(offset)]++;
        if (offset == 7 || offset == 8) begin
          u64_t want = offset == 8 ? epoch_before + 1 : epoch_before;
          if (out.epoch != want[EPOCH_FIELD_W-1:0]) begin
            szp_tb_log::error($sformatf(
                              "record completing at Tc+%0d of the commit at %0d carries epoch %0d, expected %0d",
                              offset, commit_cycle, out.epoch, want));
          end
        end
      end
    end
  endfunction

  // Cycles in which every s_ord had a beat waiting and was held
  task watch_held();
    forever begin
      bit all_held = 1;
      @(posedge env.misc.clk);
      for (int session = 0; session < env.num_sessions; session++) begin
        if (!env.order_inputs[session].vif.tvalid || env.order_inputs[session].vif.tready)
          all_held = 0;
      end
      if (all_held) held_cycles[env.misc.cycle] = 1;
    end
  endtask

  task run();
    int rounds = 16;
    int burst = 6;
    longint commit_cycle;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("burst=%d", burst));
    venue_off();
    bring_up(16, 16);
    calibrate();
    fork
      watch_held();
    join_none

    // Below the high water: records placed around each commit show its boundary
    step("m_aud stalled below the high water, commits with records completing around Tc+8");
    env.audit_sink_stalled = 1;
    for (int round = 0; round < 4; round++) begin
      for (int offset = 6; offset <= 9; offset++) begin
        longint predicted = env.cycle + write_lead + 30;
        u64_t epoch_before = env.model.committed_epoch(env.cycle);
        for (int session = 0; session < env.num_sessions; session++) begin
          order_rec_t rec = env.clients[session].random_record();
          env.decided[session].delete(rec.seq_num);
          env.send_order(session, rec, 0, predicted + offset + session % 2);
        end
        env.wait_until(predicted - write_lead);
        timed_commit($sformatf("commit below the high water, round %0d", round), commit_cycle);
        env.wait_cycles(40);
        note_offsets(commit_cycle, epoch_before);
        foreach (env.decided[session]) env.decided[session].delete();
      end
      env.audit_sink_stalled = 0;
      env.wait_quiet();
      env.audit_sink_stalled = 1;
    end
    env.audit_sink_stalled = 0;
    env.wait_quiet();
    foreach (reached[offset]) step($sformatf("%0d records at Tc+%0d of a commit below the high water",
                                             reached[offset], offset));
    expect_reached(reached.exists(7), "a record completing at Tc+7 with m_aud stalled");
    expect_reached(reached.exists(8), "a record completing at Tc+8 with m_aud stalled");

    // Hold up: bursts of commits, and m_aud resumes at a different commit of each burst
    step($sformatf("audit hold up, %0d bursts of %0d commits", rounds, burst));
    reached.delete();
    for (int round = 0; round < rounds; round++) begin
      longint commit_cycles[$];
      u64_t epochs[$];
      int held = 0;
      int resume = round % (burst + 1);
      env.audit_sink_stalled = 1;
      start_clients();
      wait_audit_hold(20000);
      for (int k = 0; k < burst; k++) begin
        if (k == resume) begin
          env.audit_sink_stalled = 0;
          env.audit_sink_ready = 1;
        end
        epochs.push_back(env.model.committed_epoch(env.cycle));
        timed_commit($sformatf("commit %0d of burst %0d", k, round), commit_cycle);
        commit_cycles.push_back(commit_cycle);
      end
      env.audit_sink_stalled = 0;
      env.audit_sink_ready = 1;
      env.wait_cycles(60);
      foreach (commit_cycles[k]) begin
        if (!held_cycles.exists(commit_cycles[k])) continue;
        held++;
        note_offsets(commit_cycles[k], epochs[k]);
      end
      stop_clients();
      env.audit_sink_ready = 0;
      foreach (env.decided[session]) env.decided[session].delete();
      step($sformatf("burst %0d: m_aud resumed before commit %0d, %0d commits written under the hold, %0d audit records checked",
                     round, resume, held, env.board.audit.records_checked));
      held_total += held;
    end
    foreach (reached[offset]) step($sformatf("%0d records at Tc+%0d of a commit written under the hold",
                                             reached[offset], offset));
    step($sformatf("%0d commits in all, %0d under the hold, peak audit FIFO bound %0d", commits,
                   held_total, env.board.audit.peak));
    expect_reached(held_total > 0, "a commit written under the audit hold");
    expect_reached(reached.exists(7) && reached.exists(8),
                   "records completing at Tc+7 and Tc+8 of a commit written under the hold");
    env.finish_checks();
  endtask
endclass
