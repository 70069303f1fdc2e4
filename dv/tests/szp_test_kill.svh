// Kill switch, cancel on disconnect and mass cancel

// Register access and side processes shared by the kill tests
virtual class szp_test_kill_base extends szp_test;
  localparam int KILL_BUSY = 0;
  localparam int KILL_DONE = 1;
  localparam int IRQ_KILL_DONE = 1;

  // Gate cancels of a session that can be in flight at once, and how far the search for the slot
  // of a gate cancel dropped at L runs
  localparam int CREDITS = 4;
  localparam longint SLOT_SEARCH = 20000;

  int write_lead;
  bit frozen;
  szp_tb_venue_action stash[MAX_SESSIONS][$];
  longint order_beats[MAX_SESSIONS][$];
  bit beats_reported[MAX_SESSIONS][longint];
  int saved_percent[MAX_SESSIONS][3];

  function new(szp_tb_env env);
    super.new(env);
    write_lead = 1;
  endfunction

  // Start the link watcher, the hold allowance and the s_ord beat log
  task kill_setup();
    env.board.hold = 8;
    env.board.audit.misc = env.misc;
    fork
      watch_links();
      watch_orders();
      hold_venues();
    join_none
  endtask

  // A falling link_up is seen in the cycle the design samples it
  task watch_links();
    logic [MAX_SESSIONS-1:0] previous = '1;
    forever begin
      @(posedge env.misc.clk);
      if (env.misc.rst) begin
        previous = env.misc.link_up;
        continue;
      end
      for (int session = 0; session < env.num_sessions; session++) begin
        if (previous[session] && !env.misc.link_up[session])
          env.model.kill.link_down(session, env.misc.cycle);
      end
      previous = env.misc.link_up;
    end
  endtask

  // Log s_ord beats and allow the kill hold while gate cancels may wait
  task watch_orders();
    forever begin
      @(posedge env.misc.clk);
      if (env.misc.rst || !env.model.kill.armed()) continue;
      for (int session = 0; session < env.num_sessions; session++) begin
        longint allowed = env.model.kill.hold_until(session, env.misc.cycle);
        int refusals = refusals_pending(session);
        if (env.order_inputs[session].vif.tvalid && env.order_inputs[session].vif.tready)
          order_beats[session].push_back(env.misc.cycle);
        if (refusals > 0 && env.misc.cycle + 2 > allowed) allowed = env.misc.cycle + 2;
        if (env.model.kill.resend_horizon(session) + 2 > allowed)
          allowed = env.model.kill.resend_horizon(session) + 2;
        if (allowed > env.order_inputs[session].stall_allowed_until)
          env.order_inputs[session].stall_allowed_until = allowed;

        // Four gate cancels sent again waiting for a slot hold s_exe. Their slots are known only
        // from their audit records, so such a stall is checked once they are.
        if (env.model.kill.resends_waiting(session) + refusals >= szp_kill_model::RESEND_EXEC_HOLD &&
            env.exec_inputs[session].deferred_until < env.misc.cycle + 2)
          env.exec_inputs[session].deferred_until = env.misc.cycle + 2;

        // A gate cancel dropped at L shows no slot, so a stall that only it explains is judged
        // once the slots of the session's other gate cancels are known
        if (env.model.kill.drops[session].size() > 0 &&
            env.order_inputs[session].deferred_until < env.misc.cycle + 2)
          env.order_inputs[session].deferred_until = env.misc.cycle + 2;
      end
    end
  endtask

  // A refusal of a cancel or replace not yet applied by the model can owe a gate cancel, which
  // holds s_ord from its L
  function int refusals_pending(int session);
    int count = 0;
    foreach (env.board.serial[position]) begin
      szp_txn txn = env.board.serial[position];
      exec_rec_t report;
      if (txn.kind != KIND_EXEC || txn.session != session) continue;
      report = txn.exec();
      if (report.msg_type inside {EXEC_CANCEL_REJECTED, EXEC_REPLACE_REJECTED}) count++;
    end
    return count;
  endfunction

  // Keep venue reports that could race a gate cancel back while the venue is frozen
  task hold_venues();
    forever begin
      @(posedge env.misc.clk);
      if (!frozen) continue;
      for (int session = 0; session < env.num_sessions; session++) begin
        szp_tb_venue_action kept[$];
        foreach (env.venues[session].actions[k]) begin
          szp_tb_venue_action action = env.venues[session].actions[k];
          if (action.kind inside {VENUE_ACK, VENUE_CANCEL_ANSWER}) kept.push_back(action);
          else stash[session].push_back(action);
        end
        env.venues[session].actions = kept;
      end
    end
  endtask

  function void freeze_venues();
    frozen = 1;
    for (int session = 0; session < env.num_sessions; session++) begin
      saved_percent[session][0] = env.venues[session].fill_percent;
      saved_percent[session][1] = env.venues[session].reject_percent;
      saved_percent[session][2] = env.venues[session].unsolicited_percent;
      env.venues[session].fill_percent = 0;
      env.venues[session].reject_percent = 0;
      env.venues[session].unsolicited_percent = 0;
    end
  endfunction

  function void thaw_venues();
    frozen = 0;
    for (int session = 0; session < env.num_sessions; session++) begin
      env.venues[session].fill_percent = saved_percent[session][0];
      env.venues[session].reject_percent = saved_percent[session][1];
      env.venues[session].unsolicited_percent = saved_percent[session][2];
      foreach (stash[session][k]) begin
        env.venues[session].schedule(stash[session][k].kind, stash[session][k].order,
                                     env.cycle + 4 + k);
      end
      stash[session].delete();
    end
  endfunction

  // Measure how many cycles a register write takes to its data handshake
  task calibrate();
    longint start;
    longint data_cycle;
    start = env.cycle;
    env.axil.write(REG_SCRATCH, 32'h5A5A, data_cycle);
    write_lead = int'(data_cycle - start);
    step($sformatf("register writes complete %0d cycles after they start", write_lead));
  endtask

  // Kill registers
  task read_status(output logic [31:0] status);
    env.read(REG_KILL_STATUS, status);
  endtask

  task wait_kill_idle();
    logic [31:0] status;
    longint start = env.cycle;
    do begin
      read_status(status);
      if (env.cycle - start > 5000) begin
        szp_tb_log::error($sformatf("KILL_STATUS busy for 5000 cycles, reads %08h", status));
        return;
      end
    end while (status[KILL_BUSY]);
  endtask

  task kill_write(logic [15:0] address, logic [31:0] data, bit refused, output longint data_cycle);
    env.axil.expected_response = refused ? 2'b10 : 2'b00;
    env.axil.write(address, data, data_cycle);
    env.axil.expected_response = 2'b00;
  endtask

  task kill_global(bit on, bit refused = 0, bit prepared = 0);
    longint data_cycle;
    if (!refused && !prepared) wait_kill_idle();
    kill_write(REG_KILL_GLOBAL, 32'(on), refused, data_cycle);
    if (!refused && data_cycle >= 0) env.model.kill.write_global(on, data_cycle);
  endtask

  task kill_sessions(logic [31:0] mask, bit refused = 0, bit prepared = 0);
    longint data_cycle;
    if (!refused && !prepared) wait_kill_idle();
    kill_write(REG_KILL_SESSION, mask, refused, data_cycle);
    if (!refused && data_cycle >= 0) env.model.kill.write_sessions(mask, data_cycle);
  endtask

  task kill_account(int account, bit on, bit refused = 0, bit prepared = 0);
    longint data_cycle;
    if (!prepared) begin
      if (!refused) wait_kill_idle();
      env.write(REG_KILL_ACCOUNT, 32'(account));
    end
    kill_write(REG_KILL_CMD, on ? 32'd1 : 32'd2, refused, data_cycle);
    if (!refused && data_cycle >= 0) env.model.kill.write_account(account, on, data_cycle);
  endtask

  task session_control(int session, bit cancel_on_disconnect);
    env.write(REG_SESSION_BASE + REG_SESSION_STRIDE * 16'(session), 32'(cancel_on_disconnect));
    env.model.kill.write_control(session, 32'(cancel_on_disconnect));
  endtask

  task cancel_gap(int session, int gap);
    env.write(REG_SESSION_BASE + REG_SESSION_STRIDE * 16'(session) + 16'h4, 32'(gap));
    env.model.kill.write_gap(session, 32'(gap));
  endtask

  function void set_link(int session, bit up);
    env.misc.link_up[session] <= up;
  endfunction

  // Wait for the done bit of the last kill, then for its gate cancels to be applied
  task wait_kill_done(int limit = 20000);
    logic [31:0] status;
    longint start = env.cycle;
    do begin
      read_status(status);
      if (env.cycle - start > limit) begin
        szp_tb_log::error($sformatf("kill not done after %0d cycles, KILL_STATUS reads %08h",
                                    limit, status));
        break;
      end
    end while (!status[KILL_DONE] || status[KILL_BUSY] || status[8+:MAX_SESSIONS] != 0);

    // Let the last gate cancels finish and reach the model
    env.wait_cycles(int'(RECORD_BEATS) + env.board.hold + 40);
    check_held();
    check_drop_holds();
  endtask

  // No s_ord beat is taken from the first to the last gate cancel of one sweep on a session, nor
  // from the cycle after a refusing report's L to the first beat of the gate cancel it owes. The
  // hold may end in the cycle of a first beat. A kill's gate cancels sent for orders the model had
  // already ruled out may come from a later sweep, so they do not stretch its window.
  function void check_held();
    foreach (env.model.kill.events[k]) begin
      szp_kill_event kill = env.model.kill.events[k];
      for (int session = 0; session < env.num_sessions; session++) begin
        longint first = -1;
        longint last = -1;
        foreach (kill.sent_beats[session][n]) begin
          if (kill.sent_late[session][n]) continue;
          if (first < 0) first = kill.sent_beats[session][n];
          last = kill.sent_beats[session][n];
        end
        if (last > first) check_window(session, first, last, kill.describe());
      end
    end
    for (int session = 0; session < env.num_sessions; session++) begin
      foreach (env.model.kill.resends[session][k]) begin
        szp_kill_candidate candidate = env.model.kill.resends[session][k];
        if (!candidate.sent) continue;
        check_window(session, candidate.trigger + 1, candidate.first_beat,
                     $sformatf("the refusal at L=%0d of handle %0d", candidate.trigger,
                               candidate.handle));
      end
    end
  endfunction

  // No s_ord beat from the first cycle up to the cycle before the last, each beat reported once
  function void check_window(int session, longint first, longint last, string what);
    foreach (order_beats[session][b]) begin
      if (order_beats[session][b] >= first && order_beats[session][b] < last) begin
        if (beats_reported[session].exists(order_beats[session][b])) return;
        beats_reported[session][order_beats[session][b]] = 1;
        szp_tb_log::error($sformatf(
                          "s_ord[%0d] took a beat at cycle %0d while gate cancels of %s waited (%0d to %0d)",
                          session, order_beats[session][b], what, first, last - 1));
        show_neighbours(session, order_beats[session][b]);
        return;
      end
    end
  endfunction

  // Cycles in which each gate cancel that may have been dropped at L holds s_ord of its session.
  // Its match enters the buffer no earlier than two cycles after the read at S+b. A gate cancel
  // of the same sweep on a higher handle that took a slot bounds its own slot, and otherwise it
  // takes the first slot of the session with no order record, no audit hold and a free credit once
  // it heads the offer. Its hold ends at its L.
  function void drop_windows(int session, ref longint starts[$], ref longint ends[$]);
    szp_kill_model kills = env.model.kill;
    szp_kill_candidate tail[$];
    longint tail_slots[$];
    longint credit_from[$];
    longint credit_to[$];
    starts.delete();
    ends.delete();

    // Credits held by the gate cancels seen on m_ord
    foreach (kills.events[e]) begin
      szp_kill_event kill = kills.events[e];
      foreach (kill.sent_slots[session][n]) begin
        credit_from.push_back(kill.sent_slots[session][n] + 1);
        credit_to.push_back(kill.sent_beats[session][n] - 1);
      end
    end
    foreach (kills.resends[session][k]) begin
      if (!kills.resends[session][k].sent) continue;
      credit_from.push_back(kills.resends[session][k].slot + 1);
      credit_to.push_back(kills.resends[session][k].first_beat - 1);
    end

    // Bound each by a later gate cancel of its sweep, or keep it for the search
    foreach (kills.drops[session][k]) begin
      szp_kill_candidate drop = kills.drops[session][k];
      longint behind = -1;
      if (drop.sent) continue;
      foreach (drop.kill.sent_slots[session][n]) begin
        if (drop.kill.sent_late[session][n] || drop.kill.sent_handles[session][n] <= drop.handle)
          continue;
        if (behind < 0 || drop.kill.sent_slots[session][n] < behind)
          behind = drop.kill.sent_slots[session][n];
      end
      if (behind < 0) begin
        tail.push_back(drop);
        continue;
      end
      starts.push_back(earliest_hold(drop));
      ends.push_back(behind - 1 + LEDGER_STAGE);
    end

    // Search the slots of the rest in the order of the offer
    tail.sort() with (longint'(item.kill.id) * 1_000_000 + longint'(item.handle));
    foreach (tail[k]) begin
      longint first = first_slot(tail[k]);
      longint slot = first;
      if (tail_slots.size() > 0 && tail_slots[$] + 1 > slot) slot = tail_slots[$] + 1;
      while (slot < first + SLOT_SEARCH && !slot_free(session, slot, credit_from, credit_to)) slot++;
      tail_slots.push_back(slot);
      credit_from.push_back(slot + 1);
      credit_to.push_back(slot + LEDGER_STAGE);
      starts.push_back(earliest_hold(tail[k]));
      ends.push_back(slot + LEDGER_STAGE);
    end
  endfunction

  // A match enters the buffer two cycles after a read at S+b or later, and holds from the next
  function longint earliest_hold(szp_kill_candidate drop);
    return drop.kill.write_cycle + szp_kill_model::SWEEP_START +
        longint'(drop.handle / szp_kill_model::BLOCK_HANDLES) + 3;
  endfunction

  // Cycle by which a match is surely in the buffer with every match ahead of it gone. The
  // session's read of block b comes at S+b when no sweep match lies below the block, and
  // otherwise by the bound on the last block.
  function longint first_slot(szp_kill_candidate drop);
    szp_kill_model kills = env.model.kill;
    int block = drop.handle / szp_kill_model::BLOCK_HANDLES;
    int preceding = 0;
    bit lower = 0;
    longint read;
    longint slot;
    longint ahead = -1;
    for (int session = 0; session < env.num_sessions; session++) begin
      foreach (drop.kill.found_list[session][n]) begin
        szp_kill_candidate found = drop.kill.found_list[session][n];
        if (!found.sent && !kills.may_drop(found)) continue;
        if (found.handle < block * szp_kill_model::BLOCK_HANDLES) lower = 1;
        else if (session == drop.session && found.handle / szp_kill_model::BLOCK_HANDLES == block &&
                 found.handle < drop.handle)
          preceding++;
      end
    end
    if (!drop.kill.overlapped && !lower)
      read = drop.kill.write_cycle + szp_kill_model::SWEEP_START + longint'(block);
    else read = kills.sweep_read_bound(drop.kill, drop.session);

    // Sweep gate cancels ahead of it in the match buffer took their slots first
    foreach (kills.events[e]) begin
      szp_kill_event kill = kills.events[e];
      if (kill.id > drop.kill.id) continue;
      foreach (kill.sent_slots[drop.session][n]) begin
        if (kill == drop.kill && kill.sent_handles[drop.session][n] > drop.handle) continue;
        if (kill.sent_slots[drop.session][n] > ahead) ahead = kill.sent_slots[drop.session][n];
      end
    end
    slot = read + 3 + longint'(preceding);
    if (ahead + 1 > slot) slot = ahead + 1;
    return slot;
  endfunction

  // A slot of the session with no order record, no audit hold, no gate cancel sent again waiting
  // ahead and a free credit
  function bit slot_free(int session, longint slot, ref longint credit_from[$],
                         ref longint credit_to[$]);
    int held = 0;
    if (slot % longint'(env.num_sessions) != longint'(session)) return 0;
    if (env.board.order_slots[session].exists(slot)) return 0;
    for (longint cycle = slot - 2; cycle <= slot; cycle++) if (env.board.audit_full.exists(cycle)) return 0;
    foreach (env.model.kill.resends[session][k]) begin
      szp_kill_candidate resend = env.model.kill.resends[session][k];
      longint last = resend.sent ? resend.slot : resend.ruled_slot;
      if (resend.trigger < slot && last >= slot) return 0;
    end
    foreach (credit_from[k]) if (credit_from[k] <= slot && slot <= credit_to[k]) held++;
    return held < CREDITS;
  endfunction

  // Judge the s_ord stalls kept for later against the gate cancels that may have been dropped at L
  task check_drop_holds();
    int judged = 0;
    int windows = 0;
    longint closest = -1;
    for (int session = 0; session < env.num_sessions; session++) begin
      longint starts[$];
      longint ends[$];
      int errors = 0;
      if (env.order_inputs[session].deferred.size() == 0) continue;
      drop_windows(session, starts, ends);
      windows += starts.size();
      foreach (env.order_inputs[session].deferred[k]) begin
        longint cycle = env.order_inputs[session].deferred[k];
        longint margin = -1;
        foreach (starts[w]) begin
          if (cycle >= starts[w] && cycle <= ends[w] && ends[w] - cycle > margin)
            margin = ends[w] - cycle;
        end
        judged++;
        if (margin >= 0) begin
          if (closest < 0 || margin < closest) closest = margin;
          continue;
        end
        errors++;
        if (errors <= 5) begin
          szp_tb_log::error($sformatf(
                            "s_ord[%0d]: tready low at cycle %0d with no cause, no gate cancel dropped at L can hold it then",
                            session, cycle));
          show_neighbours(session, cycle);
        end
      end
      env.order_inputs[session].deferred.delete();
    end
    if (judged > 0) begin
      step($sformatf("%0d s_ord stalls checked against %0d gate cancels that may have been dropped at L, the latest %0d cycles before its L",
                     judged, windows, closest));
    end
  endtask

  // Each s_exe stall kept for later is legal when four or more gate cancels sent again wait for a
  // slot in that cycle
  task check_exec_holds();
    int unknown_count = 0;
    int checked = 0;
    for (int session = 0; session < env.num_sessions; session++) begin
      int errors = 0;
      checked += env.exec_inputs[session].deferred.size();
      foreach (env.exec_inputs[session].deferred[k]) begin
        longint cycle = env.exec_inputs[session].deferred[k];
        bit unknown;
        bit settled;
        int count = env.model.kill.resends_waiting_at(session, cycle, unknown, settled);
        if (count >= szp_kill_model::RESEND_EXEC_HOLD) begin
          if (unknown) unknown_count++;
          continue;
        end
        errors++;
        if (errors <= 5) begin
          szp_tb_log::error($sformatf(
                            "s_exe[%0d] held at cycle %0d with %0d gate cancels sent again waiting for a slot",
                            session, cycle, count));
        end
      end
      env.exec_inputs[session].deferred.delete();
    end
    step($sformatf("%0d s_exe stalls checked against gate cancels sent again, %0d of them counting one dropped at L",
                   checked, unknown_count));
  endtask

  // Print the gate cancels of every kill on a session that started near a cycle
  function void show_neighbours(int session, longint cycle);
    foreach (env.model.kill.events[k]) begin
      szp_kill_event kill = env.model.kill.events[k];
      foreach (kill.sent_beats[session][n]) begin
        if (kill.sent_beats[session][n] < cycle - 400 || kill.sent_beats[session][n] > cycle + 400)
          continue;
        $display("  %s: gate cancel %0d for handle %0d in slot %0d, first beat %0d%s",
                 kill.describe(), n + 1, kill.sent_handles[session][n], kill.sent_slots[session][n],
                 kill.sent_beats[session][n],
                 kill.sent_late[session][n] ? ", after the model had ruled it out" : "");
      end
    end
    foreach (env.model.kill.resend_beats[session][n]) begin
      if (env.model.kill.resend_beats[session][n] < cycle - 400 ||
          env.model.kill.resend_beats[session][n] > cycle + 400)
        continue;
      $display("  gate cancel sent again for handle %0d, first beat %0d",
               env.model.kill.resend_handles[session][n], env.model.kill.resend_beats[session][n]);
    end
  endfunction

  function szp_kill_event last_kill();
    for (int k = env.model.kill.events.size() - 1; k >= 0; k--) begin
      if (env.model.kill.events[k].on) return env.model.kill.events[k];
    end
    return null;
  endfunction

  // Wait until the model has applied a number of gate cancels, at most the bound of one sent again
  task wait_gate_cancels(int count);
    longint limit = env.cycle + 2000;
    while (env.model.kill.cancels_seen < count && env.cycle < limit) env.wait_cycles(1);
    env.wait_quiet(8);
  endtask

  // Print how long the gate cancels of a kill took
  task report_kill(szp_kill_event kill, string what, output longint last);
    longint first;
    int count;
    last = -1;
    if (kill == null) begin
      szp_tb_log::error($sformatf("%s: no kill was recorded", what));
      return;
    end
    env.model.kill.span(kill, first, last, count);
    step($sformatf("%s: %0d gate cancels, first beat at Tk+%0d, last beat at Tk+%0d",
                   what, count, first, last));
    for (int session = 0; session < env.num_sessions; session++) begin
      if (kill.found[session] > 0 || kill.sent[session] > 0) begin
        step($sformatf("  session %0d: %0d live at the boundary, %0d sent, last beat at Tk+%0d",
                       session, kill.found[session], kill.sent[session],
                       kill.last_beat[session] - kill.write_cycle));
      end
    end
  endtask

  // Place an order that the random clients never pick
  task place(int session, int account, int index, longint quantity, longint price,
             output szp_txn txn);
    order_rec_t rec = env.clients[session].make(
        TYPE_NEW, (u64_t'(1) << 48) + u64_t'(index), account, env.instrument_id(index % 8),
        index % 2, quantity, price);
    env.order(session, rec, txn);
  endtask

  // Orders not checked by the model alone
  task expect_killed(int session, int account, string what);
    szp_txn txn;
    new_order(session, account, env.instrument_id(0), 0, 1, 1000, REASON_KILLED, what, txn);
  endtask

  task expect_open(int session, int account, string what);
    szp_txn txn;
    new_order(session, account, env.instrument_id(0), 0, 1, 1000, REASON_NONE, what, txn);
  endtask

  // Wait for every gate cancel still owed, up to the bound of the latest one, and check that no
  // live order of a killed target is left without a cancel
  task wait_owed_cancels();
    longint limit = env.cycle + 6000;
    env.wait_quiet();
    while (env.model.kill.due() > 0 && env.cycle < limit) begin
      env.wait_cycles(16);
      env.wait_quiet();
    end
  endtask

  task finish_kill_checks();
    int drops = 0;
    wait_owed_cancels();
    check_held();
    check_drop_holds();
    check_exec_holds();
    void'(env.model.kill.missing());
    void'(env.model.kill.stranded(env.cycle));
    step($sformatf("%0d gate cancels sent again after a refusal, %0d still owed",
                   env.model.kill.resends_sent, env.model.kill.due()));
    for (int session = 0; session < env.num_sessions; session++)
      drops += env.model.kill.drops[session].size();
    step($sformatf("%0d sweep matches ruled out late enough that their gate cancels may have been dropped at L",
                   drops));
    env.finish_checks();
  endtask
endclass

// 1,000 live orders of one account on high handles, cancelled while clients keep sending
class szp_test_mass_cancel extends szp_test_kill_base;
  localparam longint MASS_CANCEL_CYCLES = 6000;

  bit spread;
  bit stop;
  int wire_before;

  function new(szp_tb_env env, bit spread);
    super.new(env);
    this.spread = spread;
  endfunction

  task run();
    int churn = env.num_handles - 1536;
    int churn_gap = 0;
    int orders = 1000;
    int target_account = 0;
    int sessions = env.num_sessions;
    int orders_before;
    szp_kill_event kill;
    longint last;
    void'($value$plusargs("churn=%d", churn));
    void'($value$plusargs("churn_gap=%d", churn_gap));
    void'($value$plusargs("orders=%d", orders));
    bring_up(16, 16);
    kill_setup();

    // Orders that come and go, so that the next handles are high. The venue rejects each of them,
    // because a reject frees the handle with one report where an acknowledgement and a fill take
    // two, and s_exe would otherwise pace the churn at twelve cycles an order.
    step($sformatf("%0d orders rejected by the venue on %0d sessions", churn, sessions));
    for (int session = 0; session < sessions; session++) begin
      env.clients[session].accounts.delete();
      for (int account = 1; account < 16; account++) env.clients[session].accounts.push_back(account);
      env.clients[session].cancel_percent = 0;
      env.clients[session].replace_percent = 0;
      env.clients[session].duplicate_percent = 0;
      env.clients[session].bad_field_percent = 0;
      env.venues[session].reject_percent = 100;
      env.venues[session].fill_percent = 0;
      env.venues[session].partial_percent = 0;
      env.venues[session].unsolicited_percent = 0;
      env.venues[session].late_fill_percent = 0;
      env.venues[session].overfill_percent = 0;
      env.venues[session].delay_max = 40;
    end
    env.random_traffic(sessions, churn / sessions, churn_gap);
    for (int session = 0; session < sessions; session++) env.order_drivers[session].gap_max = 0;
    env.wait_quiet();
    step($sformatf("%0d handles used, %0d orders live", env.model.next_fresh,
                   env.model.live_count));

    // Orders of the target account that the venue leaves open
    for (int session = 0; session < sessions; session++) env.venues[session].reject_percent = 0;
    if (spread) step($sformatf("%0d orders of account %0d on every session", orders, target_account));
    else step($sformatf("%0d orders of account %0d on session 0", orders, target_account));
    freeze_venues();
    for (int index = 0; index < orders; index++) begin
      int session = spread ? index % sessions : 0;
      order_rec_t rec = env.clients[session].make(
          TYPE_NEW, (u64_t'(1) << 48) + u64_t'(index), target_account,
          env.instrument_id(index % 16), index % 2, 10, 1000 + 100 * (index % 5));
      env.send_order(session, rec);
      while (env.order_drivers[session].queue.size() > 4) env.wait_cycles(1);
    end
    env.wait_quiet();
    thaw_venues();
    foreach (env.model.orders[handle]) begin
      if (env.model.orders[handle].live && env.model.orders[handle].account == target_account &&
          handle < churn) begin
        szp_tb_log::error($sformatf("target order on handle %0d, below the churn", handle));
        break;
      end
    end

    // Clients keep sending for other accounts while the kill runs
    for (int session = 0; session < sessions; session++) begin
      env.clients[session].cancel_percent = 15;
      env.clients[session].replace_percent = 10;
      env.venues[session].fill_percent = 50;
      env.venues[session].partial_percent = 30;
    end
    stop = 0;
    fork
      begin
        while (!stop) begin
          for (int session = 0; session < sessions; session++) begin
            if (env.order_drivers[session].queue.size() < 2)
              env.clients[session].send(env.clients[session].random_record());
          end
          env.wait_cycles(1);
        end
      end
    join_none
    env.wait_cycles(200);
    orders_before = env.board.orders_done;

    // The venue takes every cancel, so that no gate cancel is sent twice
    wire_before = env.model.kill.wire_count;
    for (int session = 0; session < sessions; session++) env.venues[session].cancel_reject_percent = 0;
    step($sformatf("kill account %0d", target_account));
    kill_account(target_account, 1);
    kill = last_kill();
    wait_kill_done();
    report_kill(kill, spread ? "mass cancel over every session" : "mass cancel on one session",
                last);

    // Time from Tk to the last beat of the last gate cancel on m_ord
    if (kill != null) begin
      int sent = 0;
      int on_wire = env.model.kill.wire_count - wire_before;
      last = env.model.kill.wire_last_beat - kill.write_cycle;
      for (int session = 0; session < sessions; session++) sent += kill.sent[session];
      $display("MASS_CANCEL %s orders=%0d gate_cancels=%0d last_beat=Tk+%0d target=Tk+%0d",
               spread ? "spread" : "single", orders, on_wire, last, MASS_CANCEL_CYCLES);
      if (sent != orders || on_wire != orders) begin
        szp_tb_log::error($sformatf("%0d gate cancels on m_ord and %0d applied for %0d live orders",
                                    on_wire, sent, orders));
      end
      if (last > MASS_CANCEL_CYCLES) begin
        szp_tb_log::error($sformatf("the last gate cancel ends at Tk+%0d, after Tk+%0d", last,
                                    MASS_CANCEL_CYCLES));
      end
    end
    expect_reached(env.board.orders_done > orders_before, "client orders during the kill");

    step("stop the clients and release the account");
    stop = 1;
    env.wait_quiet();
    kill_account(target_account, 0);
    env.wait_cycles(20);
    expect_open(0, target_account, "order after the release");
    finish_kill_checks();
  endtask
endclass

// Kill writes from ten cycles before to two cycles after a record's completion
class szp_test_kill_boundary extends szp_test_kill_base;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int reached[int];
    int account = 2;
    szp_txn txn;
    szp_txn placed;
    venue_off();
    bring_up(8, 8);
    kill_setup();
    calibrate();

    for (int pass = 0; pass < 2; pass++) begin
      for (int offset = -2; offset <= 10; offset++) begin
        for (int attempt = 0; attempt < 3; attempt++) begin
          int session = (offset + 2) % env.num_sessions;
          kill_target_e target = kill_target_e'((offset + 2 + pass) % 3);
          order_rec_t rec;
          longint target_cycle;
          longint kill_cycle;
          u64_t coid;
          szp_kill_event kill;

          // Order to replace in the second pass
          if (pass == 1) begin
            new_order(session, account, env.instrument_id(1), 0, 10, 1000, REASON_NONE,
                      "order to replace", placed);
            rec = replace_of(session, placed, 20, 1100);
          end else begin
            rec = env.clients[session].new_order(account, env.instrument_id(0), 0, 10, 1000, coid);
          end

          // Record completing at a set cycle, kill written offset cycles before it
          wait_kill_idle();
          if (target == KILL_ACCOUNT) env.write(REG_KILL_ACCOUNT, 32'(account));
          target_cycle = env.cycle + 40;
          env.decided[session].delete(rec.seq_num);
          env.send_order(session, rec, 0, target_cycle);
          env.wait_until(target_cycle - offset - write_lead);
          case (target)
            KILL_GLOBAL: kill_global(1, 0, 1);
            KILL_SESSION: kill_sessions(32'(1) << session, 0, 1);
            default: kill_account(account, 1, 0, 1);
          endcase
          kill = last_kill();
          env.wait_decision(session, rec.seq_num, txn);
          if (txn == null || kill == null) break;
          kill_cycle = kill.write_cycle;
          step($sformatf("pass %0d, %s: record completes %0d cycles after Tk, reason %0d", pass,
                         kill.describe(), txn.done_cycle - kill_cycle,
                         txn.on_reject_port ? int'(txn.order().reason) : 0));
          expect_reason(txn, txn.done_cycle >= kill_cycle + 8 ? REASON_KILLED : REASON_NONE,
                        "record at the kill boundary");
          wait_kill_done();

          // Release the target for the next round
          case (target)
            KILL_GLOBAL: kill_global(0);
            KILL_SESSION: kill_sessions(0);
            default: kill_account(account, 0);
          endcase
          env.wait_cycles(20);
          if (txn.done_cycle - kill_cycle == offset) begin
            reached[pass*100+offset] = 1;
            break;
          end
          write_lead += int'(kill_cycle - (txn.done_cycle - offset));
        end
      end
    end
    for (int pass = 0; pass < 2; pass++) begin
      for (int offset = -2; offset <= 10; offset++) begin
        expect_reached(reached.exists(pass * 100 + offset),
                       $sformatf("pass %0d, record completing %0d cycles after Tk", pass, offset));
      end
    end
    finish_kill_checks();
  endtask
endclass

// Cancel on disconnect in the same cycle as a commit, so both share the boundary
class szp_test_kill_commit extends szp_test_kill_base;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    szp_instrument_entry tight;
    szp_instrument_entry open;
    int reached[int];
    int session = env.num_sessions - 1;
    int link_lead = 1;
    szp_txn txn;
    szp_txn resting;
    venue_off();
    bring_up(4, 4);
    kill_setup();
    calibrate();
    session_control(session, 1);
    open = env.open_instrument();
    tight = env.open_instrument();
    tight.max_quantity = 50;

    for (int offset = 6; offset <= 9; offset++) begin
      for (int attempt = 0; attempt < 3; attempt++) begin
        order_rec_t rec;
        longint target_cycle;
        longint commit_cycle;
        u64_t coid;
        szp_kill_event kill;
        new_order(session, 1, env.instrument_id(1), 0, 5, 1000, REASON_NONE, "resting order",
                  resting);
        env.stage_instrument(0, tight);

        // The commit write and the falling link_up land in the same cycle
        rec = env.clients[session].new_order(1, env.instrument_id(0), 0, 100, 1000, coid);
        target_cycle = env.cycle + 60;
        env.decided[session].delete(rec.seq_num);
        env.send_order(session, rec, 0, target_cycle);
        fork
          begin
            env.wait_until(target_cycle - offset - write_lead);
            env.commit(commit_cycle);
          end
          begin
            env.wait_until(target_cycle - offset - link_lead);
            set_link(session, 0);
          end
        join
        env.wait_decision(session, rec.seq_num, txn);
        kill = last_kill();
        if (txn == null || kill == null) begin
          szp_tb_log::error("no kill from the falling link_up");
          break;
        end
        step($sformatf("commit at %0d, link_up low at %0d, record completes at Tc+%0d: reason %0d, epoch %0d",
                       commit_cycle, kill.write_cycle, txn.done_cycle - commit_cycle,
                       txn.on_reject_port ? int'(txn.order().reason) : 0, txn.epoch));
        if (kill.write_cycle == commit_cycle) begin
          expect_reason(txn, txn.done_cycle >= commit_cycle + 8 ? REASON_KILLED : REASON_NONE,
                        "record at the shared boundary");
          reached[int'(txn.done_cycle - commit_cycle)] = 1;
        end
        wait_kill_done();

        // Reconnect, release and restore the limits
        set_link(session, 1);
        env.wait_cycles(4);
        kill_sessions(0);
        env.stage_instrument(0, open);
        env.commit_and_settle();
        if (kill.write_cycle == commit_cycle && reached.exists(offset)) break;

        // Move both writes to land exactly offset cycles before the completion
        write_lead += int'(commit_cycle - (txn.done_cycle - offset));
        link_lead += int'(kill.write_cycle - (txn.done_cycle - offset));
      end
    end
    for (int offset = 6; offset <= 9; offset++)
      expect_reached(reached.exists(offset), $sformatf("record at Tc+%0d", offset));
    finish_kill_checks();
  endtask
endclass

// Global kill with every session sending at full rate, then release and resume
class szp_test_kill_global extends szp_test_kill_base;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int records = 1500;
    longint last;
    void'($value$plusargs("records=%d", records));
    bring_up(16, 16);
    kill_setup();
    step($sformatf("%0d records on each of %0d sessions", records, env.num_sessions));
    fork
      env.random_traffic(env.num_sessions, records);
      begin
        env.wait_cycles(records * 2);
        step("global kill");
        freeze_venues();
        kill_global(1);
        wait_kill_done();
        report_kill(last_kill(), "global kill", last);
        void'(env.model.kill.missing(1, 0));
        thaw_venues();
        step("release and resume");
        kill_global(0);
      end
    join
    expect_reached(env.board.reason_seen.exists(REASON_KILLED), "orders rejected as KILLED");
    expect_reached(env.model.kill.cancels_seen > 0, "gate cancels sent");
    finish_kill_checks();
  endtask
endclass

// Account kill with the account's orders on every session
class szp_test_kill_account extends szp_test_kill_base;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int target = 3;
    szp_txn target_orders[$];
    szp_txn other_orders[$];
    szp_txn txn;
    longint last;
    venue_off();
    bring_up(8, 8);
    kill_setup();
    if (env.num_sessions > 1) cancel_gap(1, 11);

    step("orders of the target and of another account on every session");
    for (int session = 0; session < env.num_sessions; session++) begin
      for (int index = 0; index < 12; index++) begin
        place(session, index % 3 == 2 ? 5 : target, session * 100 + index, 10 + index, 1000, txn);
        if (index % 3 == 2) other_orders.push_back(txn);
        else target_orders.push_back(txn);
      end
    end

    step($sformatf("kill account %0d", target));
    kill_account(target, 1);
    kill_account(target, 1, 0, 1);
    wait_kill_done();
    report_kill(last_kill(), "account kill", last);

    step("new orders, replaces and cancels under the kill");
    for (int session = 0; session < env.num_sessions; session++) begin
      expect_killed(session, target, "new order of the killed account");
      expect_open(session, 5, "new order of another account");
    end
    expect_order(target_orders[0].session, replace_of(target_orders[0].session,
                 target_orders[0], 40, 1000), REASON_KILLED, "replace of a killed order", txn);
    expect_order(target_orders[1].session, cancel_of(target_orders[1].session, target_orders[1]),
                 REASON_CANCEL_PENDING, "client cancel after the gate cancel", txn);
    expect_order(other_orders[0].session, cancel_of(other_orders[0].session, other_orders[0]),
                 REASON_NONE, "cancel of another account", txn);

    step("release");
    kill_account(target, 0);
    env.wait_cycles(20);
    for (int session = 0; session < env.num_sessions; session++)
      expect_open(session, target, "new order after the release");
    env.wait_cycles(600);
    finish_kill_checks();
  endtask
endclass

// Kills accepted and releases refused while busy, a second write over a kill, and the interrupt
class szp_test_kill_release extends szp_test_kill_base;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    logic [31:0] value;
    szp_txn txn;
    szp_txn resting;
    szp_kill_event first_kill;
    int other = env.num_sessions - 1;
    longint last;
    venue_off();
    bring_up(8, 8);
    kill_setup();
    env.write(REG_IRQ_MASK, 32'h2);

    step("orders on every session, then kill session 0");
    for (int session = 0; session < env.num_sessions; session++) begin
      for (int index = 0; index < 20; index++) place(session, index % 4, session * 100 + index, 5,
                                                     1000, txn);
    end
    place(0, 1, 999, 5, 1000, resting);
    env.write(REG_KILL_ACCOUNT, 32'd1);
    kill_sessions(32'h1);
    first_kill = last_kill();

    // Kill while the session sweep is busy
    step("kill account 1 and every session while busy");
    kill_account(1, 1, 0, 1);
    kill_account(1, 1, 0, 1);
    kill_global(1, 0, 1);
    read_status(value);
    step($sformatf("KILL_STATUS reads %08h", value));
    if (!value[KILL_BUSY]) szp_tb_log::error("KILL_STATUS not busy right after the kills");

    // Refuse releases while busy
    step("releases while busy are refused");
    kill_sessions(32'h0, 1);
    kill_global(0, 1);
    kill_account(1, 0, 1, 1);
    wait_kill_done();
    report_kill(first_kill, "session kill", last);
    env.read(REG_KILL_GLOBAL, value);
    if (value[0] != 1'b1) szp_tb_log::error($sformatf("KILL_GLOBAL reads %08h", value));
    expect_killed(other, 2, "order under the global kill");

    step("done bit and interrupt");
    read_status(value);
    if (!value[KILL_DONE]) szp_tb_log::error($sformatf("KILL_STATUS reads %08h after the kill", value));
    env.read(REG_IRQ_STATUS, value);
    if (!value[IRQ_KILL_DONE]) szp_tb_log::error($sformatf("IRQ_STATUS reads %08h", value));
    if (!env.misc.irq) szp_tb_log::error("irq low with the kill done bit set and unmasked");
    env.write(REG_IRQ_STATUS, 32'h2);
    env.read(REG_IRQ_STATUS, value);
    if (value[IRQ_KILL_DONE]) szp_tb_log::error("IRQ_STATUS kill done bit survives its clear");
    env.read(REG_KILL_SESSION, value);
    if (value[0] != 1'b1) szp_tb_log::error($sformatf("KILL_SESSION reads %08h", value));

    step("the venue refuses one cancel, then session 0 is written killed again");
    send_exec(0, env.report_for(0, EXEC_CANCEL_REJECTED, resting));
    kill_sessions(32'h1);
    env.wait_cycles(400);
    expect_killed(0, 2, "order on the killed session");

    step("release and resume traffic");
    kill_sessions(32'h0);
    kill_global(0);
    kill_account(1, 0);
    env.wait_cycles(20);
    expect_open(0, 2, "order after the release");
    expect_open(other, 1, "order of account 1 after the release");
    for (int session = 0; session < env.num_sessions; session++) env.venues[session].enabled = 1;
    env.random_traffic(env.num_sessions, 500);
    env.wait_cycles(600);
    finish_kill_checks();
  endtask
endclass

// Fills, venue rejects and cancel rejects after a gate cancel
class szp_test_kill_fill_after_cancel extends szp_test_kill_base;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    szp_txn filled;
    szp_txn partial;
    szp_txn rejected;
    szp_txn refused;
    szp_txn txn;
    venue_off();
    bring_up(8, 8);
    kill_setup();

    step("four orders of account 1, then kill the account");
    place(0, 1, 1, 100, 1000, filled);
    place(0, 1, 2, 100, 1000, partial);
    place(0, 1, 3, 100, 1000, rejected);
    place(0, 1, 4, 100, 1000, refused);
    kill_account(1, 1);
    wait_kill_done();
    expect_reached(env.model.kill.cancels_seen == 4, "four gate cancels");

    step("venue answers after the gate cancels");
    report(0, EXEC_FILL, filled, 100, 1000);
    report(0, EXEC_PARTIAL_FILL, partial, 40, 1000);
    report(0, EXEC_REJECTED, rejected);
    report(0, EXEC_CANCEL_REJECTED, refused);
    wait_gate_cancels(5);
    expect_reached(env.model.kill.resends_sent == 1, "a gate cancel sent again after the cancel reject");
    expect_order(0, cancel_of(0, partial), REASON_CANCEL_PENDING, "client cancel while pending", txn);
    expect_order(0, cancel_of(0, refused), REASON_CANCEL_PENDING,
                 "client cancel after the gate cancel is sent again", txn);
    report(0, EXEC_CANCELLED, filled);
    report(0, EXEC_CANCELLED, partial);
    report(0, EXEC_FILL, partial, 60, 1000);
    report(0, EXEC_CANCELLED, refused);
    env.check_ledgers();
    kill_account(1, 0);
    finish_kill_checks();
  endtask
endclass

// Reset while the ownership summary is being swept, then an access in the first cycle
class szp_test_kill_reset extends szp_test_kill_base;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    logic [31:0] value;
    szp_txn txn;
    szp_kill_event kill;
    int sweep = env.num_handles / 512;
    venue_off();
    bring_up(8, 8);
    kill_setup();
    for (int index = 0; index < 60; index++) place(index % env.num_sessions, 1, index, 5, 1000, txn);

    step("global kill, then reset in mid-sweep");
    kill_global(1);
    kill = last_kill();
    env.wait_until(kill.write_cycle + 23 + sweep / 2);
    step($sformatf("reset at Tk+%0d", env.cycle - kill.write_cycle));
    env.reset_block(2);

    // Every port is offered a transfer in cycle 0
    fork
      env.order_drivers[0].drive(szp_tb_packet::from_image(
                                 szp_tb_records::order(TYPE_NEW, 0, 1, 7, 1, 0, 0, 1, 100), 1));
      begin
        env.axil.read(REG_KILL_GLOBAL, value);
        step($sformatf("first read after reset at cycle %0d: KILL_GLOBAL %08h", env.cycle, value));
        if (value != 0) szp_tb_log::error("KILL_GLOBAL survives reset");
      end
    join
    env.wait_quiet();
    env.read(REG_KILL_SESSION, value);
    if (value != 0) szp_tb_log::error($sformatf("KILL_SESSION reads %08h after reset", value));
    env.read(REG_KILL_STATUS, value);
    if (value[KILL_BUSY] || value[8+:MAX_SESSIONS] != 0)
      szp_tb_log::error($sformatf("KILL_STATUS reads %08h after reset", value));

    step("no gate cancel of the interrupted sweep, and no kill in force");
    env.setup_basic(8, 8);
    env.wait_cycles(2000);
    expect_reached(env.model.kill.cancels_seen == 0, "no gate cancel after reset");
    for (int session = 0; session < env.num_sessions; session++)
      expect_open(session, 1, "order after reset");
    finish_kill_checks();
  endtask
endclass

// link_up falling on each session with cancel on disconnect on and off
class szp_test_kill_disconnect extends szp_test_kill_base;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    logic [31:0] value;
    szp_txn txn;
    venue_off();
    bring_up(8, 8);
    kill_setup();

    for (int session = 0; session < env.num_sessions; session++) begin
      for (int setting = 0; setting < 2; setting++) begin
        step($sformatf("session %0d, cancel on disconnect %0d", session, setting));
        session_control(session, setting);
        for (int index = 0; index < env.num_sessions * 3; index++)
          place(index % env.num_sessions, 1 + index % 2, 1000 * session + 100 * setting + index, 5,
                1000, txn);
        set_link(session, 0);
        env.wait_cycles(4);
        env.read(REG_KILL_SESSION, value);
        if (value[session] != setting[0]) begin
          szp_tb_log::error($sformatf("KILL_SESSION reads %08h after link_up[%0d] fell", value,
                                      session));
        end
        if (setting) wait_kill_done();
        else env.wait_cycles(400);
        for (int other = 0; other < env.num_sessions; other++) begin
          if (setting && other == session) expect_killed(other, 1, "order on the disconnected session");
          else expect_open(other, 1, "order on a session still connected");
        end

        step("link_up rises and falls again");
        set_link(session, 1);
        env.wait_cycles(8);
        set_link(session, 0);
        env.wait_cycles(400);
        if (setting) expect_killed(session, 2, "order after the link came back");
        set_link(session, 1);
        if (setting) kill_sessions(0);
        session_control(session, 0);
        env.wait_cycles(20);
        expect_open(session, 2, "order after the release");
      end
    end
    finish_kill_checks();
  endtask
endclass

// Kills while the venue answers the targeted orders and the clients keep cancelling and replacing
class szp_test_kill_live extends szp_test_kill_base;
  localparam int LIVE_MIXED = 0;
  localparam int LIVE_ACCOUNT = 1;
  localparam int LIVE_RANDOM = 2;

  int mode;
  int kills;
  int answers;
  int racers;
  bit stop;

  function new(szp_tb_env env, int mode);
    super.new(env);
    this.mode = mode;
  endfunction

  // Venue answers spread over a few thousand cycles, so that many land inside kill windows
  function void live_venues(int delay_max);
    for (int session = 0; session < env.num_sessions; session++) begin
      env.venues[session].delay_min = 4;
      env.venues[session].delay_max = delay_max;
      env.venues[session].fill_percent = 60;
      env.venues[session].partial_percent = 60;
      env.venues[session].reject_percent = 8;
      env.venues[session].unsolicited_percent = 10;
      env.venues[session].cancel_reject_percent = 20;
      env.venues[session].replace_reject_percent = 20;
      env.venues[session].late_fill_percent = 5;
      env.venues[session].overfill_percent = 1;
      env.clients[session].cancel_percent = 12;
      env.clients[session].replace_percent = 12;
    end
  endfunction

  // Clients send at a random pace until stopped, and the s_ord hold queues what they send
  task run_clients(int sessions, int pause_max);
    while (!stop) begin
      for (int session = 0; session < sessions; session++) begin
        if (env.order_drivers[session].queue.size() < 2)
          env.clients[session].send(env.clients[session].random_record());
      end
      env.wait_cycles(1 + int'($urandom_range(pause_max)));
    end
  endtask

  // Cancels and replaces of the target's live orders, queued so that the first complete around
  // the boundary and the rest once the hold ends
  function void queue_racers(int sessions, int account, int count);
    for (int session = 0; session < sessions; session++) begin
      int queued = 0;
      foreach (env.clients[session].sent[k]) begin
        szp_tb_sent_order item = env.clients[session].sent[env.clients[session].sent.size()-1-k];
        szp_model_order order = env.model.live_order(session, item.coid);
        order_rec_t rec;
        if (queued >= count) break;
        if (order == null || (account >= 0 && order.account != account)) continue;
        if ($urandom_range(1) == 0) rec = env.clients[session].cancel_of(item);
        else
          rec = env.clients[session].replace_of(
              item, item.quantity + 5, env.clients[session].random_price()
          );
        env.clients[session].send(rec);
        queued++;
      end
      racers += queued;
    end
  endfunction

  // Venue answers for the target's open orders during the window of its gate cancels
  function void schedule_answers(int account, longint from, longint span);
    for (int session = 0; session < env.num_sessions; session++) begin
      answers += env.venues[session].answer_within(account, from, span, 40);
    end
  endfunction

  // One kill with its racing records, then its release
  task kill_round(int sessions, kill_target_e target, int session, int account, bit disconnect);
    logic [31:0] mask = '0;
    longint last;
    szp_kill_event kill;
    int live = env.model.live_count;
    wait_kill_idle();
    for (int index = 0; index < env.num_sessions; index++)
      mask[index] = env.model.kill.session_on[index];
    queue_racers(sessions, target == KILL_ACCOUNT ? account : -1, 3);
    schedule_answers(target == KILL_ACCOUNT ? account : -1, env.cycle + 30, 20 + live * 8);
    if (disconnect) begin
      step($sformatf("link_up of session %0d falls with %0d orders live", session, live));
      session_control(session, 1);
      set_link(session, 0);
      env.wait_cycles(2);
    end else begin
      case (target)
        KILL_GLOBAL: begin
          step($sformatf("global kill with %0d orders live", live));
          kill_global(1, 0, 1);
        end
        KILL_SESSION: begin
          step($sformatf("kill session %0d with %0d orders live", session, live));
          kill_sessions(mask | (32'(1) << session), 0, 1);
        end
        default: begin
          step($sformatf("kill account %0d with %0d orders live", account, live));
          kill_account(account, 1);
        end
      endcase
    end
    kill = last_kill();
    kills++;

    // A second account kill once the first sweep has started, so two kills share the window
    if (target == KILL_ACCOUNT && kill != null && $urandom_range(2) == 0) begin
      int other = (account + 1 + int'($urandom_range(6))) % 16;
      env.wait_until(kill.write_cycle + 60);
      step($sformatf("kill account %0d as well", other));
      env.write(REG_KILL_ACCOUNT, 32'(other));
      kill_account(other, 1, 0, 1);
      kills++;
      wait_kill_done();
      report_kill(last_kill(), "second account kill", last);
      kill_account(other, 0);
    end else begin
      wait_kill_done();
    end
    report_kill(kill, kill == null ? "kill" : kill.describe(), last);
    env.wait_cycles(int'($urandom_range(400)));

    // Release
    if (disconnect) begin
      set_link(session, 1);
      env.wait_cycles(4);
      session_control(session, 0);
    end
    for (int index = 0; index < env.num_sessions; index++)
      mask[index] = env.model.kill.session_on[index];
    case (target)
      KILL_GLOBAL: kill_global(0);
      KILL_SESSION: kill_sessions(mask & ~(32'(1) << session));
      default: kill_account(account, 0);
    endcase
    step("released");
  endtask

  // Records that met a gate cancel still due, or one already applied
  task report_races();
    szp_kill_model kill_model = env.model.kill;
    step($sformatf("%0d kills, %0d racing client records, %0d venue answers in kill windows",
                   kills, racers, answers));
    step($sformatf("records meeting a due or applied gate cancel:%s", kill_model.race_summary()));
    expect_reached(kill_model.cancels_seen > 0, "gate cancels sent");
    expect_reached(kill_model.due_reports.exists(EXEC_PARTIAL_FILL) ||
                   kill_model.due_reports.exists(EXEC_FILL),
                   "a fill while its gate cancel was due");
    expect_reached(kill_model.due_reports.exists(EXEC_REJECTED) ||
                   kill_model.due_reports.exists(EXEC_CANCELLED),
                   "a venue reject or cancel while its gate cancel was due");
    expect_reached(kill_model.answered_reports.exists(EXEC_PARTIAL_FILL) ||
                   kill_model.answered_reports.exists(EXEC_FILL), "a fill after its gate cancel");
    expect_reached(kill_model.answered_reports.exists(EXEC_CANCEL_REJECTED),
                   "a cancel reject after a gate cancel");
    expect_reached(kill_model.answered_requests.exists(TYPE_CANCEL),
                   "a client cancel after a gate cancel");
  endtask

  task run();
    int rounds = 6;
    int delay_max = 3000;
    int pause_max = 12;
    int sessions = env.active_sessions;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("venue_delay=%d", delay_max));
    void'($value$plusargs("pause=%d", pause_max));
    bring_up(16, 16);
    kill_setup();
    live_venues(delay_max);
    for (int session = 0; session < env.num_sessions; session++)
      if (session != 0) cancel_gap(session, 6 + 3 * session);

    step($sformatf("clients on %0d sessions, venue answers within %0d cycles", sessions,
                   delay_max));
    stop = 0;
    fork
      run_clients(sessions, pause_max);
    join_none
    env.wait_cycles(2000);

    for (int round = 0; round < rounds; round++) begin
      int session = int'($urandom_range(sessions - 1));
      int account = int'($urandom_range(15));
      kill_target_e target;
      bit disconnect = 0;
      case (mode)
        LIVE_ACCOUNT: target = KILL_ACCOUNT;
        LIVE_MIXED: begin
          target = kill_target_e'(round % 3);
          disconnect = round % 4 == 3;
          if (disconnect) target = KILL_SESSION;
        end
        default: begin
          int choice = int'($urandom_range(9));
          target = choice < 5 ? KILL_ACCOUNT : choice < 8 ? KILL_SESSION : KILL_GLOBAL;
          disconnect = choice == 7;
        end
      endcase
      kill_round(sessions, target, session, account, disconnect);
      env.wait_cycles(300 + int'($urandom_range(mode == LIVE_RANDOM ? 2500 : 1200)));
    end

    step("stop the clients");
    stop = 1;
    env.wait_quiet();
    report_races();
    finish_kill_checks();
  endtask
endclass

// Cancels and replaces pending at the boundary, half of them refused by the venue under the kill
class szp_test_kill_cancel_refused extends szp_test_kill_base;
  localparam int ORDERS = 12;
  localparam int OTHER_ACCOUNT = 5;

  int refusals;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Orders of one account on every session, each with a cancel, a replace or both pending
  task place_requests(int account, int base, ref szp_txn orders[$], ref int plans[$]);
    szp_txn txn;
    szp_txn request;
    for (int session = 0; session < env.num_sessions; session++) begin
      for (int index = 0; index < ORDERS; index++) begin
        int plan = index % 6;
        place(session, index % 3 == 2 ? OTHER_ACCOUNT : account, base + session * 100 + index, 10,
              1000, txn);
        if (txn == null || txn.on_reject_port) continue;
        if (index % 2 == 1) report(session, EXEC_PARTIAL_FILL, txn, 3, 1000);

        // Plans 0 and 1 cancel, 2 and 3 replace, 4 and 5 replace then cancel
        if (plan >= 2) begin
          expect_order(session, replace_of(session, txn, 20, 1100), REASON_NONE,
                       "replace ahead of the kill", request);
        end
        if (plan < 2 || plan >= 4) begin
          expect_order(session, cancel_of(session, txn), REASON_NONE, "cancel ahead of the kill",
                       request);
        end
        orders.push_back(txn);
        plans.push_back(plan);
      end
    end
  endtask

  // Venue answers from just after the boundary, even plans refused and odd plans taken, half of
  // them inside the sweep's window and half after it
  task answer(ref szp_txn orders[$], ref int plans[$], input longint tk);
    longint next[MAX_SESSIONS];
    for (int late = 0; late < 2; late++) begin
      for (int session = 0; session < MAX_SESSIONS; session++) next[session] = tk + 10 + 300 * late;
      foreach (orders[k]) begin
        int session = orders[k].session;
        int plan = plans[k];
        bit refuse = plan % 2 == 0;
        if ((k % 4 >= 2) != late) continue;
        case (plan)
          0, 1: send_at(session, refuse ? EXEC_CANCEL_REJECTED : EXEC_CANCELLED, orders[k],
                        next[session]);
          2, 3: send_at(session, refuse ? EXEC_REPLACE_REJECTED : EXEC_REPLACED, orders[k],
                        next[session]);
          default: begin
            send_at(session, refuse ? EXEC_CANCEL_REJECTED : EXEC_CANCELLED, orders[k],
                    next[session]);
            next[session] += 8;
            send_at(session, refuse ? EXEC_REPLACE_REJECTED : EXEC_REPLACED, orders[k],
                    next[session]);
          end
        endcase
        next[session] += 8;
        if (refuse) refusals++;
      end
    end
  endtask

  function void send_at(int session, logic [7:0] msg_type, szp_txn order, longint done_cycle);
    env.send_report(session, env.report_for(session, msg_type, order), 0, done_cycle);
  endfunction

  // The venue takes every cancel still pending, so that the target's orders all end
  task close_target(szp_kill_event kill);
    int sent = 0;
    foreach (env.model.orders[handle]) begin
      szp_model_order order = env.model.orders[handle];
      exec_rec_t rec;
      if (!order.live || !order.cancel_pending || !env.model.kill.targets(kill, order)) continue;
      rec = szp_tb_records::report(EXEC_CANCELLED, order.session,
                                   env.venues[order.session].next_seq++, order.coid,
                                   order.account, order.instrument, order.sell, order.handle,
                                   order.generation, 0, 0);
      env.send_report(order.session, rec);
      sent++;
    end
    step($sformatf("venue cancels the %0d orders with a cancel pending", sent));
    env.wait_quiet();
  endtask

  // Every order of the target is closed, in the model and in the order state read back
  task check_closed(szp_kill_event kill, ref szp_txn orders[$]);
    int open = 0;
    foreach (orders[k]) begin
      order_rec_t out = orders[k].out_image;
      szp_model_order order = env.model.orders[int'(out.handle)];
      bit hit;
      logic [LIMIT_ENTRY_W-1:0] data;
      if (!env.model.kill.targets(kill, order) || order.generation != int'(out.generation)) continue;
      env.read_row(2, int'(out.handle), 0, 1, hit, data);
      if (order.live || data[1]) begin
        open++;
        szp_tb_log::error($sformatf(
                          "handle %0d of %s is still open (model live %0d, order state reads %02h)",
                          out.handle, kill.describe(), order.live, data[7:0]));
      end
    end
    step($sformatf("%s: every order of the target closed, %0d open", kill.describe(), open));
  endtask

  task run();
    szp_kill_event kill;
    int account = 2;
    venue_off();
    bring_up(8, 8);
    kill_setup();

    for (int round = 0; round < 3; round++) begin
      kill_target_e target = kill_target_e'((round + 2) % 3);
      int session = env.num_sessions - 1;
      szp_txn orders[$];
      int plans[$];
      int resends_before = env.model.kill.resends_sent;
      longint last;

      step($sformatf("round %0d: orders of account %0d with cancels and replaces pending", round,
                     account));
      place_requests(account, 1000 * (round + 1), orders, plans);
      wait_kill_idle();
      case (target)
        KILL_GLOBAL: kill_global(1, 0, 1);
        KILL_SESSION: kill_sessions(32'(1) << session, 0, 1);
        default: kill_account(account, 1, 0);
      endcase
      kill = last_kill();
      if (kill == null) return;
      step($sformatf("%s, the venue refuses half of the requests", kill.describe()));
      answer(orders, plans, kill.write_cycle);
      env.wait_quiet();
      wait_kill_done();
      wait_owed_cancels();
      report_kill(kill, kill.describe(), last);
      step($sformatf("%0d refusals, %0d gate cancels sent again", refusals,
                     env.model.kill.resends_sent - resends_before));
      expect_reached(env.model.kill.resends_sent > resends_before,
                     "a gate cancel sent again after a refusal");
      void'(env.model.kill.stranded(env.cycle));
      close_target(kill);
      check_closed(kill, orders);

      // Release for the next round
      case (target)
        KILL_GLOBAL: kill_global(0);
        KILL_SESSION: kill_sessions(0);
        default: kill_account(account, 0);
      endcase
      env.wait_cycles(20);
    end
    finish_kill_checks();
  endtask
endclass

// Sixteen account kills written back to back while a long sweep runs
class szp_test_kill_account_burst extends szp_test_kill_base;
  localparam int LONG_ACCOUNT = 1;
  localparam int FIRST_TARGET = 2;
  localparam int TARGETS = 16;
  localparam int WAITING_MAX = 8;
  localparam int STATUS_WAITING = 16;

  bit stop;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // Write one account kill and keep the model in step with the answer the design gave
  task burst_kill(int account, bit refused);
    longint data_cycle;
    env.write(REG_KILL_ACCOUNT, 32'(account));
    kill_write(REG_KILL_CMD, 32'd1, refused, data_cycle);
    if (env.axil.last_response == 2'b00 && data_cycle >= 0)
      env.model.kill.write_account(account, 1, data_cycle);
  endtask

  task wait_not_busy(int limit);
    logic [31:0] status;
    longint start = env.cycle;
    do begin
      read_status(status);
      if (env.cycle - start > limit) begin
        szp_tb_log::error($sformatf("KILL_STATUS busy for %0d cycles, reads %08h", limit, status));
        return;
      end
    end while (status[KILL_BUSY]);
    step($sformatf("KILL_STATUS busy clear after %0d cycles, reads %08h", env.cycle - start, status));
    if (status[STATUS_WAITING+:4] != 0)
      szp_tb_log::error($sformatf("KILL_STATUS reads %08h with no sweep pending", status));
  endtask

  task run();
    int long_orders = 2000;
    int sessions = env.num_sessions;
    int refused_accounts[$];
    szp_txn txn;
    logic [31:0] status;
    szp_kill_event long_kill;
    longint last;
    void'($value$plusargs("orders=%d", long_orders));
    venue_off();
    bring_up(48, 16);
    kill_setup();

    step($sformatf("%0d orders of account %0d on session 0", long_orders, LONG_ACCOUNT));
    for (int index = 0; index < long_orders; index++) begin
      order_rec_t rec = env.clients[0].make(TYPE_NEW, (u64_t'(1) << 48) + u64_t'(index),
                                            LONG_ACCOUNT, env.instrument_id(index % 16),
                                            index % 2, 10, 1000);
      env.send_order(0, rec);
      while (env.order_drivers[0].queue.size() > 4) env.wait_cycles(1);
    end
    step($sformatf("orders of accounts %0d to %0d on every session", FIRST_TARGET,
                   FIRST_TARGET + TARGETS - 1));
    for (int account = FIRST_TARGET; account < FIRST_TARGET + TARGETS; account++) begin
      for (int index = 0; index < 3; index++) begin
        place((account + index) % sessions, account, 100000 + 100 * account + index, 5, 1000, txn);
      end
    end
    env.wait_quiet();

    // Clients keep sending for accounts no kill names
    for (int session = 0; session < sessions; session++) begin
      env.clients[session].accounts.delete();
      for (int account = 32; account < 48; account++) env.clients[session].accounts.push_back(account);
    end
    stop = 0;
    fork
      while (!stop) begin
        for (int session = 0; session < sessions; session++) begin
          if (env.order_drivers[session].queue.size() < 2)
            env.clients[session].send(env.clients[session].random_record());
        end
        env.wait_cycles(1 + int'($urandom_range(8)));
      end
    join_none

    step($sformatf("kill account %0d, whose sweep runs long", LONG_ACCOUNT));
    kill_account(LONG_ACCOUNT, 1);
    long_kill = last_kill();
    if (long_kill == null) return;
    env.wait_until(long_kill.write_cycle + 40);

    step($sformatf("%0d account kills back to back", TARGETS));
    for (int k = 0; k < TARGETS; k++) begin
      int account = FIRST_TARGET + k;
      bit refused = k >= WAITING_MAX;
      burst_kill(account, refused);
      if (refused) refused_accounts.push_back(account);
    end
    read_status(status);
    step($sformatf("after the burst at Tk+%0d KILL_STATUS reads %08h", env.cycle -
                   long_kill.write_cycle, status));
    if (!status[KILL_BUSY])
      szp_tb_log::error("the long sweep ended during the burst, so the test proves nothing");
    if (status[STATUS_WAITING+:4] != WAITING_MAX)
      szp_tb_log::error($sformatf("KILL_STATUS counts %0d account kills waiting, expected %0d",
                                  status[STATUS_WAITING+:4], WAITING_MAX));

    // A refused write changed nothing, so new orders of those accounts are accepted
    step("new orders of the refused accounts");
    foreach (refused_accounts[k]) begin
      order_rec_t rec;
      u64_t coid;
      int session = (k + 1) % sessions;
      rec = env.clients[session].new_order(refused_accounts[k], env.instrument_id(0), 0, 1, 1000,
                                           coid);
      env.decided[session].delete(rec.seq_num);
      env.send_order(session, rec);
      wait_refused_decision(session, rec.seq_num, txn);
      expect_reason(txn, REASON_NONE, $sformatf("order of refused account %0d",
                                                refused_accounts[k]));
    end

    step("retry the refused accounts once the sweeps are done");
    wait_not_busy(60000);
    foreach (refused_accounts[k]) burst_kill(refused_accounts[k], 0);
    wait_kill_done(60000);
    report_kill(long_kill, "long account kill", last);
    for (int k = 0; k < TARGETS; k++) begin
      szp_kill_event kill = null;
      int account = FIRST_TARGET + k;
      int sent = 0;
      int found = 0;
      foreach (env.model.kill.account_events[account][e]) kill = env.model.kill.account_events[account][e];
      if (kill == null) begin
        szp_tb_log::error($sformatf("account %0d was never killed", account));
        continue;
      end
      for (int session = 0; session < sessions; session++) begin
        sent += kill.sent[session];
        found += kill.found[session];
      end
      step($sformatf("account %0d: %s, %0d live at the boundary, %0d gate cancels", account,
                     kill.describe(), found, sent));
    end

    stop = 1;
    finish_kill_checks();
  endtask

  // A decision of a held session can take as long as the long kill's gate cancels
  task wait_refused_decision(int session, u64_t seq, output szp_txn txn);
    longint start = env.cycle;
    txn = null;
    while (!env.decided[session].exists(seq[31:0]) || env.decided[session][seq[31:0]] == null ||
           !env.decided[session][seq[31:0]].processed) begin
      env.wait_cycles(1);
      if (env.cycle - start > 60000) begin
        szp_tb_log::error($sformatf("no decision for session %0d sequence %0d", session, seq));
        return;
      end
    end
    txn = env.decided[session][seq[31:0]];
  endtask
endclass

// The venue refuses the gate cancels of a few orders and then every gate cancel sent again for
// them, while the kill's sweep gate cancels leave on the same session
class szp_test_gate_cancel_refused extends szp_test_kill_base;
  localparam int GAP = 12;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  // A report answering the order's latest cancel, from its state in the model
  function exec_rec_t answer_of(szp_model_order order, logic [7:0] msg_type);
    return szp_tb_records::report(msg_type, order.session, env.venues[order.session].next_seq++,
                                  order.coid, order.account, order.instrument, order.sell,
                                  order.handle, order.generation, 0, 0);
  endfunction

  // Wait until the model has applied a new gate cancel of the order
  task wait_gate_cancel(szp_model_order order, longint after_slot, output bit seen);
    longint limit = env.cycle + 3000;
    seen = 0;
    while (env.cycle < limit) begin
      if (order.live && order.cancel_pending && order.cancel_slot > after_slot) begin
        seen = 1;
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task run();
    int orders = 48;
    int victims = 1;
    int refusals = 6;
    int account = 3;
    int session = env.num_sessions - 1;
    int refused = 0;
    int resends_before;
    longint last;
    bit seen;
    szp_txn txn;
    order_rec_t out;
    szp_model_order targets[$];
    longint slots[$];
    szp_kill_event kill;
    void'($value$plusargs("orders=%d", orders));
    void'($value$plusargs("victims=%d", victims));
    void'($value$plusargs("refusals=%d", refusals));
    venue_off();
    bring_up(8, 8);
    kill_setup();
    for (int target = 0; target < env.num_sessions; target++) cancel_gap(target, GAP);

    // Orders of the account on every session, the refused ones first on their session
    step($sformatf("%0d orders on each of %0d sessions, %0d of them refused %0d times", orders,
                   env.num_sessions, victims, refusals));
    for (int index = 0; index < orders; index++) begin
      for (int target = 0; target < env.num_sessions; target++) begin
        place(target, index % 4 == 3 ? account + 1 : account, 1000 * target + index, 10, 1000, txn);
        if (target == session && index % 4 != 3 && targets.size() < victims && txn != null &&
            !txn.on_reject_port) begin
          out = txn.out_image;
          targets.push_back(env.model.orders[int'(out.handle)]);
          slots.push_back(-1);
        end
      end
    end
    env.wait_quiet();
    expect_reached(targets.size() == victims, "the orders to be refused accepted");
    resends_before = env.model.kill.resends_sent;

    // Refuse the sweep's gate cancels and every gate cancel sent again
    kill_account(account, 1);
    kill = last_kill();
    if (kill == null) return;
    step($sformatf("%s, the venue refuses the cancels of %0d orders", kill.describe(), victims));
    for (int round = 0; round < refusals; round++) begin
      foreach (targets[v]) begin
        wait_gate_cancel(targets[v], slots[v], seen);
        if (!seen) begin
          szp_tb_log::error($sformatf("no gate cancel of handle %0d after %0d refusals",
                                      targets[v].handle, round));
          continue;
        end
        slots[v] = targets[v].cancel_slot;
        env.send_report(session, answer_of(targets[v], EXEC_CANCEL_REJECTED));
        refused++;
      end
      env.wait_cycles(20);
      step($sformatf("round %0d of refusals, %0d in all", round + 1, refused));
    end

    // The exchange ends with the first answer that is not a refusal
    foreach (targets[v]) begin
      wait_gate_cancel(targets[v], slots[v], seen);
      expect_reached(seen, "a gate cancel after the last refusal");
      if (seen) send_exec(session, answer_of(targets[v], EXEC_CANCELLED));
    end
    wait_kill_done();
    wait_owed_cancels();
    report_kill(kill, kill.describe(), last);
    step($sformatf("%0d refusals, %0d gate cancels sent again", refused,
                   env.model.kill.resends_sent - resends_before));
    expect_reached(env.model.kill.resends_sent - resends_before == refused,
                   "one gate cancel sent again for every refusal");
    expect_reached(refused == victims * refusals, "every planned refusal sent");
    expect_reached(!kill.overlapped, "the sweep's gate cancels checked against their bound");
    foreach (targets[v]) expect_reached(!targets[v].live, "the refused orders ended");
    env.wait_cycles(200);
    expect_reached(env.model.kill.resends_sent - resends_before == refused,
                   "no gate cancel sent again after the exchange ended");
    finish_kill_checks();
  endtask
endclass

// The venue refuses client cancels of an account's orders under an account kill while slow sweep
// gate cancels hold the session's credits and fills keep s_exe busy, so that gate cancels sent
// again wait four and more at a time and hold s_exe
class szp_test_gate_cancel_exec_hold extends szp_test_kill_base;
  localparam int GAP = 80;
  localparam int ACCOUNT = 3;
  localparam int OTHER_ACCOUNT = 4;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  function void send_at(int session, logic [7:0] msg_type, szp_txn order, longint done_cycle,
                        longint quantity = 0);
    env.send_report(session, env.report_for(session, msg_type, order, quantity, 1000), 0,
                    done_cycle);
  endfunction

  // The venue takes every cancel still pending, so that the target's orders all end
  task close_target(szp_kill_event kill);
    int sent = 0;
    foreach (env.model.orders[handle]) begin
      szp_model_order order = env.model.orders[handle];
      if (!order.live || !order.cancel_pending || !env.model.kill.targets(kill, order)) continue;
      env.send_report(order.session, szp_tb_records::report(
                      EXEC_CANCELLED, order.session, env.venues[order.session].next_seq++,
                      order.coid, order.account, order.instrument, order.sell, order.handle,
                      order.generation, 0, 0));
      sent++;
    end
    step($sformatf("venue cancels the %0d orders with a cancel pending", sent));
    env.wait_quiet();
  endtask

  task run();
    int swept = 8;
    int pending = 12;
    int busy_orders = 8;
    int session = env.num_sessions - 1;
    int resends_before;
    int stalls;
    longint next;
    longint last;
    szp_txn txn;
    szp_txn request;
    szp_txn refused[$];
    szp_txn busy[$];
    szp_kill_event kill;
    void'($value$plusargs("pending=%d", pending));
    venue_off();
    bring_up(8, 8);
    kill_setup();
    cancel_gap(session, GAP);

    // Orders for the sweep, orders with a client cancel pending, and orders of another account
    step($sformatf("%0d orders of account %0d for the sweep, %0d with a cancel pending, %0d of account %0d",
                   swept, ACCOUNT, pending, busy_orders, OTHER_ACCOUNT));
    for (int index = 0; index < swept; index++) place(session, ACCOUNT, 100 + index, 10, 1000, txn);
    for (int index = 0; index < pending; index++) begin
      place(session, ACCOUNT, 200 + index, 10, 1000, txn);
      if (txn == null || txn.on_reject_port) continue;
      expect_order(session, cancel_of(session, txn), REASON_NONE, "cancel ahead of the kill",
                   request);
      refused.push_back(txn);
    end
    for (int index = 0; index < busy_orders; index++) begin
      place(session, OTHER_ACCOUNT, 300 + index, 100, 1000, txn);
      if (txn != null && !txn.on_reject_port) busy.push_back(txn);
    end
    env.wait_quiet();
    expect_reached(refused.size() == pending && busy.size() == busy_orders, "every order accepted");
    resends_before = env.model.kill.resends_sent;

    // Refusals from the sweep on, each followed by a fill of the other account
    kill_account(ACCOUNT, 1);
    kill = last_kill();
    if (kill == null) return;
    step($sformatf("%s, the venue refuses %0d cancels between fills at gap %0d", kill.describe(),
                   refused.size(), GAP));
    next = kill.write_cycle + 40;
    foreach (refused[k]) begin
      send_at(session, EXEC_CANCEL_REJECTED, refused[k], next);
      send_at(session, EXEC_PARTIAL_FILL, busy[k % busy.size()], next + 6, 1);
      next += 12;
    end
    env.wait_quiet();
    wait_kill_done(40000);
    wait_owed_cancels();
    report_kill(kill, kill.describe(), last);
    stalls = env.exec_inputs[session].deferred.size();
    step($sformatf("%0d gate cancels sent again, s_exe held in %0d cycles",
                   env.model.kill.resends_sent - resends_before, stalls));
    expect_reached(env.model.kill.resends_sent - resends_before == refused.size(),
                   "one gate cancel sent again for every refusal");
    expect_reached(stalls > 0, "s_exe held while gate cancels sent again wait");
    close_target(kill);
    finish_kill_checks();
  endtask
endclass

// An account kill while every active session holds the last beat of an order back. The framers
// have taken five beats of those orders, so the slots that the gate cancels need can be ones for
// which an order was expected, and the s_ord hold keeps the last beats out until the gate cancels
// have gone.
class szp_test_kill_late_beat extends szp_test_kill_base;
  localparam int TARGET = 3;
  localparam int OTHER = 5;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int hold = 800;
    int orders = 12;
    longint done;
    longint last;
    order_rec_t held[MAX_SESSIONS];
    szp_txn txn;
    void'($value$plusargs("hold=%d", hold));
    void'($value$plusargs("orders=%d", orders));
    venue_off();
    bring_up(8, 8);
    kill_setup();

    step($sformatf("%0d orders of account %0d on each of %0d sessions", orders, TARGET,
                   env.active_sessions));
    for (int session = 0; session < env.active_sessions; session++) begin
      for (int index = 0; index < orders; index++) place(session, TARGET, session * 100 + index,
                                                          10 + index, 1000, txn);
    end

    step($sformatf("orders of account %0d with their last beats held %0d cycles", OTHER, hold));
    done = env.cycle + 40 + hold;
    for (int session = 0; session < env.active_sessions; session++) begin
      szp_tb_packet packet;
      u64_t coid;
      held[session] = env.clients[session].new_order(OTHER, env.instrument_id(1), 0, 5, 1000, coid);
      env.decided[session].delete(held[session].seq_num);
      packet = szp_tb_packet::from_image(held[session]);
      packet.done_cycle_target = done;
      packet.last_hold = hold;
      env.order_drivers[session].send(packet);
    end
    env.wait_until(done - hold + 4);

    step($sformatf("kill account %0d while the last beats are held", TARGET));
    kill_account(TARGET, 1);
    wait_kill_done();
    report_kill(last_kill(), "account kill beside held orders", last);
    expect_reached(env.cycle < done, "gate cancels sent before the held beats were due");

    for (int session = 0; session < env.active_sessions; session++) begin
      env.wait_decision(session, held[session].seq_num, txn);
      expect_reason(txn, REASON_NONE, $sformatf("held order of session %0d", session));
    end

    step("release");
    kill_account(TARGET, 0);
    env.wait_cycles(600);
    finish_kill_checks();
  endtask
endclass
