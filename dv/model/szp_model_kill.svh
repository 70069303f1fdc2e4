// Kill switch and mass cancel model

typedef class szp_gate_model;
typedef class szp_model_order;
typedef class szp_kill_candidate;

typedef enum int {
  KILL_GLOBAL,
  KILL_SESSION,
  KILL_ACCOUNT
} kill_target_e;

// One kill or release as it took effect
class szp_kill_event;
  int id;
  kill_target_e target;
  int value;
  bit on;
  longint write_cycle;
  longint boundary;

  // Gate cancels sent for this kill, per session
  int sent[MAX_SESSIONS];
  int last_handle[MAX_SESSIONS];
  longint first_beat[MAX_SESSIONS];
  longint last_beat[MAX_SESSIONS];
  int found[MAX_SESSIONS];
  int resent[MAX_SESSIONS];
  bit taken[MAX_SESSIONS];

  // Handle, first beat and slot of each gate cancel sent, and whether the order had been ruled
  // out before
  int sent_handles[MAX_SESSIONS][$];
  longint sent_beats[MAX_SESSIONS][$];
  longint sent_slots[MAX_SESSIONS][$];
  bit sent_late[MAX_SESSIONS][$];
  bit overlapped;

  // Latest cycles at which its sweep can start and read each session's last block
  longint start_bound;
  longint read_bound[MAX_SESSIONS];

  // Orders found live at the boundary in ascending handle order, and how far the sweep has passed
  szp_kill_candidate found_list[MAX_SESSIONS][$];
  int passed[MAX_SESSIONS];

  function string describe();
    string name;
    string action = "kill";
    case (target)
      KILL_GLOBAL: name = "global";
      KILL_SESSION: name = $sformatf("session %0d", value);
      default: name = $sformatf("account %0d", value);
    endcase
    if (!on) action = "release";
    return $sformatf("%s %s #%0d at Tk=%0d", action, name, id, write_cycle);
  endfunction
endclass

// An order live at a kill's boundary
class szp_kill_candidate;
  szp_kill_event kill;
  int handle;
  int generation;
  int session;
  bit sent;
  bit excused;
  bit closed;

  // A gate cancel sent again after the venue refused a cancel or replace under the kill, with the
  // ledger cycle of that report and the latest first beat the bound allows
  bit resend;
  longint trigger;
  longint deadline;

  // Slot and first beat of the gate cancel that was sent, and the sweep gate cancels that took a
  // slot ahead of it after eight gate cancels sent again in a row
  longint slot;
  longint first_beat;
  int overtaken;

  // A later gate cancel of the same sweep went out first
  bit passed;

  // Slot of the record that first ruled out a gate cancel not yet sent, or -1, and whether the
  // order already had a cancel pending at the boundary
  longint ruled_slot = -1;
  bit pending_at_boundary;
endclass

// A gate cancel seen on m_ord, placed in the serialization order once its audit record names its
// slot
class szp_gate_cancel_txn extends szp_txn;
  longint first_beat;
  longint last_beat;
  bit placed;

  function new(int session, int id);
    super.new(KIND_GATE_CANCEL, session, id);
  endfunction
endclass

