// Test base class

virtual class szp_test;
  szp_tb_env env;

  function new(szp_tb_env env);
    this.env = env;
  endfunction

  pure virtual task run();

  // Bring the block out of reset with open limits
  task bring_up(int accounts = 8, int instruments = 8);
    env.reset_block();
    env.setup_basic(accounts, instruments);
  endtask

  task expect_reason(szp_txn txn, int reason, string what);
    order_rec_t out;
    if (txn == null) return;
    out = txn.out_image;
    if ((txn.on_reject_port ? int'(out.reason) : 0) != reason) begin
      szp_tb_log::error($sformatf(
                        "%s: reason %0d, the test expects %0d",
                        what,
                        txn.on_reject_port ? int'(out.reason) : 0,
                        reason
                        ));
    end
  endtask

  task step(string text);
    $display("[cycle %0d] %s", env.cycle, text);
    $fflush();
  endtask

  // Directed tests drive the execution reports themselves
  function void venue_off();
    for (int session = 0; session < env.num_sessions; session++) env.venues[session].enabled = 0;
  endfunction

  // Send an order and check the decision against the model and the test's own expectation
  task expect_order(int session, order_rec_t rec, int reason, string what, output szp_txn txn);
    env.order(session, rec, txn);
    expect_reason(txn, reason, what);
  endtask

  task new_order(int session, int account, u64_t instrument, int side, longint quantity,
                 longint price, int reason, string what, output szp_txn txn);
    u64_t coid;
    expect_order(session, env.clients[session].new_order(
                 account, instrument, side, quantity, price, coid), reason, what, txn);
  endtask

  // Send a report for a forwarded order and wait until it is applied
  task report(int session, logic [7:0] msg_type, szp_txn forwarded, longint quantity = 0,
              longint price = 0);
    env.send_report(session, env.report_for(session, msg_type, forwarded, quantity, price));
    env.wait_quiet(4);
  endtask

  task send_exec(int session, exec_rec_t rec);
    env.send_report(session, rec);
    env.wait_quiet(4);
  endtask

  // Cancel or replace naming a forwarded order
  function order_rec_t cancel_of(int session, szp_txn forwarded);
    order_rec_t out = forwarded.out_image;
    return env.clients[session].make(
        TYPE_CANCEL, out.coid, out.account, out.instrument, out.side, 0, 0
    );
  endfunction

  function order_rec_t replace_of(int session, szp_txn forwarded, longint quantity, longint price);
    order_rec_t out = forwarded.out_image;
    return env.clients[session].make(
        TYPE_REPLACE, out.coid, out.account, out.instrument, out.side, quantity, price
    );
  endfunction

  // Stage an account with the given limits and commit
  task limit_account(int account, longint open_buy, longint open_sell, longint net_long,
                     longint net_short, longint gross, bit enabled = 1);
    szp_account_entry entry = new();
    entry.open_buy = 96'(open_buy);
    entry.open_sell = 96'(open_sell);
    entry.net_long = 96'(net_long);
    entry.net_short = 96'(net_short);
    entry.gross = 96'(gross);
    entry.enabled = enabled;
    env.stage_account(account, entry);
  endtask

  function longint unlimited();
    return 64'h0FFF_FFFF_FFFF_FFFF;
  endfunction

  // Fail when a scenario the test depends on was never reached
  function void expect_reached(bit reached, string what);
    if (!reached) szp_tb_log::error($sformatf("scenario not reached: %s", what));
  endfunction
endclass
