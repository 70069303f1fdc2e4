// Audit unit testbench

module tb_szp_audit #(
    parameter int unsigned NUM_ACCOUNTS = 8,
    parameter string NAME = "audit_random"
);
  import szp_pkg::*;

  localparam int SESSIONS = 4;
  localparam int HISTORY = 64;
  localparam int COUNTERS = 13;
  localparam int HIGH_WATER = 80;
  localparam int COMMIT_LIMIT = 16;
  localparam int DRAIN_LIMIT = 4000;

  typedef struct {
    bit          ord;
    bit          accept;
    order_rec_t  ord_rec;
    bit          cancel;
    bit          cancel_on_handoff;
    order_rec_t  cancel_rec;
    bit          exe;
    exec_rec_t   exe_rec;
    logic [7:0]  anomaly;
    bit          rb;
    logic [31:0] rb_index;
    bit          rb_clear;
  } slot_t;

  typedef struct {
    bit           hit;
    logic [511:0] data;
    int           slot;
  } response_t;

  // Traffic knobs, in percent
  typedef struct {
    int ord;
    int exe;
    int flag;
    int rb;
    int clear;
    int cancel;
    int commit;
    int ready;
  } knobs_t;

  logic clk;
  logic rst;
  logic [ANOMALY_W-1:0] anomaly;
  logic [EPOCH_FIELD_W-1:0] epoch;
  logic [TIMESTAMP_W-1:0] ptp_time;
  logic commit;
  logic [EPOCH_FIELD_W-1:0] committed_epoch;
  logic commit_hold;
  logic audit_hold;
  logic init_busy;
  logic m_aud_tvalid;
  logic m_aud_tready;
  logic [AUDIT_BEAT_W-1:0] m_aud_tdata;
  logic [AUDIT_BEAT_W/8-1:0] m_aud_tkeep;
  logic m_aud_tlast;

  szp_slot_if slot (.clk(clk));
  szp_handoff_if handoff (.clk(clk));
  szp_handoff_if gate_cancel (.clk(clk));
  szp_readback_if readback (.clk(clk));

  szp_audit #(
      .NUM_ACCOUNTS(NUM_ACCOUNTS)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .slot           (slot),
      .handoff        (handoff),
      .gate_cancel    (gate_cancel),
      .readback       (readback),
      .anomaly        (anomaly),
      .epoch          (epoch),
      .ptp_time       (ptp_time),
      .commit         (commit),
      .committed_epoch(committed_epoch),
      .commit_hold    (commit_hold),
      .audit_hold     (audit_hold),
      .init_busy      (init_busy),
      .m_aud_tvalid   (m_aud_tvalid),
      .m_aud_tready   (m_aud_tready),
      .m_aud_tdata    (m_aud_tdata),
      .m_aud_tkeep    (m_aud_tkeep),
      .m_aud_tlast    (m_aud_tlast)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Model state
  slot_t slots[HISTORY];
  bit slot_used[HISTORY];
  logic [63:0] ptp_at[HISTORY];
  logic [31:0] epoch_at[HISTORY];
  bit hold_at[HISTORY];
  logic [511:0] expected[$];
  response_t responses[$];
  logic [31:0] counts[NUM_ACCOUNTS][COUNTERS];
  logic [31:0] sequence_number;
  logic [511:0] unplaced[$];
  int commits_waiting;
  int commits_written;
  int commits_refused;
  int max_waiting;
  int max_shared;

  int cycle;
  int errors;
  int records_seen;
  int beats_seen;
  int pairs_seen;
  int responses_seen;
  int commits_seen;
  int clears_seen;
  int hold_cycles;
  int max_backlog;
  string test_name;

  // Record layout from the specification's bit table
  function automatic logic [511:0] pack(
      input logic [63:0] timestamp, input logic [31:0] epoch_field, input logic [31:0] slot_field,
      input logic [7:0] kind, input logic [7:0] session, input logic [15:0] reason,
      input logic [31:0] seq_num, input logic [15:0] handle, input logic [7:0] generation,
      input logic [7:0] msg_type, input logic [63:0] coid, input logic [15:0] account,
      input logic [7:0] side, input logic [7:0] tif, input logic [7:0] flags,
      input logic [7:0] anomaly_flags, input logic [31:0] instrument, input logic [63:0] price,
      input logic [31:0] quantity);
    logic [511:0] r;
    r = '0;
    r[63:0] = timestamp;
    r[95:64] = epoch_field;
    r[159:128] = slot_field;
    r[167:160] = kind;
    r[175:168] = session;
    r[191:176] = reason;
    r[223:192] = seq_num;
    r[239:224] = handle;
    r[247:240] = generation;
    r[255:248] = msg_type;
    r[319:256] = coid;
    r[335:320] = account;
    r[343:336] = side;
    r[351:344] = tif;
    r[359:352] = flags;
    r[367:360] = anomaly_flags;
    r[399:368] = instrument;
    r[463:400] = price;
    r[495:464] = quantity;
    return r;
  endfunction

  function automatic logic [511:0] order_record(input order_rec_t rec, input logic [7:0] kind,
                                                input int session, input int slot_cycle,
                                                input logic [63:0] timestamp);
    return pack(
        timestamp,
        rec.epoch,
        32'(slot_cycle),
        kind,
        8'(session),
        rec.reason,
        rec.seq_num,
        rec.handle,
        rec.generation,
        rec.msg_type,
        rec.coid,
        rec.account,
        rec.side,
        rec.tif,
        rec.flags,
        8'd0,
        rec.instrument,
        rec.price,
        rec.quantity
    );
  endfunction

  function automatic logic [511:0] commit_record(input logic [63:0] timestamp,
                                                 input logic [31:0] epoch_field,
                                                 input logic [31:0] slot_field);
    logic [511:0] r;
    r = '0;
    r[63:0] = timestamp;
    r[95:64] = epoch_field;
    r[159:128] = slot_field;
    r[167:160] = AUDIT_COMMIT;
    return r;
  endfunction

  // Place every waiting commit after the records of the current slot
  function automatic void place_commits();
    if (unplaced.size() > max_shared) max_shared = unplaced.size();
    while (unplaced.size() != 0) expect_record(unplaced.pop_front());
  endfunction

  // Append a record with the next audit sequence number
  function automatic void expect_record(input logic [511:0] r);
    r[127:96] = sequence_number;
    sequence_number++;
    expected.push_back(r);
    if (expected.size() > max_backlog) max_backlog = expected.size();
  endfunction

  // Counter word of a reject reason
  function automatic int reject_word(input int reason);
    if (reason >= 1 && reason <= 6) return 2;
    if (reason == 7) return 3;
    if (reason == 8 || reason == 9 || reason == 26 || reason == 27) return 4;
    if (reason == 10) return 5;
    if (reason >= 11 && reason <= 17) return 6;
    if (reason >= 18 && reason <= 25) return 7;
    if (reason >= 28 && reason <= 34) return 8;
    return 9;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [15:0] random_account();
    int pick;
    pick = $urandom_range(0, 19);
    if (pick == 0) return 16'($urandom());
    if (pick == 1) return 16'(NUM_ACCOUNTS + $urandom_range(0, 1));
    return 16'($urandom_range(0, NUM_ACCOUNTS - 1));
  endfunction

  function automatic order_rec_t random_order();
    order_rec_t rec;
    rec = {random64(), random64(), random64(), random64(), random64(), random64()};
    rec.account = random_account();
    rec.flags = '0;
    return rec;
  endfunction

  function automatic exec_rec_t random_report();
    exec_rec_t rec;
    rec = {random64(), random64(), random64(), random64(), random64(), random64()};
    rec.account = random_account();
    if ($urandom_range(0, 9) != 0) rec.msg_type = 8'h20 + 8'($urandom_range(0, 7));
    return rec;
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Model reset, as the specification states for a reset
  function automatic void reset_model();
    expected.delete();
    responses.delete();
    for (int a = 0; a < int'(NUM_ACCOUNTS); a++) begin
      for (int w = 0; w < COUNTERS; w++) counts[a][w] = '0;
    end
    for (int h = 0; h < HISTORY; h++) begin
      slot_used[h] = 1'b0;
      hold_at[h]   = 1'b0;
    end
    sequence_number = '0;
    unplaced.delete();
    commits_waiting = 0;
  endfunction

  task automatic idle_inputs();
    slot.slot_valid = 1'b0;
    slot.session = '0;
    slot.ord_valid = 1'b0;
    slot.ord = '0;
    slot.ord_reason = REASON_NONE;
    slot.ord_launch = '0;
    slot.ord_epoch = '0;
    slot.exe_valid = 1'b0;
    slot.exe = '0;
    slot.exe_reason = REASON_NONE;
    slot.exe_launch = '0;
    slot.rb_valid = 1'b0;
    slot.rb_table = '0;
    slot.rb_index = '0;
    slot.rb_key = '0;
    handoff.valid = 1'b0;
    handoff.session = '0;
    handoff.accept = 1'b0;
    handoff.rec = '0;
    handoff.launch = '0;
    gate_cancel.valid = 1'b0;
    gate_cancel.session = '0;
    gate_cancel.accept = 1'b0;
    gate_cancel.rec = '0;
    gate_cancel.launch = '0;
    anomaly = '0;
    commit = 1'b0;
  endtask

  // Check one beat of m_aud against the expected records
  task automatic check_beat();
    int records;
    beats_seen++;
    if (m_aud_tlast !== 1'b1 || m_aud_tkeep[63:0] !== '1) begin
      $display("ERROR cycle %0d: beat with tlast %b tkeep %h", cycle, m_aud_tlast, m_aud_tkeep);
      errors++;
    end
    if (m_aud_tkeep[127:64] == '1) begin
      records = 2;
      pairs_seen++;
    end else begin
      records = 1;
      if (m_aud_tkeep[127:64] != '0 || m_aud_tdata[1023:512] != '0) begin
        $display("ERROR cycle %0d: single-record beat with upper tkeep %h or data", cycle,
                 m_aud_tkeep[127:64]);
        errors++;
      end
    end
    for (int n = 0; n < records; n++) begin
      logic [511:0] seen;
      seen = m_aud_tdata[n*512+:512];
      records_seen++;
      if (seen[167:160] == AUDIT_COMMIT) begin
        commits_seen++;
        commits_waiting--;
      end
      if (expected.size() == 0) begin
        $display("ERROR cycle %0d: unexpected audit record, sequence %0d kind %0d", cycle,
                 seen[127:96], seen[167:160]);
        errors++;
      end else begin
        logic [511:0] want;
        want = expected.pop_front();
        if (seen !== want) begin
          $display("ERROR cycle %0d: audit record %0d differs", cycle, want[127:96]);
          $display("  seen     %h", seen);
          $display("  expected %h", want);
          errors++;
        end
      end
    end
  endtask

  task automatic check_response();
    response_t want;
    responses_seen++;
    if (responses.size() == 0) begin
      $display("ERROR cycle %0d: unexpected counter response", cycle);
      errors++;
      return;
    end
    want = responses.pop_front();
    if (readback.resp_hit !== want.hit || readback.resp_data !== want.data) begin
      $display("ERROR cycle %0d: counters of slot %0d: hit %b, expected %b", cycle, want.slot,
               readback.resp_hit, want.hit);
      for (int w = 0; w < 16; w++) begin
        if (readback.resp_data[w*32+:32] !== want.data[w*32+:32]) begin
          $display("  word %0d: %0d, expected %0d", w, readback.resp_data[w*32+:32],
                   want.data[w*32+:32]);
        end
      end
      errors++;
    end
  endtask

  // New records may enter a slot when some cycle of the four before it was not held
  function automatic bit ingress_open(input int at);
    for (int back = 1; back <= 4; back++) begin
      if (at - back < 0 || !hold_at[(at-back)%HISTORY]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Generate the slot of this cycle and apply it to the counter model
  task automatic generate_slot(input knobs_t knobs, input bit traffic);
    slot_t s;
    int h;
    h = cycle % HISTORY;
    s = '{default: '0};
    if (traffic && !init_busy && ingress_open(cycle)) begin
      s.exe = chance(knobs.exe);
      s.ord = chance(knobs.ord);
    end
    if (traffic && !init_busy && !s.ord) begin
      s.rb = chance(knobs.rb);
      s.cancel = !audit_hold && chance(knobs.cancel);
    end
    if (s.exe) begin
      s.exe_rec = random_report();
      s.anomaly = chance(knobs.flag) ? 8'($urandom_range(1, 127)) : 8'd0;
    end
    if (s.ord) begin
      s.ord_rec = random_order();
      s.accept  = chance(50);
      if (s.accept) s.ord_rec.reason = '0;
      else s.ord_rec.reason = 16'($urandom_range(1, 37));
    end
    if (s.cancel) begin
      s.cancel_rec = random_order();
      s.cancel_rec.flags[FLAG_GATE_CANCEL] = 1'b1;
      s.cancel_on_handoff = chance(30);
    end
    if (s.rb) begin
      s.rb_index = $urandom_range(0, 9) == 0 ? $urandom() : 32'($urandom_range(0, NUM_ACCOUNTS));
      s.rb_clear = chance(knobs.clear);
    end

    slot.slot_valid = s.exe || s.ord || s.rb;
    slot.session = SESSION_W'(cycle % SESSIONS);
    slot.ord_valid = s.ord;
    slot.ord = s.ord_rec;
    slot.exe_valid = s.exe;
    slot.exe = s.exe_rec;
    slot.rb_valid = s.rb;
    slot.rb_table = s.rb ? 2'd3 : 2'($urandom_range(0, 2));
    slot.rb_index = s.rb_index;
    slot.rb_key = $urandom();
    slot.rb_key[0] = s.rb_clear;
    if (!s.rb && !s.ord && chance(10)) begin
      // Readbacks of other tables must be ignored
      slot.rb_valid = 1'b1;
      slot.rb_index = $urandom_range(0, NUM_ACCOUNTS - 1);
    end

    // Serialization order: the report, then the readback or the order
    if (s.exe && s.exe_rec.account < 16'(NUM_ACCOUNTS)) begin
      counts[s.exe_rec.account][10]++;
      if (s.exe_rec.msg_type inside {8'h21, 8'h22} && !s.anomaly[0]) begin
        counts[s.exe_rec.account][11]++;
      end
      if (s.anomaly != 0) counts[s.exe_rec.account][12]++;
    end
    if (s.rb) begin
      response_t response;
      response.slot = cycle;
      response.hit  = s.rb_index < NUM_ACCOUNTS;
      response.data = '0;
      if (response.hit) begin
        for (int w = 0; w < COUNTERS; w++) response.data[w*32+:32] = counts[s.rb_index][w];
        if (s.rb_clear) begin
          clears_seen++;
          for (int w = 0; w < COUNTERS; w++) counts[s.rb_index][w] = '0;
        end
      end
      responses.push_back(response);
    end
    if (s.ord && s.ord_rec.account < 16'(NUM_ACCOUNTS)) begin
      counts[s.ord_rec.account][0]++;
      if (s.accept) counts[s.ord_rec.account][1]++;
      else counts[s.ord_rec.account][reject_word(int'(s.ord_rec.reason))]++;
    end

    slots[h] = s;
    slot_used[h] = 1'b1;
  endtask

  // Drive the ledger stage and the hand-off of earlier slots, and expect their records
  task automatic drive_late_stages();
    int l;
    int w;
    l = (cycle - STAGE_LEDGER) % HISTORY;
    w = (cycle - STAGE_HANDOFF) % HISTORY;
    anomaly = '0;
    if (cycle >= int'(STAGE_LEDGER) && slot_used[l] && slots[l].exe) anomaly = slots[l].anomaly;

    handoff.valid = 1'b0;
    gate_cancel.valid = 1'b0;
    handoff.rec = order_rec_t'({
      random64(), random64(), random64(), random64(), random64(), random64()
    });
    gate_cancel.rec = handoff.rec;
    handoff.accept = 1'($urandom());
    gate_cancel.accept = 1'($urandom());
    handoff.session = SESSION_W'((cycle - STAGE_HANDOFF) % SESSIONS);
    gate_cancel.session = handoff.session;
    if (cycle >= int'(STAGE_HANDOFF) && slot_used[w]) begin
      slot_t s;
      int records;
      logic [63:0] timestamp;
      s = slots[w];
      records = 0;
      timestamp = ptp_at[(cycle-1)%HISTORY];
      if (s.exe && s.anomaly != 0) begin
        expect_record(pack(
                      timestamp,
                      epoch_at[(cycle-1)%HISTORY],
                      32'(cycle - STAGE_HANDOFF),
                      AUDIT_EXEC_FLAGGED,
                      8'((cycle - STAGE_HANDOFF) % SESSIONS),
                      16'd0,
                      s.exe_rec.seq_num,
                      s.exe_rec.handle,
                      s.exe_rec.generation,
                      s.exe_rec.msg_type,
                      s.exe_rec.coid,
                      s.exe_rec.account,
                      s.exe_rec.side,
                      8'd0,
                      8'd0,
                      s.anomaly,
                      s.exe_rec.instrument,
                      s.exe_rec.last_price,
                      s.exe_rec.last_qty
                      ));
        records++;
      end
      if (s.ord) begin
        handoff.valid = 1'b1;
        handoff.accept = s.accept;
        handoff.rec = s.ord_rec;
        expect_record(order_record(
                      s.ord_rec,
                      s.accept ? AUDIT_ACCEPT : AUDIT_REJECT,
                      (cycle - STAGE_HANDOFF) % SESSIONS,
                      cycle - STAGE_HANDOFF,
                      timestamp
                      ));
        records++;
      end else if (s.cancel) begin
        if (s.cancel_on_handoff) begin
          handoff.valid = 1'b1;
          handoff.rec   = s.cancel_rec;
        end else begin
          gate_cancel.valid = 1'b1;
          gate_cancel.rec   = s.cancel_rec;
        end
        expect_record(order_record(
                      s.cancel_rec,
                      AUDIT_GATE_CANCEL,
                      (cycle - STAGE_HANDOFF) % SESSIONS,
                      cycle - STAGE_HANDOFF,
                      timestamp
                      ));
        records++;
      end
      slot_used[w] = 1'b0;
      if (records < 2) place_commits();
    end else begin
      place_commits();
    end
  endtask

  // One clock cycle: sample, check, drive
  task automatic step(input knobs_t knobs, input bit traffic);
    if (audit_hold) hold_cycles++;
    hold_at[cycle%HISTORY] = audit_hold;

    m_aud_tready = chance(knobs.ready);
    #1;

    // The unit refuses commits exactly while 16 commit records wait
    if (!rst && commit_hold !== (commits_waiting >= COMMIT_LIMIT)) begin
      $display("ERROR cycle %0d: commit_hold %b with %0d commit records waiting", cycle, commit_hold,
               commits_waiting);
      errors++;
    end
    if (commits_waiting > max_waiting) max_waiting = commits_waiting;
    if (m_aud_tvalid && m_aud_tready) check_beat();
    if (readback.resp_valid) check_response();

    // Commits are written whatever the audit hold does, and refused at the limit
    commit = 1'b0;
    if (traffic && chance(knobs.commit)) begin
      if (commit_hold) commits_refused++;
      else commit = 1'b1;
    end

    ptp_time = ptp_time + 64'($urandom_range(0, 5));
    if (chance(3)) ptp_time = random64();
    if (chance(5)) epoch = $urandom();
    ptp_at[cycle%HISTORY]   = ptp_time;
    epoch_at[cycle%HISTORY] = epoch;

    drive_late_stages();
    generate_slot(knobs, traffic);

    // The commit record can be placed from the next cycle
    if (commit) begin
      unplaced.push_back(commit_record(ptp_time, committed_epoch + 1, 32'(cycle)));
      commits_waiting++;
      commits_written++;
    end

    @(posedge clk);
    #1;
    if (commit) committed_epoch = committed_epoch + 1;
    cycle++;
  endtask

  task automatic reset_unit(input int cycles);
    rst = 1'b1;
    idle_inputs();
    m_aud_tready = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst   = 1'b0;
    cycle = 0;
    reset_model();
  endtask

  task automatic run(input int cycles, input knobs_t knobs);
    for (int n = 0; n < cycles; n++) step(knobs, 1'b1);
  endtask

  // Stop traffic and let every record and response out
  task automatic drain();
    knobs_t quiet;
    int n;
    quiet = '{default: 0};
    quiet.ready = 100;
    n = 0;
    while ((expected.size() != 0 || responses.size() != 0 || unplaced.size() != 0 || m_aud_tvalid)
           && n < DRAIN_LIMIT) begin
      step(quiet, 1'b0);
      n++;
    end
    repeat (20) step(quiet, 1'b0);
    if (expected.size() != 0 || responses.size() != 0) begin
      $display("ERROR %0d records and %0d responses never arrived", expected.size(),
               responses.size());
      errors++;
    end
  endtask

  task automatic wait_init();
    knobs_t quiet;
    quiet = '{default: 0};
    quiet.ready = 100;
    while (init_busy) step(quiet, 1'b0);
  endtask

  // Read every account's counters through the readback path
  task automatic read_all(input bit clear);
    knobs_t reads;
    reads = '{default: 0};
    reads.ready = 100;
    reads.rb = 100;
    reads.clear = clear ? 100 : 0;
    run(3 * int'(NUM_ACCOUNTS), reads);
  endtask

  knobs_t mix;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = NAME;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[%0t] %s: seed %0d, %0d accounts", $time, test_name, seed, NUM_ACCOUNTS);
    errors = 0;
    records_seen = 0;
    beats_seen = 0;
    pairs_seen = 0;
    responses_seen = 0;
    commits_seen = 0;
    clears_seen = 0;
    hold_cycles = 0;
    max_backlog = 0;
    commits_written = 0;
    commits_refused = 0;
    max_waiting = 0;
    max_shared = 0;
    ptp_time = random64();
    epoch = $urandom();
    committed_epoch = $urandom();
    reset_unit(4);
    wait_init();

    mix = '{
        ord: 50,
        exe: 50,
        flag: 40,
        rb: 20,
        clear: 40,
        cancel: 15,
        commit: 3,
        ready: 70
    };

    case (test_name)
      "audit_random": begin
        $display("[%0t] random traffic, m_aud_tready 70%%", $time);
        run(6000, mix);
        drain();
      end
      "audit_hold": begin
        knobs_t flood;
        flood = '{
            ord: 100,
            exe: 100,
            flag: 100,
            rb: 0,
            clear: 0,
            cancel: 100,
            commit: 20,
            ready: 0
        };
        $display("[%0t] two records a cycle with m_aud_tready low", $time);
        run(600, flood);
        if (hold_cycles == 0) begin
          $display("ERROR audit_hold never rose with the sink stalled");
          errors++;
        end
        $display("[%0t] sink toggling slowly under the same flood", $time);
        for (int burst = 0; burst < 20; burst++) begin
          flood.ready = (burst % 2 == 0) ? 100 : 0;
          run($urandom_range(20, 200), flood);
        end
        flood.ready = 30;
        run(2000, flood);
        drain();
      end
      "audit_commit_queue": begin
        knobs_t stall;
        int written;
        stall = '{
            ord: 100,
            exe: 100,
            flag: 60,
            rb: 0,
            clear: 0,
            cancel: 50,
            commit: 100,
            ready: 0
        };
        $display("[%0t] a commit offered every cycle with m_aud_tready low", $time);
        written = commits_written;
        run(400, stall);
        if (hold_cycles == 0 || commits_written - written != COMMIT_LIMIT || !commit_hold
            || commits_refused == 0) begin
          $display("ERROR %0d commits taken while stalled, %0d refused, hold for %0d cycles",
                   commits_written - written, commits_refused, hold_cycles);
          errors++;
        end
        $display("[%0t] commits sharing slots while the sink toggles", $time);
        stall.flag = 90;
        stall.commit = 40;
        for (int burst = 0; burst < 30; burst++) begin
          stall.ready = (burst % 3 == 0) ? 0 : 60;
          run($urandom_range(20, 150), stall);
        end
        drain();
        if (max_shared < 2) begin
          $display("ERROR no two commits were placed after the same slot");
          errors++;
        end
      end
      "audit_full_rate": begin
        knobs_t flood;
        flood = '{
            ord: 100,
            exe: 100,
            flag: 100,
            rb: 0,
            clear: 0,
            cancel: 100,
            commit: 10,
            ready: 100
        };
        $display("[%0t] two records a cycle with m_aud_tready high", $time);
        run(4000, flood);
        if (hold_cycles != 0) begin
          $display("ERROR audit_hold high for %0d cycles with the sink ready", hold_cycles);
          errors++;
        end
        drain();
      end
      "audit_counters": begin
        knobs_t counting;
        counting = '{
            ord: 60,
            exe: 80,
            flag: 30,
            rb: 40,
            clear: 50,
            cancel: 10,
            commit: 1,
            ready: 90
        };
        $display("[%0t] counter updates racing reads and clears", $time);
        run(8000, counting);
        read_all(1'b0);
        read_all(1'b1);
        read_all(1'b0);
        drain();
        if (clears_seen < 100) begin
          $display("ERROR only %0d clears exercised", clears_seen);
          errors++;
        end
      end
      "audit_reset": begin
        knobs_t first;
        $display("[%0t] resets in mid-traffic", $time);
        for (int trial = 0; trial < 6; trial++) begin
          mix.ready = 20 + 15 * trial;
          run($urandom_range(50, 800), mix);
          reset_unit($urandom_range(1, 3));

          // Access in the first cycle after reset: a commit
          first = '{default: 0};
          first.commit = 100;
          first.ready = 100;
          step(first, 1'b1);
          wait_init();

          // Traffic and a clearing read in the first cycle after the sweep
          first = '{
              ord: 0,
              exe: 100,
              flag: 100,
              rb: 100,
              clear: 100,
              cancel: 0,
              commit: 0,
              ready: 100
          };
          step(first, 1'b1);
          run(200, mix);
        end
        drain();
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase

    $display(
        "[%0t] %0d records in %0d beats (%0d pairs), %0d commits, %0d counter reads, %0d clears, %0d held cycles, backlog %0d",
        $time, records_seen, beats_seen, pairs_seen, commits_seen, responses_seen, clears_seen,
        hold_cycles, max_backlog);
    $display("[%0t] commits: %0d written, %0d refused, at most %0d waiting, at most %0d after one slot",
             $time, commits_written, commits_refused, max_waiting, max_shared);
    if (records_seen == 0 || responses_seen == 0 && test_name != "audit_hold"
        && test_name != "audit_full_rate" && test_name != "audit_commit_queue") begin
      $display("ERROR nothing was checked");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("ERROR %0d mismatches", errors);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (2_000_000) @(posedge clk);
    $display("ERROR watchdog expired");
    $finish;
  end
endmodule
