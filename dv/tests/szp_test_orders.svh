// Accepts and random order flow

// New orders, cancels and replaces that pass every check
class szp_test_accept_basic extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    szp_txn txn;
    u64_t coid;
    order_rec_t rec;
    venue_off();
    bring_up();
    step("new orders on every session");
    for (int session = 0; session < env.active_sessions; session++) begin
      for (int index = 0; index < 4; index++) begin
        rec = env.clients[session].new_order(index % 4, env.instrument_id(index), index % 2,
                                             10 + index, 1000 + 100 * index, coid);
        env.order(session, rec, txn);
        expect_reason(txn, REASON_NONE, "new order");
      end
    end
    step("replace and cancel");
    for (int session = 0; session < env.active_sessions; session++) begin
      rec = env.clients[session].replace_of(env.clients[session].sent[0], 20, 1200);
      env.order(session, rec, txn);
      expect_reason(txn, REASON_NONE, "replace");
      rec = env.clients[session].cancel_of(env.clients[session].sent[1]);
      env.order(session, rec, txn);
      expect_reason(txn, REASON_NONE, "cancel");
    end
    step("venue answers");
    for (int session = 0; session < env.num_sessions; session++) begin
      env.venues[session].enabled = 1;
    end
    env.finish_checks();
  endtask
endclass

// Random orders against the venue model
class szp_test_random_mix extends szp_test;
  function new(szp_tb_env env);
    super.new(env);
  endfunction

  task run();
    int records = 2000;
    int gap_max = 0;
    int bubbles = 0;
    void'($value$plusargs("records=%d", records));
    void'($value$plusargs("gap_max=%d", gap_max));
    void'($value$plusargs("bubbles=%d", bubbles));
    bring_up(16, 16);
    step($sformatf("%0d random records on %0d sessions", records, env.active_sessions));
    env.random_traffic(env.active_sessions, records, gap_max, bubbles);
    env.finish_checks();
  endtask
endclass
