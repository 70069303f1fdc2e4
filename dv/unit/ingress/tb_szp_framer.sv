// Framer unit testbench

module tb_szp_framer;
  import szp_pkg::*;

  localparam int STREAMS = 3;
  localparam int ORDER = FRAMER_ORDER;
  localparam int EXECUTION = FRAMER_EXECUTION;
  localparam int REFERENCE = FRAMER_REFERENCE;
  localparam int ORDER_SESSION = 2;
  localparam int EXECUTION_SESSION = 1;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int REF_INSTRUMENTS = 4096;

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
  } beat_t;

  typedef struct {
    int                  due;
    logic [RECORD_W-1:0] rec;
    reason_e             reason;
    logic [STAMP_W-1:0]  launch;
    logic [EPOCH_W-1:0]  epoch;
  } expect_t;

  // Reference model of one stream
  class framer_model;
    int kind;
    logic [7:0] session;
    int beats_per_record;
    int last_tlast;
    int first_beat;
    bit short_pending;
    bit discard;
    logic [SEQ_W-1:0] expected_seq;
    beat_t received[$];
    int completions[$];
    int outputs;
    int reasons[int];
    int update_at;
    int queued;

    function new(int stream_kind, int stream_session);
      kind = stream_kind;
      session = 8'(stream_session);
      beats_per_record = (kind == REFERENCE) ? REF_BEATS : RECORD_BEATS;
      reset();
    endfunction

    function void reset();
      last_tlast = -1000;
      first_beat = -1000;
      short_pending = 0;
      discard = 0;
      expected_seq = 1;
      received.delete();
      update_at = -1000;
      queued = 0;
    endfunction

    // Count reference updates from the cycle they are presented until their table write
    function void settle(int cycle, bit written);
      if (update_at == cycle) queued++;
      if (written) queued--;
    endfunction

    function bit ready(int cycle, bit hold, bit last_hold, bit last);
      if (hold) return 0;
      if (kind != REFERENCE && last_hold && !discard &&
          (last || received.size() == beats_per_record - 1)) begin
        return 0;
      end
      if (kind == REFERENCE && queued + ((update_at == cycle) ? 1 : 0) >= 2) return 0;
      if ((last || (!discard && received.size() == beats_per_record - 1)) &&
          cycle - last_tlast < RECORD_SPACING) begin
        return 0;
      end
      if (short_pending && cycle - first_beat < RECORD_SPACING) return 0;
      return 1;
    endfunction

    function reason_e judge(bit short_record, bit long_record);
      logic [7:0] msg_type;
      logic [7:0] side;
      logic [7:0] tif;
      bit type_ok;
      if (short_record || long_record) return REASON_MALFORMED_LENGTH;
      foreach (received[index]) begin
        if (received[index].keep != 8'hff) return REASON_MALFORMED_KEEP;
      end
      msg_type = received[0].data[7:0];
      case (kind)
        ORDER: type_ok = msg_type == 8'h01 || msg_type == 8'h02 || msg_type == 8'h03;
        EXECUTION: type_ok = msg_type >= 8'h20 && msg_type <= 8'h27;
        default: type_ok = msg_type == 8'h30;
      endcase
      if (!type_ok) return REASON_UNKNOWN_TYPE;
      if (kind == REFERENCE) return REASON_NONE;
      if (received[0].data[15:8] != session) return REASON_WRONG_SESSION;
      if (received[0].data[63:32] != expected_seq) return REASON_SEQUENCE;
      side = received[0].data[23:16];
      tif  = received[0].data[31:24];
      if (kind == ORDER && (msg_type == 8'h01 || msg_type == 8'h03) &&
          (side > 8'd1 || tif > 8'd3 || received[3].data[31:0] == 32'd0)) begin
        return REASON_BAD_FIELD;
      end
      return REASON_NONE;
    endfunction

    // Advance one cycle; returns 1 and fills item when a record completes
    function bit step(int cycle, bit accept, beat_t beat, logic [EPOCH_W-1:0] epoch,
                      output expect_t item);
      bit short_record;
      bit long_record;
      if (!accept) return 0;
      if (beat.last) begin
        last_tlast = cycle;
      end
      if (discard) begin
        if (beat.last) discard = 0;
        return 0;
      end
      if (received.size() == 0) begin
        first_beat = cycle;
        short_pending = 0;
      end
      received.push_back(beat);
      if (!beat.last && received.size() < beats_per_record) return 0;

      short_record = beat.last && received.size() < beats_per_record;
      long_record = !beat.last;
      item.due = cycle + 1;
      item.reason = judge(short_record, long_record);
      item.rec = '0;
      foreach (received[index]) item.rec[BEAT_W*index+:BEAT_W] = received[index].data;
      item.launch = STAMP_W'(cycle + DECISION_LATENCY);
      item.epoch  = epoch;
      if (kind == REFERENCE && item.reason == REASON_NONE &&
          received[0].data[63:32] < 32'(REF_INSTRUMENTS)) begin
        update_at = cycle + 1;
      end
      if (kind != REFERENCE && (item.reason == REASON_NONE || item.reason == REASON_BAD_FIELD)) begin
        expected_seq++;
      end
      discard = long_record;
      short_pending = short_record;
      received.delete();
      completions.push_back(cycle);
      if (reasons.exists(int'(item.reason))) reasons[int'(item.reason)]++;
      else reasons[int'(item.reason)] = 1;
      return 1;
    endfunction
  endclass

  // Clock and ports
  logic clk;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                           rst;
  logic [STREAMS-1:0]             hold;
  logic [STREAMS-1:0]             last_hold;
  logic [STREAMS-1:0]             s_tvalid;
  logic [STREAMS-1:0]             s_tready;
  logic [STREAMS-1:0][BEAT_W-1:0] s_tdata;
  logic [STREAMS-1:0][KEEP_W-1:0] s_tkeep;
  logic [STREAMS-1:0]             s_tlast;
  logic [EPOCH_W-1:0]             epoch;
  logic [  SEQ_W-1:0]             ord_seq;
  logic [  SEQ_W-1:0]             exe_seq;
  logic [  SEQ_W-1:0]             ref_seq;
  logic                           ref_written;

  szp_rec_if ord_out (.clk(clk));
  szp_rec_if exe_out (.clk(clk));
  szp_rec_if #(.WIDTH(REF_W)) ref_out (.clk(clk));

  assign ord_out.last_beat_hold = last_hold[ORDER];
  assign exe_out.last_beat_hold = last_hold[EXECUTION];
  assign ref_out.last_beat_hold = last_hold[REFERENCE];

  szp_framer #(
      .KIND   (ORDER),
      .SESSION(ORDER_SESSION)
  ) u_ord (
      .clk         (clk),
      .rst         (rst),
      .hold        (hold[ORDER]),
      .s_tvalid    (s_tvalid[ORDER]),
      .s_tready    (s_tready[ORDER]),
      .s_tdata     (s_tdata[ORDER]),
      .s_tkeep     (s_tkeep[ORDER]),
      .s_tlast     (s_tlast[ORDER]),
      .epoch       (epoch),
      .out         (ord_out),
      .expected_seq(ord_seq),
      .update_written(1'b0)
  );

  szp_framer #(
      .KIND   (EXECUTION),
      .SESSION(EXECUTION_SESSION)
  ) u_exe (
      .clk         (clk),
      .rst         (rst),
      .hold        (hold[EXECUTION]),
      .s_tvalid    (s_tvalid[EXECUTION]),
      .s_tready    (s_tready[EXECUTION]),
      .s_tdata     (s_tdata[EXECUTION]),
      .s_tkeep     (s_tkeep[EXECUTION]),
      .s_tlast     (s_tlast[EXECUTION]),
      .epoch       (epoch),
      .out         (exe_out),
      .expected_seq(exe_seq),
      .update_written(1'b0)
  );

  szp_framer #(
      .KIND           (REFERENCE),
      .SESSION        (0),
      .NUM_INSTRUMENTS(REF_INSTRUMENTS)
  ) u_ref (
      .clk         (clk),
      .rst         (rst),
      .hold        (hold[REFERENCE]),
      .s_tvalid    (s_tvalid[REFERENCE]),
      .s_tready    (s_tready[REFERENCE]),
      .s_tdata     (s_tdata[REFERENCE]),
      .s_tkeep     (s_tkeep[REFERENCE]),
      .s_tlast     (s_tlast[REFERENCE]),
      .epoch       (epoch),
      .out         (ref_out),
      .expected_seq(ref_seq),
      .update_written(ref_written)
  );

  // Test settings
  string       test_name;
  int          records_per_stream;
  int          percent_error;
  int          percent_length;
  int          percent_hold;
  int          percent_last_hold;
  int          last_holds         [STREAMS];
  int          percent_gap;
  int          percent_reset;
  bit          directed_dr1;
  bit          dr1_open           [STREAMS];

  framer_model model              [STREAMS];
  expect_t     expected           [STREAMS] [$];
  beat_t       pending            [STREAMS] [$];
  int          generated          [STREAMS];
  int          idle               [STREAMS];
  int          errors;
  int          cycle;
  int          total_cycles;
  int          resets;
  bit          in_reset;
  bit          start_after_reset;
  bit          consumed           [STREAMS];
  int          first_cycle_beats;
  bit          dropped            [STREAMS];

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  // Build one record for a stream, with errors picked at random
  function automatic void make_record(int stream, int flavor);
    logic [RECORD_BEATS+3:0][BEAT_W-1:0] beats;
    int length;
    int beats_per_record;
    logic [7:0] msg_type;
    beats_per_record = (stream == REFERENCE) ? REF_BEATS : RECORD_BEATS;
    for (int index = 0; index < RECORD_BEATS + 4; index++) begin
      beats[index] = {$urandom(), $urandom()};
    end
    length = beats_per_record;

    // Start from a well-formed record
    case (stream)
      ORDER: begin
        msg_type = (chance(50) != 0) ? TYPE_NEW : ((chance(50) != 0) ? TYPE_CANCEL : TYPE_REPLACE);
        beats[0][7:0] = msg_type;
        beats[0][15:8] = 8'(ORDER_SESSION);
        beats[0][23:16] = 8'($urandom_range(1));
        beats[0][31:24] = 8'($urandom_range(3));
        beats[0][63:32] = model[stream].expected_seq;
        if (beats[3][31:0] == 0) beats[3][0] = 1'b1;
      end
      EXECUTION: begin
        beats[0][7:0]   = 8'($urandom_range(8'h27, 8'h20));
        beats[0][15:8]  = 8'(EXECUTION_SESSION);
        beats[0][63:32] = model[stream].expected_seq;
      end
      default: begin
        beats[0][7:0] = TYPE_REFERENCE;
        case ($urandom_range(3))
          0: beats[0][63:32] = 32'(REF_INSTRUMENTS) + $urandom_range(1);
          1: beats[0][63:32] = 32'(REF_INSTRUMENTS) - 1;
          2: ;
          default: beats[0][63:32] = $urandom_range(REF_INSTRUMENTS - 1);
        endcase
      end
    endcase

    // Apply the requested errors
    if (flavor == 1) begin
      case ($urandom_range(
          7
      ))
        0: beats[0][7:0] = (stream == EXECUTION) ? 8'($urandom_range(8'h1f)) : 8'h40;
        1: if (stream != REFERENCE) beats[0][15:8] = beats[0][15:8] + 8'($urandom_range(255, 1));
        2: if (stream != REFERENCE) beats[0][63:32] = beats[0][63:32] + $urandom_range(1000, 1);
        3: if (stream == ORDER) beats[0][23:16] = 8'($urandom_range(255, 2));
        4: if (stream == ORDER) beats[0][31:24] = 8'($urandom_range(255, 4));
        5: if (stream == ORDER) beats[3][31:0] = '0;
        6: begin
          beats[0][7:0]   = 8'h7f;
          beats[0][15:8]  = 8'h55;
          beats[0][63:32] = 32'hdead_beef;
        end
        default: begin
          beats[0][63:32] = beats[0][63:32] - 1;
          beats[0][23:16] = 8'h09;
        end
      endcase
    end else if (flavor == 2) begin
      if (chance(50) != 0) begin
        length = $urandom_range(beats_per_record - 1, 1);
      end else begin
        length = $urandom_range(beats_per_record + 4, beats_per_record + 1);
      end
    end

    for (int index = 0; index < length; index++) begin
      beat_t beat;
      beat.data = beats[index];
      beat.keep = 8'hff;
      beat.last = (index == length - 1);
      pending[stream].push_back(beat);
    end

    // Spoil tkeep on one beat now and then
    if (flavor == 1 && chance(20) != 0) begin
      int index;
      index = $urandom_range(length - 1);
      pending[stream][index].keep = 8'($urandom_range(8'hfe));
    end
    generated[stream]++;
  endfunction

  // Queue the design review case: a good record, then a 1-beat and a 5-beat record
  function automatic void make_dr1(int stream);
    int count_before;
    int beats_per_record;
    beats_per_record = (stream == REFERENCE) ? REF_BEATS : RECORD_BEATS;
    count_before = pending[stream].size();
    make_record(stream, 0);
    for (int length = 1; length <= 5; length += 4) begin
      for (int index = 0; index < length; index++) begin
        beat_t beat;
        beat.data = {$urandom(), $urandom()};
        beat.data[7:0] = TYPE_NEW;
        beat.keep = 8'hff;
        beat.last = (index == length - 1);
        pending[stream].push_back(beat);
      end
      generated[stream]++;
    end
    if (pending[stream].size() != count_before + beats_per_record + 6) begin
      $display("ERROR DR-1 stimulus has %0d beats", pending[stream].size() - count_before);
      errors++;
    end
  endfunction

  // Compare one framer output against the model
  task automatic check_output(int stream, logic valid, logic [RECORD_W-1:0] rec, reason_e reason,
                              logic [STAMP_W-1:0] launch, logic [EPOCH_W-1:0] stamped);
    expect_t item;
    if (expected[stream].size() != 0 && expected[stream][0].due < cycle) begin
      $display("ERROR stream %0d: record due at cycle %0d never came out", stream,
               expected[stream][0].due);
      errors++;
      void'(expected[stream].pop_front());
    end
    if (!valid) return;
    if (expected[stream].size() == 0 || expected[stream][0].due != cycle) begin
      $display("ERROR stream %0d: unexpected record at cycle %0d", stream, cycle);
      errors++;
      return;
    end
    item = expected[stream].pop_front();
    if (rec != item.rec || reason != item.reason || launch != item.launch ||
        stamped != item.epoch) begin
      $display("ERROR stream %0d cycle %0d: got reason %0d launch %0d epoch %h rec %h", stream,
               cycle, reason, launch, stamped, rec);
      $display("ERROR stream %0d cycle %0d: exp reason %0d launch %0d epoch %h rec %h", stream,
               cycle, item.reason, item.launch, item.epoch, item.rec);
      errors++;
    end
    model[stream].outputs++;
  endtask

  // Check the design review case timing
  task automatic check_dr1(int stream);
    int first;
    if (model[stream].completions.size() < 3) begin
      $display("ERROR DR-1 stream %0d: only %0d records completed", stream,
               model[stream].completions.size());
      errors++;
      return;
    end
    first = model[stream].completions[0];
    for (int index = 1; index < 3; index++) begin
      int gap;
      gap = model[stream].completions[index] - model[stream].completions[index-1];
      if (gap < RECORD_SPACING) begin
        $display("ERROR DR-1 stream %0d: records completed %0d cycles apart", stream, gap);
        errors++;
      end
    end
    $display("DR-1 stream %0d: completions at %0d, %0d, %0d (launches at +20)", stream, first,
             model[stream].completions[1], model[stream].completions[2]);
  endtask

  // Pick the settings of the test
  task automatic configure();
    if (!$value$plusargs("test=%s", test_name)) test_name = "framer_good";
    records_per_stream = 1000;
    percent_error = 0;
    percent_length = 0;
    percent_hold = 0;
    percent_last_hold = 0;
    percent_gap = 20;
    percent_reset = 0;
    directed_dr1 = 0;
    case (test_name)
      "framer_good":   ;
      "framer_errors": percent_error = 60;
      "framer_length": begin
        percent_length = 50;
        percent_gap = 5;
        directed_dr1 = 1;
      end
      "framer_hold": begin
        percent_hold   = 30;
        percent_error  = 20;
        percent_length = 20;
      end
      "framer_last_beat_hold": begin
        percent_last_hold = 60;
        percent_error = 20;
        percent_length = 30;
        percent_gap = 5;
      end
      "framer_reset": begin
        percent_reset  = 1;
        percent_error  = 20;
        percent_length = 20;
        percent_hold   = 10;
      end
      "framer_random": begin
        records_per_stream = 5000;
        percent_error = 30;
        percent_length = 20;
        percent_hold = 15;
        percent_last_hold = 15;
        percent_reset = 1;
        percent_gap = 30;
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        $fatal(1);
      end
    endcase
    $display("Running %s", test_name);
  endtask

  // Drive and check, one cycle per iteration
  initial begin
    automatic int reset_cycles = 0;
    configure();
    for (int stream = 0; stream < STREAMS; stream++) begin
      model[stream] = new(
          stream, stream == ORDER ? ORDER_SESSION : (stream == EXECUTION ? EXECUTION_SESSION : 0));
      generated[stream] = 0;
      idle[stream] = 0;
      consumed[stream] = 0;
      dropped[stream] = 0;
      dr1_open[stream] = directed_dr1;
      last_holds[stream] = 0;
    end
    errors = 0;
    resets = 0;
    first_cycle_beats = 0;
    rst = 1'b1;
    hold = '0;
    last_hold = '0;
    ref_written = 1'b0;
    s_tvalid = '0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = '0;
    epoch = '0;
    reset_cycles = 3;
    cycle = 0;
    total_cycles = 0;
    in_reset = 1;
    start_after_reset = 0;

    forever begin
      @(negedge clk);
      total_cycles++;
      if (total_cycles > WATCHDOG_CYCLES) begin
        $display("ERROR watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
        $fatal(1);
      end

      // Drive reset, in mid-traffic for the reset tests
      if (reset_cycles > 0) begin
        rst = 1'b1;
        reset_cycles--;
      end else if (percent_reset != 0 && !in_reset && chance(
              percent_reset
          ) != 0 && cycle > 20) begin
        rst = 1'b1;
        reset_cycles = $urandom_range(2);
        resets++;
      end else begin
        if (rst) start_after_reset = 1;
        rst = 1'b0;
      end

      // Drive hold and epoch
      for (int stream = 0; stream < STREAMS; stream++) begin
        hold[stream] = (chance(percent_hold) != 0) && !start_after_reset;
        last_hold[stream] = (chance(percent_last_hold) != 0) && !start_after_reset;
      end
      epoch = {$urandom(), $urandom()};

      // Write queued reference updates into a table that is free half of the time
      ref_written = !rst && model[REFERENCE].queued > 0 && chance(50) != 0;

      // Drive beats; a source that saw reset either drops its record or carries on
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (consumed[stream]) void'(pending[stream].pop_front());
        if (consumed[stream] || dropped[stream]) s_tvalid[stream] = 1'b0;
        consumed[stream] = 0;
        dropped[stream]  = 0;
        if (rst && !in_reset) begin
          if (chance(70) != 0) pending[stream].delete();
        end
        if (!s_tvalid[stream]) begin
          if (pending[stream].size() == 0 && generated[stream] < records_per_stream && !rst) begin
            if (idle[stream] > 0) begin
              idle[stream]--;
            end else if (directed_dr1 && generated[stream] == 0) begin
              make_dr1(stream);
            end else begin
              automatic int flavor = 0;
              if (chance(percent_error) != 0) flavor = 1;
              else if (chance(percent_length) != 0) flavor = 2;
              make_record(stream, flavor);
              idle[stream] = (chance(percent_gap) != 0) ? $urandom_range(8) : 0;
            end
          end
          if (pending[stream].size() != 0 && (start_after_reset || dr1_open[stream] || chance(
                  percent_gap / 2
              ) == 0)) begin
            s_tvalid[stream] = 1'b1;
            s_tdata[stream]  = pending[stream][0].data;
            s_tkeep[stream]  = pending[stream][0].keep;
            s_tlast[stream]  = pending[stream][0].last;
          end
        end
      end
      in_reset = rst;

      // Sample the cycle and step the models
      #1;
      if (!rst) begin
        check_output(ORDER, ord_out.valid, ord_out.rec, ord_out.reason, ord_out.launch,
                     ord_out.epoch);
        check_output(EXECUTION, exe_out.valid, exe_out.rec, exe_out.reason, exe_out.launch,
                     exe_out.epoch);
        check_output(REFERENCE, ref_out.valid, {256'd0, ref_out.rec}, ref_out.reason,
                     ref_out.launch, ref_out.epoch);
        if (ord_seq != model[ORDER].expected_seq || exe_seq != model[EXECUTION].expected_seq ||
            ref_seq != 32'd1) begin
          $display("ERROR cycle %0d: expected sequence %0d/%0d, model %0d/%0d", cycle, ord_seq,
                   exe_seq, model[ORDER].expected_seq, model[EXECUTION].expected_seq);
          errors++;
        end
      end

      for (int stream = 0; stream < STREAMS; stream++) begin
        automatic bit ready;
        automatic bit accept;
        automatic beat_t beat;
        automatic expect_t item;
        if (rst) begin
          ready = 0;
          model[stream].reset();
          expected[stream].delete();
        end else begin
          ready = model[stream].ready(cycle, hold[stream], last_hold[stream], s_tlast[stream]);
          if (s_tvalid[stream] && !ready && !hold[stream]
              && model[stream].ready(cycle, 1'b0, 1'b0, s_tlast[stream])) begin
            last_holds[stream]++;
          end
        end
        if (s_tready[stream] !== ready) begin
          $display("ERROR stream %0d cycle %0d: tready %b, model %b", stream, cycle,
                   s_tready[stream], ready);
          errors++;
        end
        if (start_after_reset && s_tvalid[stream] && cycle == 0) begin
          if (ready) begin
            first_cycle_beats++;
          end else begin
            $display("ERROR stream %0d: first beat after reset refused", stream);
            errors++;
          end
        end
        accept = s_tvalid[stream] && ready && !rst;
        beat.data = s_tdata[stream];
        beat.keep = s_tkeep[stream];
        beat.last = s_tlast[stream];
        if (model[stream].step(cycle, accept, beat, epoch, item)) begin
          expected[stream].push_back(item);
        end
        consumed[stream] = accept;
        dropped[stream]  = rst;
      end
      if (!rst) model[REFERENCE].settle(cycle, ref_written);
      start_after_reset = 0;
      cycle = rst ? 0 : cycle + 1;

      // Report progress and finish when every stream is drained
      if (total_cycles % 5000 == 0) begin
        $display("cycle %0d: records %0d/%0d/%0d out, resets %0d, errors %0d", total_cycles,
                 model[ORDER].outputs, model[EXECUTION].outputs, model[REFERENCE].outputs, resets,
                 errors);
      end
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (dr1_open[stream] && model[stream].completions.size() >= 3) begin
          check_dr1(stream);
          dr1_open[stream] = 0;
        end
      end
      if (generated[ORDER] >= records_per_stream && generated[EXECUTION] >= records_per_stream &&
          generated[REFERENCE] >= records_per_stream && pending[ORDER].size() == 0 &&
          pending[EXECUTION].size() == 0 && pending[REFERENCE].size() == 0 &&
          s_tvalid == '0 && expected[ORDER].size() == 0 && expected[EXECUTION].size() == 0 &&
          expected[REFERENCE].size() == 0 && !rst) begin
        break;
      end
    end

    // Summarize
    for (int stream = 0; stream < STREAMS; stream++) begin
      $display("stream %0d: %0d records framed, %0d beats held for a waiting command", stream,
               model[stream].outputs, last_holds[stream]);
      if (percent_last_hold != 0 && stream != REFERENCE && last_holds[stream] == 0) begin
        $display("ERROR stream %0d: no beat was held for a waiting command", stream);
        errors++;
      end
      foreach (model[stream].reasons[reason]) begin
        $display("  reason %0d: %0d", reason, model[stream].reasons[reason]);
      end
      if (model[stream].outputs < records_per_stream / 4) begin
        $display("ERROR stream %0d: only %0d records framed", stream, model[stream].outputs);
        errors++;
      end
    end
    $display("resets in mid-traffic %0d, beats taken in the first cycle after reset %0d", resets,
             first_cycle_beats);
    if (first_cycle_beats == 0 || (percent_reset != 0 && resets == 0)) begin
      $display("ERROR reset cases not reached");
      errors++;
    end
    if (errors != 0) begin
      $display("ERROR %s failed with %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
