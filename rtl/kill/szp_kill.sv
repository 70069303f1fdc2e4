// Kill switch and mass cancel

module szp_kill
  import szp_pkg::*;
#(
    parameter  int unsigned NUM_SESSIONS = 4,
    parameter  int unsigned NUM_ACCOUNTS = 4096,
    parameter  int unsigned NUM_HANDLES  = 65536,
    localparam int unsigned ACCOUNT_W    = (NUM_ACCOUNTS > 1) ? $clog2(NUM_ACCOUNTS) : 1,
    localparam int unsigned ACCOUNT_QUEUE = 8,
    localparam int unsigned ACCOUNT_COUNT_W = $clog2(ACCOUNT_QUEUE + 1)
) (
    input  logic                                          clk,
    input  logic                                          rst,
           szp_slot_if.unit                               slot,
           szp_ledger_if.unit                             ledger,
           szp_order_ctx_if.user                          order_ctx,
           szp_recancel_if.kill                           recancel,
    input  logic                                          free_valid,
    input  logic                       [    HANDLE_W-1:0] free_handle,
    input  logic                       [NUM_SESSIONS-1:0] link_up,
    // Kill registers
    input  logic                                          global_killed,
    input  logic                       [NUM_SESSIONS-1:0] session_killed,
    input  logic                                          account_command,
    input  logic                                          account_kill,
    input  logic                       [   ACCOUNT_W-1:0] account,
    input  logic                       [NUM_SESSIONS-1:0] cancel_on_disconnect,
    output logic                       [NUM_SESSIONS-1:0] disconnect,
    output logic                                          busy,
    output logic                                          done,
    output logic                                          done_event,
    output logic                       [NUM_SESSIONS-1:0] waiting,
    output logic                       [NUM_SESSIONS-1:0] order_hold,
    output logic                       [NUM_SESSIONS-1:0] report_hold,
    output logic                                          account_waiting,
    output logic                       [ACCOUNT_COUNT_W-1:0] accounts_waiting,
           szp_verdict_if.checker_port                    verdict,
           szp_gate_cancel_if.kill                        gate_cancel,
    input  logic                                          cancel_hold,
    output logic                                          init_busy
);

  localparam int unsigned CREDITS = 4;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned SETTLE_W = $clog2(KILL_SWEEP_START);
  localparam int unsigned BANKS = (NUM_HANDLES >= 512) ? 16 : 1;
  localparam int unsigned ROW_HANDLES = (NUM_HANDLES >= 512) ? 32 : NUM_HANDLES;
  localparam int unsigned ROWS = NUM_HANDLES / (BANKS * ROW_HANDLES);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned ENTRY_W = 1 + SESSION_W + ACCOUNT_W + GEN_W + 1;
  localparam int unsigned RESEND_DEPTH = 8;
  localparam int unsigned RESEND_COUNT_W = $clog2(RESEND_DEPTH + 1);
  localparam int unsigned RESEND_HOLD_LEVEL = 4;
  localparam int unsigned RESEND_RUN = RESEND_DEPTH;
  localparam int unsigned MATCH_W = HANDLE_W + GEN_W + ACCOUNT_W;

  typedef struct packed {
    logic [HANDLE_W-1:0] handle;
    logic [GEN_W-1:0] generation;
    logic [ACCOUNT_W-1:0] account;
  } match_t;

  logic                                             verdict_init_busy;
  logic                                             summary_init_busy;

  // Record lanes carried from S to L
  logic [  STAGE_LEDGER:1]                          new_q;
  logic [  STAGE_LEDGER:1]                          cancel_q;
  logic                                             cancel_valid;
  logic                                             refuse_valid;
  logic [  STAGE_LEDGER:1][          ACCOUNT_W-1:0] account_q;
  logic                                             accept_valid;

  // Kill events and the sweep that follows them
  logic                                             global_before;
  logic [NUM_SESSIONS-1:0]                          sessions_before;
  logic [NUM_SESSIONS-1:0]                          link_before;
  logic                                             global_rise;
  logic [NUM_SESSIONS-1:0]                          session_rise;
  logic                                             account_rise;
  logic                                             kill_event;
  logic                                             pending_global;
  logic [NUM_SESSIONS-1:0]                          pending_sessions;
  logic                                             pending_account_valid;
  logic [   ACCOUNT_W-1:0]                          pending_account;
  logic                                             account_queue_full;
  logic                                             account_queue_empty;
  logic [ACCOUNT_COUNT_W-1:0]                       account_queue_count;
  logic                                             unused_account_almost_full;
  logic                                             pending_any;
  logic [    SETTLE_W-1:0]                          settle;
  logic                                             sweep_start;
  logic                                             sweep_running;
  logic                                             done_armed;

  logic [       BANKS-1:0]                          sweep_read;
  logic [       BANKS-1:0][              ROW_W-1:0] sweep_row;
  logic [       BANKS-1:0][ROW_HANDLES*ENTRY_W-1:0] sweep_order;
  logic [       BANKS-1:0][        ROW_HANDLES-1:0] sweep_exec;
  logic [       BANKS-1:0][        ROW_HANDLES-1:0] sweep_answer;

  logic [NUM_SESSIONS-1:0]                          match_valid;
  logic [NUM_SESSIONS-1:0][           HANDLE_W-1:0] match_handle;
  logic [NUM_SESSIONS-1:0][              GEN_W-1:0] match_generation;
  logic [NUM_SESSIONS-1:0][          ACCOUNT_W-1:0] match_account;
  logic [NUM_SESSIONS-1:0][           CREDIT_W-1:0] in_flight;
  logic [NUM_SESSIONS-1:0]                          found;
  logic [NUM_SESSIONS-1:0]                          match_pop;
  logic                                             report_killed;

  // Gate cancels after refused cancels, one queue per session
  logic [NUM_SESSIONS-1:0]                          resend_valid;
  logic [NUM_SESSIONS-1:0]                          resend_push;
  logic [NUM_SESSIONS-1:0]                          resend_pop;
  match_t                                           resend_entry;
  match_t [NUM_SESSIONS-1:0]                        resend_head;
  logic [NUM_SESSIONS-1:0][RESEND_COUNT_W-1:0]      resend_count;
  logic [NUM_SESSIONS-1:0]                          resend_first;
  logic [NUM_SESSIONS-1:0][RESEND_COUNT_W-1:0]      resend_run;

  assign init_busy = verdict_init_busy || summary_init_busy;

  // Judge new orders and replaces
  szp_kill_verdict #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_ACCOUNTS(NUM_ACCOUNTS)
  ) u_verdict (
      .clk           (clk),
      .rst           (rst),
      .slot          (slot),
      .global_killed (global_killed),
      .session_killed(session_killed),
      .account_valid (account_command),
      .account_kill  (account_kill),
      .account       (account),
      .verdict       (verdict),
      .report_killed (report_killed),
      .init_busy     (verdict_init_busy)
  );

  // Carry each new order's account and each cancel, gate cancels included, to L
  always_ff @(posedge clk) begin
    if (rst) begin
      new_q <= '0;
      cancel_q <= '0;
    end else begin
      new_q <= {
        new_q[STAGE_LEDGER-1:1],
        slot.ord_valid && !slot.ord.flags[FLAG_GATE_CANCEL] && slot.ord.msg_type == TYPE_NEW
      };
      cancel_q <= {cancel_q[STAGE_LEDGER-1:1], slot.ord_valid && slot.ord.msg_type == TYPE_CANCEL};
    end
  end

  always_ff @(posedge clk) begin
    account_q <= {account_q[STAGE_LEDGER-1:1], slot.ord.account[ACCOUNT_W-1:0]};
  end

  assign accept_valid = ledger.ord_valid && ledger.ord_accept && new_q[STAGE_LEDGER];

  // Follow each order's cancel pending state for the sweep
  assign cancel_valid = ledger.ord_valid && ledger.ord_accept && cancel_q[STAGE_LEDGER];
  assign refuse_valid = recancel.valid && recancel.cancel;

  // Track live orders
  szp_order_summary #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_HANDLES (NUM_HANDLES)
  ) u_summary (
      .clk              (clk),
      .rst              (rst),
      .accept_valid     (accept_valid),
      .accept_handle    (order_ctx.handle),
      .accept_generation(order_ctx.generation),
      .accept_session   (ledger.session),
      .accept_account   (account_q[STAGE_LEDGER]),
      .cancel_valid     (cancel_valid),
      .cancel_handle    (order_ctx.handle),
      .free_valid       (free_valid),
      .free_handle      (free_handle),
      .refuse_valid     (refuse_valid),
      .refuse_handle    (recancel.handle),
      .sweep_read       (sweep_read),
      .sweep_row        (sweep_row),
      .sweep_order      (sweep_order),
      .sweep_exec       (sweep_exec),
      .sweep_answer     (sweep_answer),
      .init_busy        (summary_init_busy)
  );

  // Turn a falling link into a session kill
  always_ff @(posedge clk) begin
    if (rst) begin
      link_before <= '0;
    end else begin
      link_before <= link_up;
    end
  end

  assign disconnect = link_before & ~link_up & cancel_on_disconnect;

  // Detect new kills in the registers
  always_ff @(posedge clk) begin
    if (rst) begin
      global_before   <= 1'b0;
      sessions_before <= '0;
    end else begin
      global_before   <= global_killed;
      sessions_before <= session_killed;
    end
  end

  assign global_rise  = global_killed && !global_before;
  assign session_rise = session_killed & ~sessions_before;
  assign account_rise = account_command && account_kill;
  assign kill_event   = global_rise || (session_rise != '0) || account_rise;

  // Collect targets until their sweep starts. Global and session targets merge into the next
  // sweep, and account targets wait in a queue and are swept one at a time.
  assign pending_any  = pending_global || (pending_sessions != '0) || pending_account_valid;
  assign sweep_start  = pending_any && !sweep_running && settle == '0 && !kill_event;

  szp_fifo #(
      .DEPTH(ACCOUNT_QUEUE),
      .WIDTH(ACCOUNT_W)
  ) u_account_queue (
      .clk              (clk),
      .rst              (rst),
      .push             (account_rise),
      .push_data        (account),
      .full             (account_queue_full),
      .pop              (sweep_start && pending_account_valid),
      .pop_data         (pending_account),
      .empty            (account_queue_empty),
      .count            (account_queue_count),
      .almost_full_level(ACCOUNT_COUNT_W'(ACCOUNT_QUEUE)),
      .almost_full      (unused_account_almost_full)
  );

  assign pending_account_valid = !account_queue_empty;

  always_ff @(posedge clk) begin
    if (rst) begin
      pending_global <= 1'b0;
      pending_sessions <= '0;
      settle <= '0;
    end else begin
      if (sweep_start) begin
        pending_global <= 1'b0;
        pending_sessions <= '0;
      end else begin
        pending_global <= pending_global || global_rise;
        pending_sessions <= pending_sessions | session_rise;
      end

      // The sweep waits until every order accepted before the boundary is in the summary
      if (kill_event) begin
        settle <= SETTLE_W'(KILL_SWEEP_START - 2);
      end else if (settle != '0) begin
        settle <= settle - 1'b1;
      end
    end
  end

  szp_kill_sweep #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_HANDLES (NUM_HANDLES)
  ) u_sweep (
      .clk                 (clk),
      .rst                 (rst),
      .start               (sweep_start),
      .target_global       (pending_global),
      .target_sessions     (pending_sessions),
      .target_account_valid(pending_account_valid),
      .target_account      (pending_account),
      .running             (sweep_running),
      .sweep_read          (sweep_read),
      .sweep_row           (sweep_row),
      .sweep_order         (sweep_order),
      .sweep_exec          (sweep_exec),
      .sweep_answer        (sweep_answer),
      .match_pop           (match_pop),
      .match_found         (found),
      .match_valid         (match_valid),
      .match_handle        (match_handle),
      .match_generation    (match_generation),
      .match_account       (match_account)
  );

  // Queue a gate cancel for a refused cancel of a live order under a kill in force
  assign resend_entry.handle = recancel.handle;
  assign resend_entry.generation = recancel.generation;
  assign resend_entry.account = recancel.account[ACCOUNT_W-1:0];

  // An order's account is below NUM_ACCOUNTS, so the high bits of the field are zero
  logic [ACCOUNT_FIELD_W-1:ACCOUNT_W] unused_account_high;
  assign unused_account_high = recancel.account[ACCOUNT_FIELD_W-1:ACCOUNT_W];

  // Offer gate cancels while the session has credit, refused cancels first
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session
    logic dropped;
    logic resend_empty;
    logic unused_resend_full;
    logic unused_resend_almost_full;

    assign dropped = gate_cancel.drop_valid && gate_cancel.drop_session == SESSION_W'(s);

    assign resend_push[s] = recancel.valid && report_killed && recancel.session == SESSION_W'(s);

    szp_fifo #(
        .DEPTH(RESEND_DEPTH),
        .WIDTH(MATCH_W)
    ) u_resend (
        .clk              (clk),
        .rst              (rst),
        .push             (resend_push[s]),
        .push_data        (resend_entry),
        .full             (unused_resend_full),
        .pop              (resend_pop[s]),
        .pop_data         (resend_head[s]),
        .empty            (resend_empty),
        .count            (resend_count[s]),
        .almost_full_level(RESEND_COUNT_W'(RESEND_DEPTH)),
        .almost_full      (unused_resend_almost_full)
    );

    assign resend_valid[s] = !resend_empty;

    // Refused cancels go first, but after eight of them in a row while a sweep match waits the
    // match takes the next slot, so that a venue refusing again and again cannot stop the sweep
    assign resend_first[s] = resend_valid[s]
        && !(match_valid[s] && resend_run[s] == RESEND_COUNT_W'(RESEND_RUN));
    assign resend_pop[s] = gate_cancel.take[s] && resend_first[s];
    assign match_pop[s] = gate_cancel.take[s] && !resend_first[s];

    always_ff @(posedge clk) begin
      if (rst) begin
        resend_run[s] <= '0;
      end else if (match_pop[s]) begin
        resend_run[s] <= '0;
      end else if (resend_pop[s] && match_valid[s]) begin
        resend_run[s] <= resend_run[s] + 1'b1;
      end
    end

    // Hold the session's reports while its queue could not take every report in flight. A
    // refusal counts from the cycle it is pushed, as it does for the waiting bit.
    assign report_hold[s] = resend_count[s] + RESEND_COUNT_W'(resend_push[s])
        >= RESEND_COUNT_W'(RESEND_HOLD_LEVEL);

    always_ff @(posedge clk) begin
      if (rst) begin
        in_flight[s] <= '0;
      end else begin
        in_flight[s] <= in_flight[s] + CREDIT_W'(gate_cancel.take[s])
            - CREDIT_W'(gate_cancel.started[s]) - CREDIT_W'(dropped);
      end
    end

    // No gate cancel enters a slot while the audit FIFO is near full
    assign gate_cancel.offer_valid[s] = (resend_valid[s] || match_valid[s])
        && in_flight[s] < CREDIT_W'(CREDITS) && !cancel_hold;
    assign gate_cancel.offer_handle[s] = resend_first[s] ? resend_head[s].handle
        : match_handle[s];
    assign gate_cancel.offer_generation[s] = resend_first[s] ? resend_head[s].generation
        : match_generation[s];
    assign gate_cancel.offer_account[s] = ACCOUNT_FIELD_W'(resend_first[s]
        ? resend_head[s].account : match_account[s]);
    // Count a refusal's gate cancel from the cycle after its L, a cycle before it is queued
    assign waiting[s] = resend_push[s] || resend_valid[s] || match_valid[s] || found[s]
        || in_flight[s] != '0;
  end

  // Hold each session's orders exactly while its status bit reads 1
  assign order_hold = waiting;

  // Report status
  assign busy = kill_event || pending_any || sweep_running;

  // Count account kills from Tk+1 until their sweep starts, and refuse a further one when 8 wait
  assign accounts_waiting = account_queue_count + ACCOUNT_COUNT_W'(account_rise);
  assign account_waiting = accounts_waiting >= ACCOUNT_COUNT_W'(ACCOUNT_QUEUE);

  always_ff @(posedge clk) begin
    if (rst) begin
      done <= 1'b0;
      done_armed <= 1'b0;
    end else if (kill_event) begin
      done <= 1'b0;
      done_armed <= 1'b1;
    end else if (done_armed && !busy && waiting == '0) begin
      done <= 1'b1;
      done_armed <= 1'b0;
    end
  end

  assign done_event = done_armed && !kill_event && !busy && waiting == '0;

endmodule
