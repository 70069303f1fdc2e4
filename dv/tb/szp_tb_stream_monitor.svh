// Stream monitors and sinks

class szp_tb_input_monitor;
  virtual szp_tb_stream_if.monitor vif;
  string name;
  kind_e kind;
  int session;
  int max_beats;
  szp_txn current;
  bit discarding;
  szp_txn completed[$];
  static int next_id;

  // Flow-control bookkeeping
  longint last_done;
  longint short_first;
  longint stall_allowed_until;
  longint deferred_until;
  longint deferred[$];
  longint ready_cycle;
  bit ready_seen;
  int illegal_stalls;
  bit trace_beats;

  // Reference updates that may hold s_ref, and its stall cycles by cause
  szp_reference_table references;
  int stalls_judged;
  int stalls_framing;
  int stalls_waiting;

  // Holds with two updates waiting, counted as runs of stalled cycles
  longint ready_high_cycle;
  longint last_hold;
  longint hold_start;
  int hold_runs;
  int hold_longest;
  int late_holds;

  // Readbacks and instrument commands that may hold a beat completing a record
  szp_tb_command_monitor commands;

  // tready of every cycle after initialization, kept when a test asks for it
  bit keep_history;
  bit ready_history[longint];

  function new(string name, virtual szp_tb_stream_if.monitor vif, kind_e kind, int session);
    this.name = name;
    this.vif = vif;
    this.kind = kind;
    this.session = session;
    max_beats = kind == KIND_REF ? REF_BEATS : RECORD_BEATS;
    trace_beats = $test$plusargs("trace_beats");
    clear();
  endfunction

  function void clear();
    current = null;
    discarding = 0;
    last_done = -100;
    short_first = -100;
    stall_allowed_until = -1;
    deferred_until = -1;
    deferred.delete();
    ready_seen = 0;
    ready_cycle = -1;
    ready_high_cycle = -1;
    last_hold = -100;
    hold_start = -100;
  endfunction

  function void sample (longint cycle);
    if (vif.rst) begin
      if (vif.tready) szp_tb_log::error($sformatf("%s: tready high in reset", name));
      clear();
      return;
    end
    if (vif.tready && !ready_seen) begin
      ready_seen  = 1;
      ready_cycle = cycle;
    end
    if (vif.tready) ready_high_cycle = cycle;
    if (keep_history && ready_seen) ready_history[cycle] = vif.tready;
    if (trace_beats && vif.tvalid) begin
      $display("beat %s cycle %0d ready %b last %b keep %02h data %016h", name, cycle, vif.tready,
               vif.tlast, vif.tkeep, vif.tdata);
    end
    if (vif.tvalid && !vif.tready) check_stall(cycle);
    if (!(vif.tvalid && vif.tready)) return;
    if (discarding) begin
      if (vif.tlast) begin
        discarding = 0;
        last_done  = cycle;
      end
      return;
    end
    if (current == null) begin
      current = new(kind, session, next_id++);
      current.first_cycle = cycle;
    end
    current.beats.push_back(vif.tdata);
    current.keeps.push_back(vif.tkeep);
    if (vif.tlast) begin
      if (current.beats.size() < max_beats) short_first = current.first_cycle;
      complete(cycle, 0);
    end else if (current.beats.size() == max_beats) begin
      complete(cycle, 1);
      discarding = 1;
    end
  endfunction

  function void complete(longint cycle, bit long_record);
    if (cycle - last_done < SPACING) begin
      szp_tb_log::error(
          $sformatf(
          "%s: record completed %0d cycles after the previous one", name, cycle - last_done));
    end
    current.done_cycle  = cycle;
    current.long_record = long_record;
    current.build_image();
    completed.push_back(current);
    last_done = cycle;
    current   = null;
  endfunction

  // A held tready is legal only in the cases the specification lists
  function void check_stall(longint cycle);
    bit legal;
    bit framing = 0;
    if (vif.tlast && cycle - last_done < SPACING) framing = 1;
    if (cycle < short_first + SPACING) framing = 1;
    if (current != null && current.beats.size() == max_beats - 1 && cycle - last_done < SPACING) begin
      framing = 1;
    end
    if (kind == KIND_REF) begin
      check_reference_stall(cycle, framing);
      return;
    end
    legal = !ready_seen || cycle <= stall_allowed_until || framing;

    // A beat that would complete a record may wait behind an overdue register command
    if (!legal && commands != null && !discarding &&
        (vif.tlast || (current != null && current.beats.size() == max_beats - 1))) begin
      legal = commands.hold_allowed(name, cycle);
    end

    // Keep a stall that only a later record can explain for a check once that record is known
    if (!legal && cycle <= deferred_until) begin
      deferred.push_back(cycle);
      legal = 1;
    end
    if (!legal) begin
      illegal_stalls++;
      if (illegal_stalls <= 5)
        szp_tb_log::error($sformatf("%s: tready low at cycle %0d with no cause", name, cycle));
    end
  endfunction

  // Judge s_ref by the s_ref hold rule of the Reference prices section once initialization is
  // over. Every update is taken to wait until its latest write, so the check is exact only in the
  // direction that a stall with fewer than two updates waiting is refused.
  function void check_reference_stall(longint cycle, bit framing);
    int waiting;
    if (!ready_seen) return;
    stalls_judged++;
    if (framing) begin
      stalls_framing++;
      return;
    end
    waiting = references == null ? 0 : references.waiting_at(cycle);
    if (waiting >= szp_reference_table::HOLD_WAITING) begin
      stalls_waiting++;
      check_hold_start(cycle);
      return;
    end
    illegal_stalls++;
    if (illegal_stalls <= 5) begin
      szp_tb_log::error($sformatf(
                        "%s: tready low at cycle %0d with %0d updates waiting, against the s_ref hold rule",
                        name,
                        cycle,
                        waiting
                        ));
    end
  endfunction

  // The count of waiting updates rises only in the cycle after an update completes. Once tready
  // has been high after the last update, fewer than two wait until the next one, so a hold that
  // starts later breaks the rule even inside the latest-write bounds.
  function void check_hold_start(longint cycle);
    longint last_update = references.latest_done();
    if (last_hold != cycle - 1) begin
      hold_runs++;
      hold_start = cycle;
      if (ready_high_cycle > last_update) begin
        late_holds++;
        illegal_stalls++;
        if (illegal_stalls <= 5) begin
          szp_tb_log::error($sformatf(
                            "%s: tready low at cycle %0d after it was high at cycle %0d, with no update since cycle %0d",
                            name,
                            cycle,
                            ready_high_cycle,
                            last_update
                            ));
        end
      end
    end
    last_hold = cycle;
    if (int'(cycle - hold_start + 1) > hold_longest) hold_longest = int'(cycle - hold_start + 1);
  endfunction

endclass

// Decision sink with optional backpressure
class szp_tb_output_monitor;
  virtual szp_tb_stream_if.sink vif;
  string name;
  int session;
  bit reject_port;
  int ready_percent;
  int stall_burst;
  logic [63:0] beats[$];
  longint first_valid;
  bit holding;
  bit expect_next;
  logic [63:0] held_data;
  logic [7:0] held_keep;
  bit held_last;
  longint last_stall;
  int records;

  // Observed decisions
  logic [RECORD_W-1:0] images[$];
  longint firsts[$];
  longint lasts[$];

  function new(string name, virtual szp_tb_stream_if.sink vif, int session, bit reject_port);
    this.name = name;
    this.vif = vif;
    this.session = session;
    this.reject_port = reject_port;
    ready_percent = 100;
    stall_burst = 1;
    last_stall = -1000;
    clear();
  endfunction

  function void clear();
    beats.delete();
    first_valid = -1;
    holding = 0;
    expect_next = 0;
  endfunction

  task run();
    int hold = 0;
    vif.tready <= 1;
    forever begin
      @(posedge vif.clk);
      if (hold > 0) begin
        hold--;
        continue;
      end
      if (ready_percent >= 100 || $urandom_range(99) < ready_percent) begin
        vif.tready <= 1;
      end else begin
        vif.tready <= 0;
        hold = stall_burst > 1 ? int'($urandom_range(stall_burst - 1)) : 0;
      end
    end
  endtask

  function void sample (longint cycle);
    if (vif.rst) begin
      if (vif.tvalid) szp_tb_log::error($sformatf("%s: tvalid high in reset", name));
      clear();
      return;
    end
    if (vif.tvalid && !vif.tready) last_stall = cycle;
    if (holding) begin
      if (!vif.tvalid || vif.tdata !== held_data || vif.tkeep !== held_keep || vif.tlast !== held_last) begin
        szp_tb_log::error(
            $sformatf("%s: beat changed or withdrawn before its handshake at cycle %0d", name, cycle
            ));
      end
    end
    if (expect_next && !vif.tvalid) begin
      szp_tb_log::error($sformatf("%s: gap inside a record at cycle %0d", name, cycle));
    end
    expect_next = 0;
    holding = vif.tvalid && !vif.tready;
    held_data = vif.tdata;
    held_keep = vif.tkeep;
    held_last = vif.tlast;
    if (vif.tvalid && beats.size() == 0 && first_valid < 0) first_valid = cycle;
    if (!(vif.tvalid && vif.tready)) return;
    if (vif.tkeep !== 8'hFF)
      szp_tb_log::error($sformatf("%s: tkeep %02h at cycle %0d", name, vif.tkeep, cycle));
    beats.push_back(vif.tdata);
    if (vif.tlast || beats.size() == RECORD_BEATS) begin
      logic [RECORD_W-1:0] image = '0;
      if (!vif.tlast || beats.size() != RECORD_BEATS) begin
        szp_tb_log::error($sformatf(
                          "%s: record of %0d beats ending without tlast on beat 6 at cycle %0d",
                          name,
                          beats.size(),
                          cycle
                          ));
      end
      foreach (beats[beat]) if (beat < RECORD_BEATS) image[64*beat+:64] = beats[beat];
      images.push_back(image);
      firsts.push_back(first_valid);
      lasts.push_back(cycle);
      records++;
      beats.delete();
      first_valid = -1;
    end else begin
      expect_next = 1;
    end
  endfunction
endclass