class szp_kill_model;
  // Bound on the first beat of a gate cancel sent again, T + 64 + (j + 5) gaps, for a report
  // completing at T with j such gate cancels of its session waiting ahead of it
  localparam longint RESEND_LEAD = 64;
  localparam int RESEND_GAPS = 5;

  // Bound on a sweep's read of a session's last block, from Tk or from its start less 23
  localparam longint SWEEP_LEAD = 89;
  localparam longint SWEEP_START = 23;
  localparam int MATCH_FREE = 12;
  localparam int BLOCK_HANDLES = 512;

  // Gate cancels sent again of a session waiting for a slot that hold its s_exe
  localparam int RESEND_EXEC_HOLD = 4;

  // Gate cancels sent again in a row after which a waiting sweep match takes the next slot
  localparam int RESEND_RUN = 8;

  szp_gate_model model;
  int num_sessions;
  int num_accounts;

  // Register state as written
  bit global_on;
  bit session_on[MAX_SESSIONS];
  bit account_on[int];
  bit cancel_on_disconnect[MAX_SESSIONS];
  int cancel_gap[MAX_SESSIONS];

  // Kills and releases in write order, and the boundaries that decide KILLED
  szp_kill_event events[$];
  szp_kill_event global_events[$];
  szp_kill_event session_events[MAX_SESSIONS][$];
  szp_kill_event account_events[int][$];

  // Orders live at a boundary, by handle
  szp_kill_candidate candidates[int][$];
  int candidate_count;
  int open_count;
  int cancels_seen;
  int cancels_dropped;
  int next_id;
  int next_txn;

  // Gate cancels sent again after a refused cancel or replace, by session in trigger order
  szp_kill_candidate resends[MAX_SESSIONS][$];
  int resends_due;
  int resends_sent;
  bit schedule_stale;
  int resend_handles[MAX_SESSIONS][$];
  longint resend_beats[MAX_SESSIONS][$];
  int resend_run[MAX_SESSIONS];

  // Runs of cycles in which the audit FIFO can hold its high water, when no gate cancel starts
  longint hold_from[$];
  longint hold_to[$];

  // Every gate cancel seen on m_ord, for the mass cancel figures
  int wire_count;
  longint wire_last_beat;

  // Gate cancels each session still owes, and the sweep matches ruled out late enough that their
  // gate cancels may have taken a slot and been dropped at L, for the s_ord hold
  int waiting[MAX_SESSIONS];
  szp_kill_candidate drops[MAX_SESSIONS][$];

  // Records by type that reach L while a gate cancel of their order is due, and after it was
  // applied while the order is still live
  int due_reports[int];
  int answered_reports[int];
  int due_requests[int];
  int answered_requests[int];
  longint last_first_beat[MAX_SESSIONS];

  function new(szp_gate_model model, int num_sessions, int num_accounts);
    this.model = model;
    this.num_sessions = num_sessions;
    this.num_accounts = num_accounts;
    reset();
  endfunction

  function void reset();
    global_on = 0;
    account_on.delete();
    for (int session = 0; session < MAX_SESSIONS; session++) begin
      session_on[session] = 0;
      cancel_on_disconnect[session] = 0;
      cancel_gap[session] = 6;
      last_first_beat[session] = -1000;
      session_events[session].delete();
    end
    events.delete();
    global_events.delete();
    account_events.delete();
    candidates.delete();
    due_reports.delete();
    answered_reports.delete();
    due_requests.delete();
    answered_requests.delete();
    candidate_count = 0;
    open_count = 0;
    cancels_seen = 0;
    cancels_dropped = 0;
    for (int session = 0; session < MAX_SESSIONS; session++) begin
      resends[session].delete();
      resend_handles[session].delete();
      resend_beats[session].delete();
      resend_run[session] = 0;
    end
    resends_due = 0;
    resends_sent = 0;
    schedule_stale = 1;
    wire_count = 0;
    wire_last_beat = -1;
    hold_from.delete();
    hold_to.delete();
    for (int session = 0; session < MAX_SESSIONS; session++) begin
      waiting[session] = 0;
      drops[session].delete();
    end
  endfunction

  function bit armed();
    return events.size() != 0;
  endfunction

  // Note a cycle of the audit hold
  function void audit_hold(longint cycle);
    if (hold_to.size() > 0 && hold_to[$] >= cycle - 1) begin
      if (hold_to[$] < cycle) hold_to[$] = cycle;
      return;
    end
    hold_from.push_back(cycle);
    hold_to.push_back(cycle);
  endfunction

  // The timing bounds on gate cancels hold only while m_aud drains, because the audit hold stops
  // every gate cancel from starting
  function bit held_between(longint from, longint to);
    for (int k = hold_from.size() - 1; k >= 0; k--) begin
      if (hold_to[k] < from) return 0;
      if (hold_from[k] <= to) return 1;
    end
    return 0;
  endfunction

  // Register writes
  function void write_global(bit on, longint cycle);
    if (on != global_on) add_event(KILL_GLOBAL, 0, on, cycle);
    global_on = on;
  endfunction

  function void write_sessions(logic [31:0] mask, longint cycle);
    for (int session = 0; session < num_sessions; session++) begin
      if (mask[session] != session_on[session])
        add_event(KILL_SESSION, session, mask[session], cycle);
      session_on[session] = mask[session];
    end
  endfunction

  function void write_account(int account, bit on, longint cycle);
    bit was_on = account_on.exists(account) && account_on[account];
    if (on != was_on || on) add_event(KILL_ACCOUNT, account, on, cycle);
    account_on[account] = on;
  endfunction

  function void write_control(int session, logic [31:0] value);
    cancel_on_disconnect[session] = value[0];
  endfunction

  function void write_gap(int session, logic [31:0] value);
    cancel_gap[session] = value[15:0] < 6 ? 6 : int'(value[15:0]);
  endfunction

  // A falling link_up acts as a session kill when its session is not killed yet
  function void link_down(int session, longint cycle);
    if (!cancel_on_disconnect[session] || session_on[session]) return;
    session_on[session] = 1;
    add_event(KILL_SESSION, session, 1, cycle);
  endfunction

  function void add_event(kill_target_e target, int value, bit on, longint cycle);
    szp_kill_event kill = new();
    kill.id = next_id++;
    kill.target = target;
    kill.value = value;
    kill.on = on;
    kill.write_cycle = cycle;
    kill.boundary = cycle + longint'(KILL_DELAY);
    for (int session = 0; session < MAX_SESSIONS; session++) begin
      kill.sent[session] = 0;
      kill.last_handle[session] = -1;
      kill.first_beat[session] = -1;
      kill.last_beat[session] = -1;
      kill.found[session] = 0;
      kill.resent[session] = 0;
      kill.passed[session] = 0;
      kill.taken[session] = !on || session >= num_sessions ||
          (target == KILL_SESSION && session != value);
    end

    // Drop the deadline of every kill that runs alongside another
    if (on) begin
      foreach (events[k]) begin
        if (events[k].on && in_progress(events[k], cycle)) begin
          events[k].overlapped = 1;
          kill.overlapped = 1;
        end
      end
    end

    events.push_back(kill);
    schedule_stale = 1;
    case (target)
      KILL_GLOBAL: global_events.push_back(kill);
      KILL_SESSION: session_events[value].push_back(kill);
      default: account_events[value].push_back(kill);
    endcase
    $display("kill model: %s, boundary %0d", kill.describe(), kill.boundary);
  endfunction

  // A kill is in progress while its sweep may run, the large build's 128 cycles from Tk+23, and
  // until every order it found has its gate cancel or has been excused
  function bit in_progress(szp_kill_event kill, longint cycle);
    if (cycle <= kill.write_cycle + 23 + 128) return 1;
    for (int session = 0; session < num_sessions; session++) if (!kill.taken[session]) return 1;
    foreach (candidates[handle]) begin
      foreach (candidates[handle][k]) begin
        szp_kill_candidate candidate = candidates[handle][k];
        if (candidate.kill == kill && !candidate.resend && !candidate.sent && !candidate.excused)
          return 1;
      end
    end
    return 0;
  endfunction

  // Whether the last event of a target before T leaves it killed
  static function bit in_force(szp_kill_event history[$], longint done_cycle);
    bit on = 0;
    foreach (history[k]) if (history[k].boundary <= done_cycle) on = history[k].on;
    return on;
  endfunction

  function bit killed(int session, int account, longint done_cycle);
    if (in_force(global_events, done_cycle)) return 1;
    if (in_force(session_events[session], done_cycle)) return 1;
    if (account_events.exists(account) && in_force(account_events[account], done_cycle)) return 1;
    return 0;
  endfunction

  // The kill that governs a record of a session and account completing at T, the latest when
  // several do, or null
  static function szp_kill_event in_force_event(szp_kill_event history[$], longint done_cycle);
    szp_kill_event last = null;
    foreach (history[k]) if (history[k].boundary <= done_cycle) last = history[k];
    return last != null && last.on ? last : null;
  endfunction

  function szp_kill_event governing(int session, int account, longint done_cycle);
    szp_kill_event options[$];
    szp_kill_event found = null;
    options.push_back(in_force_event(global_events, done_cycle));
    options.push_back(in_force_event(session_events[session], done_cycle));
    if (account_events.exists(account))
      options.push_back(in_force_event(account_events[account], done_cycle));
    foreach (options[k]) begin
      if (options[k] != null && (found == null || options[k].write_cycle > found.write_cycle))
        found = options[k];
    end
    return found;
  endfunction

  // The venue refused a cancel or replace of a live order with no cancel pending while a kill
  // governs the report, so the gate owes the order another gate cancel
  function void refused(szp_model_order order, longint done_cycle, longint ledger);
    szp_kill_event kill = governing(order.session, order.account, done_cycle);
    szp_kill_candidate candidate;
    int ahead = 0;
    if (kill == null) return;

    // Gate cancels sent again that can still wait ahead of this one
    foreach (resends[order.session][k]) begin
      szp_kill_candidate other = resends[order.session][k];
      if (!other.sent && other.deadline >= ledger) ahead++;
    end
    candidate = new();
    candidate.kill = kill;
    candidate.handle = order.handle;
    candidate.generation = order.generation;
    candidate.session = order.session;
    candidate.resend = 1;
    candidate.trigger = ledger;
    candidate.slot = -1;
    candidate.first_beat = -1;
    candidate.overtaken = 0;
    candidate.deadline = done_cycle + RESEND_LEAD + longint'(ahead + RESEND_GAPS) *
        cancel_gap[order.session];
    open_count++;
    waiting[order.session]++;
    candidates[order.handle].push_back(candidate);
    resends[order.session].push_back(candidate);
    resends_due++;
    $display("kill model: handle %0d of session %0d is owed a gate cancel again after a refusal at L=%0d under %s",
             order.handle, order.session, ledger, kill.describe());
  endfunction

  // Gate cancels owed and neither sent nor ruled out
  function int due(int session = -1);
    int count = 0;
    foreach (candidates[handle]) begin
      foreach (candidates[handle][k]) begin
        szp_kill_candidate candidate = candidates[handle][k];
        if (session >= 0 && candidate.session != session) continue;
        if (!candidate.sent && !candidate.excused && !candidate.closed) count++;
      end
    end
    return count;
  endfunction

  // Latest cycle at which a gate cancel sent again on a session can still start or be dropped
  function longint resend_horizon(int session);
    longint horizon = -1;
    foreach (resends[session][k]) begin
      szp_kill_candidate candidate = resends[session][k];
      if (!candidate.sent && candidate.deadline > horizon) horizon = candidate.deadline;
    end
    return horizon;
  endfunction

  // Cycle by which a kill's sweep has read the last block of a session
  function longint sweep_read_bound(szp_kill_event kill, int session);
    if (schedule_stale) plan_sweeps();
    return kill.read_bound[session];
  endfunction

  // Latest start of each kill's sweep and latest read of each session's last block. One sweep runs
  // at a time and the next starts once it ends and 23 cycles after the Tk of every kill written so
  // far. Each kill is taken as a sweep of its own after every earlier one, which can only move its
  // bound later, and its bound counts the matches of every kill written while it waits.
  function void plan_sweeps();
    longint previous_end = -1;
    longint blocks = longint'(model.num_handles / BLOCK_HANDLES);
    schedule_stale = 0;
    foreach (events[k]) begin
      szp_kill_event kill = events[k];
      longint start;
      longint origin;
      longint total = 0;
      longint end_bound = -1;
      int found_total[MAX_SESSIONS];
      bit moved = 1;
      if (!kill.on) continue;
      start = kill.write_cycle + SWEEP_START;
      if (previous_end + 1 > start) start = previous_end + 1;
      while (moved) begin
        moved = 0;
        foreach (events[later]) begin
          if (later > k && events[later].on && events[later].write_cycle < start &&
              events[later].write_cycle + SWEEP_START > start) begin
            start = events[later].write_cycle + SWEEP_START;
            moved = 1;
          end
        end
      end
      kill.start_bound = start;
      for (int session = 0; session < MAX_SESSIONS; session++) found_total[session] = 0;
      foreach (events[other]) begin
        if (!events[other].on) continue;
        if (other != k && (other < k || events[other].write_cycle >= start)) continue;
        for (int session = 0; session < num_sessions; session++)
          found_total[session] += events[other].found[session];
      end
      for (int session = 0; session < num_sessions; session++) total += found_total[session];
      origin = start - SWEEP_START;
      for (int session = 0; session < MAX_SESSIONS; session++) begin
        longint own = longint'(found_total[session]);
        longint beyond = own > MATCH_FREE ? own - MATCH_FREE : 0;
        kill.read_bound[session] = origin + SWEEP_LEAD +
            longint'(num_sessions + 1) * (blocks + 1) + 4 * total +
            longint'(2 * num_sessions + 3) * own + beyond * cancel_gap[session];
        if (session < num_sessions && kill.read_bound[session] > end_bound)
          end_bound = kill.read_bound[session];
      end
      if (end_bound > previous_end) previous_end = end_bound;
    end
  endfunction

  // Gate cancels sent again of a session that can still be waiting for a slot, as known now
  function int resends_waiting(int session);
    int count = 0;
    foreach (resends[session][k]) if (owed(resends[session][k])) count++;
    return count;
  endfunction

  // Gate cancels sent again of a session waiting for a slot in a cycle, from the cycle after the
  // refusing report's L until the slot is taken. One dropped at L shows no slot, so it counts as
  // waiting from its report on, and unknown tells whether one did.
  function int resends_waiting_at(int session, longint cycle, output bit unknown,
                                  output bit settled);
    int count = 0;
    unknown = 0;
    settled = 1;
    foreach (resends[session][k]) begin
      szp_kill_candidate candidate = resends[session][k];
      if (candidate.trigger >= cycle) continue;
      if (owed(candidate)) begin
        settled = 0;
        count++;
      end else if (candidate.sent) begin
        if (candidate.slot >= cycle) count++;
      end else begin
        unknown = 1;
        count++;
      end
    end
    return count;
  endfunction

  // Cycles in which each gate cancel sent again of a session surely waits for a slot, from the
  // cycle after its report's L to its slot. One dropped at L took its slot no earlier than the
  // record that ruled it out, and one never seen counts only in the first cycle.
  function void resend_waits(int session, ref longint starts[$], ref longint ends[$]);
    starts.delete();
    ends.delete();
    foreach (resends[session][k]) begin
      szp_kill_candidate candidate = resends[session][k];
      longint last = candidate.trigger + 1;
      if (candidate.sent) last = candidate.slot;
      else if (candidate.ruled_slot > last) last = candidate.ruled_slot;
      starts.push_back(candidate.trigger + 1);
      ends.push_back(last);
    end
  endfunction

  // Last cycle in which s_ord of a session may be held for gate cancels, as known at a cycle: while
  // one is owed, and until each sweep with a match on the session has read its last block. A gate
  // cancel dropped at L is judged later, once its slot can be worked out.
  function longint hold_until(int session, longint cycle);
    longint latest = -1;
    if (waiting[session] > 0) latest = cycle + 2;
    foreach (events[k]) begin
      szp_kill_event kill = events[k];
      longint bound;
      if (!kill.on || session >= num_sessions) continue;
      if (kill.target == KILL_SESSION && kill.value != session) continue;
      if (!kill.taken[session]) bound = cycle + 2;
      else if (kill.found[session] == 0) continue;
      else bound = sweep_read_bound(kill, session) + 1;
      if (bound > latest) latest = bound;
    end
    return latest;
  endfunction

  // A sweep match whose order was ruled out by a record with L of S+b-2 or earlier, b being its
  // block, is passed over. Later, its gate cancel can take a slot and be dropped at its own L. An
  // order with a cancel pending at the boundary is a match only when the venue refused that
  // cancel at an L two or more cycles before the read, which comes by the last-block bound.
  function bit may_drop(szp_kill_candidate candidate);
    longint block = longint'(candidate.handle / BLOCK_HANDLES);
    if (candidate.resend || candidate.sent || candidate.ruled_slot < 0) return 0;
    if (candidate.pending_at_boundary && !refused_before_read(candidate)) return 0;
    return candidate.ruled_slot + LEDGER_STAGE >=
        candidate.kill.write_cycle + SWEEP_START + block - 1;
  endfunction

  function bit refused_before_read(szp_kill_candidate candidate);
    longint read = sweep_read_bound(candidate.kill, candidate.session);
    if (!candidates.exists(candidate.handle)) return 0;
    foreach (candidates[candidate.handle][k]) begin
      szp_kill_candidate other = candidates[candidate.handle][k];
      if (other.resend && other.generation == candidate.generation && other.trigger <= read - 2)
        return 1;
    end
    return 0;
  endfunction

  // At quiescence no live order of a killed target is left without a cancel pending
  function int stranded(longint cycle);
    int count = 0;
    foreach (model.orders[handle]) begin
      szp_model_order order = model.orders[handle];
      if (!order.live || order.cancel_pending) continue;
      if (!killed(order.session, order.account, cycle)) continue;
      count++;
      if (count <= 10) begin
        model.error($sformatf(
                    "handle %0d generation %0d (session %0d, account %0d) is live under a kill at quiescence with no cancel pending",
                    handle, order.generation, order.session, order.account));
      end
    end
    if (count > 10) model.error($sformatf("%0d orders in all are live under a kill with no cancel pending", count));
    return count;
  endfunction

  function bit targets(szp_kill_event kill, szp_model_order order);
    case (kill.target)
      KILL_GLOBAL: return 1;
      KILL_SESSION: return order.session == kill.value;
      default: return order.account == kill.value;
    endcase
  endfunction

  // Take the orders live at each boundary once every earlier record of the session has taken
  // effect. Records of one session take effect in completion order, so the first one at or after
  // the boundary marks the point.
  function void settle(longint cycle, ref szp_txn serial[$]);
    foreach (events[k]) begin
      szp_kill_event kill = events[k];
      if (cycle < kill.boundary) continue;
      for (int session = 0; session < num_sessions; session++) begin
        bit earlier = 0;
        if (kill.taken[session]) continue;
        foreach (serial[position]) begin
          if (serial[position].kind != KIND_GATE_CANCEL && serial[position].session == session &&
              serial[position].done_cycle < kill.boundary) begin
            earlier = 1;
            break;
          end
        end
        if (!earlier) take_candidates(kill, session);
      end
    end
  endfunction

  function void take_candidates(szp_kill_event kill, int session);
    kill.taken[session] = 1;
    schedule_stale = 1;
    foreach (model.orders[handle]) begin
      szp_model_order order = model.orders[handle];
      szp_kill_candidate candidate;
      if (!order.live || order.session != session || !targets(kill, order)) continue;
      candidate = new();
      candidate.kill = kill;
      candidate.handle = handle;
      candidate.generation = order.generation;
      candidate.session = session;
      candidate.excused = order.cancel_pending;
      candidate.pending_at_boundary = order.cancel_pending;
      if (!candidate.excused) waiting[session]++;
      open_count++;
      candidates[handle].push_back(candidate);
      kill.found_list[session].push_back(candidate);
      kill.found[session]++;
      candidate_count++;
    end
    if (kill.found[session] > 0) begin
      $display("kill model: %0d orders of session %0d live at the boundary of %s",
               kill.found[session], session, kill.describe());
    end
  endfunction

  // Whether a gate cancel the model has not applied can still come: a kill not yet taken on some
  // session, or an order found live at a boundary that has neither had its gate cancel nor ended.
  // A cancel pending does not rule one out, because a cancel reject before its L brings it back.
  function bit cancels_possible();
    if (open_count > 0) return 1;
    foreach (events[k]) begin
      if (!events[k].on) continue;
      for (int session = 0; session < num_sessions; session++) begin
        if (!events[k].taken[session]) return 1;
      end
    end
    return 0;
  endfunction

  function void close(szp_kill_candidate candidate, longint ledger = -1);
    bit was_due = owed(candidate);
    if (candidate.closed) return;
    candidate.closed = 1;
    open_count--;
    retired(candidate, was_due, ledger);
  endfunction

  function void excuse(szp_kill_candidate candidate, longint ledger);
    bit was_due = owed(candidate);
    candidate.excused = 1;
    cancels_dropped++;
    retired(candidate, was_due, ledger);
  endfunction

  static function bit owed(szp_kill_candidate candidate);
    return !candidate.sent && !candidate.excused && !candidate.closed;
  endfunction

  // A gate cancel no longer owed leaves the session's count, and one ruled out before it was sent
  // can still wait in the design until it is dropped at its L
  function void retired(szp_kill_candidate candidate, bit was_due, longint ledger);
    if (was_due && !owed(candidate)) waiting[candidate.session]--;
    if (!candidate.sent && candidate.ruled_slot < 0 && ledger >= 0) begin
      candidate.ruled_slot = ledger - LEDGER_STAGE;
      if (may_drop(candidate)) drops[candidate.session].push_back(candidate);
    end
  endfunction

  // A client cancel was accepted, so the gate cancel is dropped unless the venue refuses that
  // cancel before the gate cancel reaches L. A gate cancel sent again whose bound has passed by
  // this slot should have been applied already, so it stays missing.
  function void order_cancelled(szp_model_order order, longint slot);
    if (!candidates.exists(order.handle)) return;
    foreach (candidates[order.handle][k]) begin
      szp_kill_candidate candidate = candidates[order.handle][k];
      if (candidate.resend && slot >= candidate.deadline) continue;
      if (candidate.generation == order.generation && !candidate.sent && !candidate.excused)
        excuse(candidate, slot + LEDGER_STAGE);
    end
  endfunction

  // The order ended, so no gate cancel can follow
  function void order_closed(szp_model_order order, longint slot);
    order_cancelled(order, slot);
    if (!candidates.exists(order.handle)) return;
    foreach (candidates[order.handle][k]) begin
      if (candidates[order.handle][k].generation == order.generation) begin
        close(candidates[order.handle][k], slot + LEDGER_STAGE);
      end
    end
  endfunction

  // Count a report or client record of an order that a kill found live
  function void note_race(szp_model_order order, logic [7:0] msg_type, bit request);
    bit due = 0;
    bit answered = 0;
    if (order == null || !order.live || !candidates.exists(order.handle)) return;
    foreach (candidates[order.handle][k]) begin
      szp_kill_candidate candidate = candidates[order.handle][k];
      if (candidate.generation != order.generation) continue;
      if (candidate.sent) answered = 1;
      else if (!candidate.closed) due = 1;
    end
    if (due && request) due_requests[msg_type]++;
    else if (due) due_reports[msg_type]++;
    else if (answered && request) answered_requests[msg_type]++;
    else if (answered) answered_reports[msg_type]++;
  endfunction

  function string race_summary();
    string text = "";
    foreach (due_reports[kind]) begin
      text = {text, $sformatf(" report %02h due %0d", kind, due_reports[kind])};
    end
    foreach (answered_reports[kind]) begin
      text = {text, $sformatf(" report %02h after %0d", kind, answered_reports[kind])};
    end
    foreach (due_requests[kind]) begin
      text = {text, $sformatf(" request %02h due %0d", kind, due_requests[kind])};
    end
    foreach (answered_requests[kind]) begin
      text = {text, $sformatf(" request %02h after %0d", kind, answered_requests[kind])};
    end
    return text;
  endfunction

  // A gate cancel on m_ord. The scoreboard gives it its slot from its audit record.
  function szp_gate_cancel_txn observed(int session, logic [RECORD_W-1:0] image, longint first,
                                        longint last);
    szp_gate_cancel_txn txn = new(session, next_txn++);
    txn.image = image;
    txn.slot = -1;
    txn.done_cycle = -1;
    txn.placed = 0;
    txn.first_beat = first;
    txn.last_beat = last;
    txn.decided = 1;
    wire_count++;
    if (last > wire_last_beat) wire_last_beat = last;
    return txn;
  endfunction

  // Check a gate cancel against the order state at its serialization point and apply it. The
  // result holds the fields that the order state gives the gate cancel, or the record as seen when
  // the model has no such order.
  function order_rec_t apply(szp_gate_cancel_txn txn);
    order_rec_t out = txn.order();
    order_rec_t expected = '0;
    szp_model_order order = model.orders.exists(out.handle) ? model.orders[out.handle] : null;
    szp_kill_candidate candidate = null;
    szp_kill_event kill;
    int session = txn.session;
    int ahead_resends;
    bit late;
    cancels_seen++;

    // Oldest kill that found the order and whose gate cancels on the session have not yet passed
    // its handle, because one sweep sends in ascending handle order
    if (candidates.exists(out.handle)) begin
      // A gate cancel sent again leaves ahead of every sweep gate cancel that has no slot yet, and
      // takes a slot only after its report's L
      foreach (candidates[out.handle][k]) begin
        szp_kill_candidate item = candidates[out.handle][k];
        if (item.generation == out.generation && owed(item) && candidate == null &&
            item.resend && item.trigger < txn.slot) begin
          candidate = item;
        end
      end
      // A sweep passes over an order whose cancel is pending, so an order that had one at an
      // earlier kill's boundary goes first to a later kill that found it with none
      foreach (candidates[out.handle][k]) begin
        szp_kill_candidate item = candidates[out.handle][k];
        if (item.generation == out.generation && owed(item) && candidate == null &&
            !item.resend && item.kill.last_handle[session] < int'(out.handle)) begin
          candidate = item;
        end
      end
      foreach (candidates[out.handle][k]) begin
        szp_kill_candidate item = candidates[out.handle][k];
        if (item.generation == out.generation && !item.sent && !item.closed && candidate == null &&
            !item.resend && item.kill.last_handle[session] < int'(out.handle)) begin
          candidate = item;
        end
      end
      foreach (candidates[out.handle][k]) begin
        szp_kill_candidate item = candidates[out.handle][k];
        if (item.generation == out.generation && !item.sent && candidate == null) candidate = item;
      end
    end
    if (candidate == null) begin
      model.error($sformatf(
                  "gate cancel on session %0d for handle %0d generation %0d at cycle %0d: no kill found it live at its boundary",
                  session, out.handle, out.generation, txn.first_beat));
      return out;
    end
    kill = candidate.kill;
    late = !owed(candidate);
    candidate.slot = txn.slot;
    candidate.first_beat = txn.first_beat;
    if (owed(candidate)) waiting[candidate.session]--;
    candidate.sent = 1;
    close(candidate);

    // Orders of the same sweep on lower handles that got none can get none any more
    while (!candidate.resend && kill.passed[session] < kill.found_list[session].size() &&
           kill.found_list[session][kill.passed[session]].handle <= int'(out.handle)) begin
      close(kill.found_list[session][kill.passed[session]]);
      kill.found_list[session][kill.passed[session]].passed = 1;
      kill.passed[session]++;
    end

    // Later kills that found the same order see it cancel pending and drop theirs
    foreach (candidates[out.handle][k]) begin
      szp_kill_candidate item = candidates[out.handle][k];
      if (item != candidate && item.generation == out.generation && !item.sent &&
          !item.excused) begin
        excuse(item, txn.slot + LEDGER_STAGE);
      end
    end
    if (candidate.session != session) begin
      model.error($sformatf("gate cancel for handle %0d on session %0d, the order is on session %0d",
                            out.handle, session, candidate.session));
    end

    // Order state at L
    if (order == null || !order.live || order.generation != int'(out.generation)) begin
      model.error($sformatf("gate cancel for handle %0d generation %0d, which is not live at L",
                            out.handle, out.generation));
    end else if (order.cancel_pending) begin
      model.error($sformatf(
                  "gate cancel for handle %0d, which already has a cancel pending", out.handle));
    end else begin
      order.cancel_pending = 1;
      order.cancel_slot = txn.slot;
    end

    // Record content from the order state
    if (order != null) begin
      expected.msg_type = TYPE_CANCEL;
      expected.session = 8'(order.session);
      expected.side = order.sell ? SIDE_SELL : SIDE_BUY;
      expected.coid = order.coid;
      expected.account = 16'(order.account);
      expected.instrument = order.instrument[31:0];
      expected.price = order.price;
      expected.quantity = 32'(order.quantity);
      expected.handle = HANDLE_W'(order.handle);
      expected.generation = GEN_W'(order.generation);
      expected.flags = 8'h01;
      if (out !== expected) begin
        model.error($sformatf(
                    "gate cancel for handle %0d at cycle %0d differs from the order state: %s",
                    out.handle, txn.first_beat, fields_differ(expected, out)));
      end
    end

    // Order, spacing and deadline within the session
    if (txn.first_beat - last_first_beat[session] < cancel_gap[session]) begin
      model.error($sformatf("gate cancels on session %0d start %0d cycles apart, the gap is %0d",
                            session, txn.first_beat - last_first_beat[session], cancel_gap[session]));
    end
    last_first_beat[session] = txn.first_beat;
    if (candidate.resend) begin
      apply_resend(txn, candidate, out);
      return order == null ? out : expected;
    end
    // A sweep gate cancel goes ahead of gate cancels sent again only after eight of them in a row
    foreach (resends[session][k]) begin
      szp_kill_candidate other = resends[session][k];
      if (owed(other) && other.trigger + 1 < txn.slot) begin
        if (resend_run[session] >= RESEND_RUN) begin
          foreach (resends[session][ahead]) if (owed(resends[session][ahead])) resends[session][ahead].overtaken++;
          break;
        end
        model.error($sformatf(
                    "sweep gate cancel for handle %0d in slot %0d ahead of the gate cancel owed to handle %0d since L=%0d",
                    out.handle, txn.slot, other.handle, other.trigger));
        break;
      end
    end
    resend_run[session] = 0;
    if (kill.sent[session] > 0 && int'(out.handle) <= kill.last_handle[session]) begin
      model.error($sformatf("gate cancel for handle %0d after handle %0d in the same sweep",
                            out.handle, kill.last_handle[session]));
    end
    if (txn.slot <= kill.write_cycle + 23) begin
      model.error($sformatf(
                  "gate cancel for handle %0d in slot Tk+%0d, before its sweep starts",
                  out.handle,
                  txn.slot - kill.write_cycle
                  ));
    end
    kill.sent[session]++;
    kill.sent_handles[session].push_back(int'(out.handle));
    kill.sent_beats[session].push_back(txn.first_beat);
    kill.sent_slots[session].push_back(txn.slot);
    kill.sent_late[session].push_back(late);
    kill.last_handle[session] = int'(out.handle);
    if (kill.first_beat[session] < 0) kill.first_beat[session] = txn.first_beat;
    kill.last_beat[session] = txn.last_beat;
    // Bound on the n-th, counting the gate cancels sent again that started after Tk and before it
    ahead_resends = 0;
    foreach (resend_beats[session][k]) begin
      if (resend_beats[session][k] > kill.write_cycle && resend_beats[session][k] < txn.first_beat)
        ahead_resends++;
    end
    if (!kill.overlapped && !held_between(kill.write_cycle, txn.first_beat) &&
        txn.first_beat > kill.write_cycle + 320 +
        longint'(kill.sent[session] + ahead_resends) * cancel_gap[session]) begin
      model.error($sformatf(
                  "gate cancel %0d of %s on session %0d starts at Tk+%0d, later than Tk+320+(%0d+%0d)*%0d",
                  kill.sent[session], kill.describe(), session,
                  txn.first_beat - kill.write_cycle, kill.sent[session], ahead_resends,
                  cancel_gap[session]));
    end
    return order == null ? out : expected;
  endfunction

  // A gate cancel sent again comes after the report that refused the cancel or replace, and
  // within its bound
  function void apply_resend(szp_gate_cancel_txn txn, szp_kill_candidate candidate,
                             order_rec_t out);
    szp_kill_event kill = candidate.kill;
    resends_sent++;
    resend_run[txn.session]++;
    kill.resent[txn.session]++;
    resend_handles[txn.session].push_back(int'(out.handle));
    resend_beats[txn.session].push_back(txn.first_beat);
    if (txn.slot <= candidate.trigger) begin
      model.error($sformatf(
                  "gate cancel for handle %0d in slot %0d, owed only from the refusal at L=%0d",
                  out.handle, txn.slot, candidate.trigger));
    end
    foreach (resends[txn.session][k]) begin
      szp_kill_candidate other = resends[txn.session][k];
      if (other == candidate) break;
      if (owed(other) && other.trigger < candidate.trigger) begin
        model.error($sformatf(
                    "gate cancel for handle %0d sent again ahead of the one owed to handle %0d since L=%0d",
                    out.handle, other.handle, other.trigger));
        break;
      end
    end
    if (!held_between(candidate.trigger - LEDGER_STAGE - MAX_SESSIONS, txn.first_beat) &&
        txn.first_beat > candidate.deadline + longint'(candidate.overtaken) * cancel_gap[txn.session]) begin
      model.error($sformatf(
                  "gate cancel for handle %0d sent again at cycle %0d, %0d cycles after the refusal at L=%0d, later than its bound of %0d",
                  out.handle, txn.first_beat, txn.first_beat - candidate.trigger, candidate.trigger,
                  candidate.deadline + longint'(candidate.overtaken) * cancel_gap[txn.session] -
                  candidate.trigger));
    end
  endfunction

  static function string fields_differ(order_rec_t expected, order_rec_t out);
    string text = "";
    if (expected.msg_type != out.msg_type)
      text = {text, $sformatf(" type %02h/%02h", expected.msg_type, out.msg_type)};
    if (expected.session != out.session)
      text = {text, $sformatf(" session %0d/%0d", expected.session, out.session)};
    if (expected.side != out.side) text = {text, $sformatf(" side %0d/%0d", expected.side, out.side)};
    if (expected.coid != out.coid) text = {text, $sformatf(" coid %0d/%0d", expected.coid, out.coid)};
    if (expected.price != out.price)
      text = {text, $sformatf(" price %0d/%0d", $signed(expected.price), $signed(out.price))};
    if (expected.quantity != out.quantity)
      text = {text, $sformatf(" quantity %0d/%0d", expected.quantity, out.quantity)};
    if (expected.account != out.account)
      text = {text, $sformatf(" account %0d/%0d", expected.account, out.account)};
    if (expected.instrument != out.instrument)
      text = {text, $sformatf(" instrument %0d/%0d", expected.instrument, out.instrument)};
    if (expected.flags != out.flags)
      text = {text, $sformatf(" flags %02h/%02h", expected.flags, out.flags)};
    if (text == "") text = " zero fields";
    return {text, " (expected/seen)"};
  endfunction

  // Every order live at a boundary got its gate cancel unless something ended it first
  function int missing(bit report = 1, bit with_resends = 1);
    int count = 0;
    foreach (candidates[handle]) begin
      foreach (candidates[handle][k]) begin
        szp_kill_candidate candidate = candidates[handle][k];
        if (candidate.sent || candidate.excused || (candidate.resend && !with_resends)) continue;
        count++;
        if (report && count <= 10) begin
          if (candidate.resend) begin
            model.error($sformatf(
                        "handle %0d generation %0d on session %0d got no gate cancel after the venue refused at L=%0d under %s",
                        handle, candidate.generation, candidate.session, candidate.trigger,
                        candidate.kill.describe()));
          end else begin
            model.error($sformatf(
                        "handle %0d generation %0d on session %0d was live at the boundary of %s and got no gate cancel",
                        handle, candidate.generation, candidate.session, candidate.kill.describe()));
          end
        end
      end
    end
    if (report && count > 10) model.error($sformatf("%0d orders in all got no gate cancel", count));
    return count;
  endfunction

  // Cycles from the kill write to the first beat of the first and the last beat of the last
  // gate cancel of a kill, over every session
  function void span(szp_kill_event kill, output longint first, output longint last,
                     output int count);
    first = -1;
    last = -1;
    count = 0;
    for (int session = 0; session < num_sessions; session++) begin
      if (kill.sent[session] == 0) continue;
      count += kill.sent[session];
      if (first < 0 || kill.first_beat[session] - kill.write_cycle < first)
        first = kill.first_beat[session] - kill.write_cycle;
      if (kill.last_beat[session] - kill.write_cycle > last)
        last = kill.last_beat[session] - kill.write_cycle;
    end
  endfunction
endclass
