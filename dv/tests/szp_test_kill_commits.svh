// Kills after an account is committed twice

// An account is staged and committed, then staged and committed again, so that the entry's
// version from before the first commit is gone. The account's order is live when a global,
// session or account kill is written. In half of the cases the order is placed between the
// commits and the second commit disables the account. A gate cancel is judged by the order
// verdict alone, so every case must send it.
class szp_test_kill_after_commits extends szp_test_kill_base;
  localparam int INSTRUMENT = 1;
  localparam longint PRICE = 1000;

  int cases;

  function new(szp_tb_env env);
    super.new(env);
  endfunction

  function string kind_name(int kind);
    case (kind)
      0: return "global";
      1: return "session";
      default: return "account";
    endcase
  endfunction

  task kill_target(int kind, int session, int account, bit on);
    case (kind)
      0: kill_global(on);
      1: kill_sessions(on ? 32'(1) << session : 32'h0);
      default: kill_account(account, on);
    endcase
  endtask

  task kill_case(int kind, bit disable_second, int session, int account);
    szp_account_entry entry = env.open_account();
    szp_kill_event kill;
    szp_txn order;
    szp_txn txn;
    order_rec_t out;
    bit hit;
    logic [LIMIT_ENTRY_W-1:0] data;
    longint last;
    string what = $sformatf("%s kill, account %0d on session %0d", kind_name(kind), account,
                            session);
    if (disable_second) what = {what, ", disabled by the second commit"};
    else what = {what, ", enabled by both commits"};
    step(what);

    // Stage and commit twice, with the order after or between the commits
    env.stage_account(account, entry);
    env.commit_and_settle();
    if (disable_second) begin
      new_order(session, account, env.instrument_id(INSTRUMENT), 0, 10, PRICE, REASON_NONE,
                "order between the commits", order);
      entry.enabled = 0;
    end else begin
      entry.gross = 96'd1 << 81;
    end
    env.stage_account(account, entry);
    env.commit_and_settle();
    if (!disable_second) begin
      new_order(session, account, env.instrument_id(INSTRUMENT), 0, 10, PRICE, REASON_NONE,
                "order after the second commit", order);
    end
    if (order == null || order.on_reject_port) begin
      szp_tb_log::error($sformatf("%s: the order was not accepted", what));
      return;
    end
    out = order.out_image;

    // Kill with the order live
    kill_target(kind, session, account, 1);
    kill = last_kill();
    wait_kill_done();
    report_kill(kill, what, last);
    if (kill == null) return;
    if (kill.found[session] != 1 || kill.sent[session] != 1) begin
      szp_tb_log::error($sformatf("%s: %0d orders found live and %0d gate cancels sent, expected one",
                                  what, kill.found[session], kill.sent[session]));
    end

    // The order waits with its cancel pending, and a new order of the account is refused
    env.read_row(2, int'(out.handle), 0, 1, hit, data);
    if (data[4:0] != 5'b10011) begin
      szp_tb_log::error($sformatf("%s: order state of handle %0d reads flags %02h, expected live with a cancel pending",
                                  what, out.handle, data[7:0]));
    end
    new_order(session, account, env.instrument_id(INSTRUMENT), 1, 5, PRICE,
              disable_second ? REASON_UNKNOWN_ACCOUNT : REASON_KILLED, "new order under the kill",
              txn);

    // Answer the gate cancel and release
    report(session, EXEC_CANCELLED, order);
    kill_target(kind, session, account, 0);
    env.wait_cycles(int'(KILL_DELAY) + 4);
    cases++;
  endtask

  task run();
    int account = 1;
    venue_off();
    bring_up(8, 8);
    kill_setup();
    for (int disable_second = 0; disable_second < 2; disable_second++) begin
      for (int kind = 0; kind < 3; kind++) begin
        kill_case(kind, disable_second, (kind + disable_second) % env.active_sessions, account);
        account++;
      end
    end
    step($sformatf("%0d kills after two commits, %0d gate cancels", cases,
                   env.model.kill.cancels_seen));
    expect_reached(cases == 6, "every kind of kill after two commits");
    finish_kill_checks();
  endtask
endclass
