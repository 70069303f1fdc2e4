// Slot issue bench for one session count

module tb_szp_issue_bench
  import szp_pkg::*;
#(
    parameter int NUM_SESSIONS = 4
) (
    input  logic clk,
    input  logic rst,
    input  int   percent_record,
    input  int   percent_readback,
    input  int   percent_cancel,
    input  int   percent_ahead,
    input  int   percent_command,
    input  int   records_wanted,
    output int   errors,
    output int   records,
    output int   shared_slots,
    output int   waited,
    output int   readbacks,
    output int   cancels,
    output int   first_cycle,
    output int   readback_holds,
    output int   command_holds,
    output int   readbacks_first,
    output int   longest_readback,
    output int   longest_command,
    output bit   done
);

  localparam int LANES = 2;

  typedef struct {
    logic [RECORD_W-1:0] rec;
    reason_e             reason;
    logic [STAMP_W-1:0]  launch;
    logic [EPOCH_W-1:0]  epoch;
  } item_t;

  logic    [LANES-1:0][NUM_SESSIONS-1:0]               in_valid;
  logic    [LANES-1:0][NUM_SESSIONS-1:0][RECORD_W-1:0] in_rec;
  reason_e [LANES-1:0][NUM_SESSIONS-1:0]               in_reason;
  logic    [LANES-1:0][NUM_SESSIONS-1:0][ STAMP_W-1:0] in_launch;
  logic    [LANES-1:0][NUM_SESSIONS-1:0][ EPOCH_W-1:0] in_epoch;
  logic    [LANES-1:0][NUM_SESSIONS-1:0]               in_ahead;
  logic    [LANES-1:0][NUM_SESSIONS-1:0]               out_hold;

  szp_rec_if ord_rec[NUM_SESSIONS] (.clk(clk));
  szp_rec_if exe_rec[NUM_SESSIONS] (.clk(clk));
  szp_readback_if readback (.clk(clk));
  szp_slot_if slot (.clk(clk));
  szp_gate_cancel_if #(.NUM_SESSIONS(NUM_SESSIONS)) gate_cancel (.clk(clk));

  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_drive
    assign ord_rec[session].valid  = in_valid[0][session];
    assign ord_rec[session].rec    = in_rec[0][session];
    assign ord_rec[session].reason = in_reason[0][session];
    assign ord_rec[session].launch = in_launch[0][session];
    assign ord_rec[session].epoch  = in_epoch[0][session];
    assign ord_rec[session].ahead  = in_ahead[0][session];
    assign exe_rec[session].valid  = in_valid[1][session];
    assign exe_rec[session].rec    = in_rec[1][session];
    assign exe_rec[session].reason = in_reason[1][session];
    assign exe_rec[session].launch = in_launch[1][session];
    assign exe_rec[session].epoch  = in_epoch[1][session];
    assign exe_rec[session].ahead  = in_ahead[1][session];
    assign out_hold[0][session]    = ord_rec[session].last_beat_hold;
    assign out_hold[1][session]    = exe_rec[session].last_beat_hold;
  end

  szp_issue #(
      .NUM_SESSIONS(NUM_SESSIONS)
  ) u_issue (
      .clk     (clk),
      .rst     (rst),
      .ord_rec (ord_rec),
      .exe_rec (exe_rec),
      .readback   (readback),
      .gate_cancel(gate_cancel),
      .slot       (slot)
  );

  item_t expected[LANES][int];
  int    next_allowed[LANES][NUM_SESSIONS];
  int    cycle;
  bit    taken;
  bit    cancel_taken[NUM_SESSIONS];
  bit    next_shown_free;

  // Waits of the readback and of the instrument command, in cycles, and the hold they raise
  int    readback_run;
  int    readback_age;
  int    command_run;
  int    command_pause;
  bit    command_granted;
  bit    command_taken;
  bit    readback_hold;
  bit    hold;
  bit    hold_before;

  localparam int HOLD_WAIT = 32;

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  function automatic reason_e any_reason();
    return (chance(70) != 0) ? REASON_NONE : reason_e'($urandom_range(6, 1));
  endfunction

  initial begin
    errors = 0;
    records = 0;
    shared_slots = 0;
    waited = 0;
    readbacks = 0;
    cancels = 0;
    gate_cancel.offer_valid = '0;
    done = 0;
    cycle = 0;
    taken = 0;
    first_cycle = 0;
    in_valid = '0;
    in_ahead = '0;
    next_shown_free = 0;
    readback_holds = 0;
    command_holds = 0;
    readbacks_first = 0;
    longest_readback = 0;
    longest_command = 0;
    readback_run = 0;
    readback_age = 0;
    command_run = 0;
    command_pause = 0;
    command_granted = 0;
    command_taken = 0;
    readback_hold = 0;
    hold = 0;
    hold_before = 0;
    slot.command_waiting = 1'b0;
    readback.req_valid = 1'b0;
    readback.req_table = '0;
    readback.req_index = '0;
    readback.req_key = '0;
    foreach (next_allowed[lane, session]) next_allowed[lane][session] = 0;
    foreach (cancel_taken[session]) cancel_taken[session] = 0;

    forever begin
      @(negedge clk);

      // Drive framer outputs, at most one record per lane every 6 cycles. A framer completes
      // no record in a cycle of the last-beat hold, so none comes out in the next one.
      for (int lane = 0; lane < LANES; lane++) begin
        for (int session = 0; session < NUM_SESSIONS; session++) begin
          in_valid[lane][session] = 1'b0;
          if (!rst && !hold_before && records < records_wanted
              && cycle >= next_allowed[lane][session] && chance(
                  percent_record
              ) != 0) begin
            in_valid[lane][session] = 1'b1;
            for (int word = 0; word < RECORD_W / 32; word++) begin
              in_rec[lane][session][32*word+:32] = $urandom();
            end
            in_reason[lane][session] = any_reason();
            in_launch[lane][session] = STAMP_W'($urandom());
            in_epoch[lane][session] = {$urandom(), $urandom()};
            next_allowed[lane][session] = cycle + RECORD_SPACING +
                ((chance(50) != 0) ? 0 : $urandom_range(8));
          end
        end
      end

      // Show records at their last beat, which may come or not, when readbacks run
      for (int lane = 0; lane < LANES; lane++) begin
        for (int session = 0; session < NUM_SESSIONS; session++) begin
          in_ahead[lane][session] = !rst && (percent_readback != 0 || percent_command != 0)
              && chance(percent_ahead) != 0;
        end
      end

      // Drive readback requests, held until taken
      if (taken || rst) readback.req_valid = 1'b0;
      if (!readback.req_valid && !rst && chance(percent_readback) != 0) begin
        readback.req_valid = 1'b1;
        readback.req_table = 2'($urandom());
        readback.req_index = $urandom();
        readback.req_key   = $urandom();
      end
      taken = 0;

      // Offer gate cancels, each held until the issue takes it
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        if (rst || cancel_taken[session]) gate_cancel.offer_valid[session] = 1'b0;
        cancel_taken[session] = 0;
        if (!gate_cancel.offer_valid[session] && !rst && chance(percent_cancel) != 0) begin
          gate_cancel.offer_valid[session] = 1'b1;
          gate_cancel.offer_handle[session] = HANDLE_W'($urandom());
          gate_cancel.offer_generation[session] = GEN_W'($urandom());
          gate_cancel.offer_account[session] = ACCOUNT_FIELD_W'($urandom());
        end
      end

      // Start an instrument command, which pauses for up to 4 cycles before it asks for the port
      if (rst || command_taken) begin
        slot.command_waiting = 1'b0;
        command_pause = 0;
        command_granted = 0;
        command_taken = 0;
      end else if (!slot.command_waiting && chance(percent_command) != 0) begin
        slot.command_waiting = 1'b1;
        command_pause = $urandom_range(4, 1);
      end

      #1;
      if (rst) begin
        expected[0].delete();
        expected[1].delete();
        foreach (next_allowed[lane, session]) next_allowed[lane][session] = 0;
        cycle = 0;
        next_shown_free = 0;
        readback_run = 0;
        readback_age = 0;
        command_run = 0;
        readback_hold = 0;
        hold = 0;
        hold_before = 0;
        continue;
      end

      // Check the hold sent to every framer
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        if (out_hold[0][session] !== hold || out_hold[1][session] !== hold) begin
          $display("ERROR N=%0d cycle %0d: last-beat hold of session %0d is %b%b, model %b",
                   NUM_SESSIONS, cycle, session, out_hold[0][session], out_hold[1][session], hold);
          errors++;
        end
      end

      // Place each new record in the model's slot
      for (int lane = 0; lane < LANES; lane++) begin
        for (int session = 0; session < NUM_SESSIONS; session++) begin
          if (in_valid[lane][session]) begin
            automatic int slot_cycle = cycle;
            automatic item_t item;
            while (slot_cycle % NUM_SESSIONS != session) slot_cycle++;
            if (expected[lane].exists(slot_cycle)) begin
              $display("ERROR N=%0d: model slot %0d taken twice", NUM_SESSIONS, slot_cycle);
              errors++;
            end
            item.rec = in_rec[lane][session];
            item.reason = in_reason[lane][session];
            item.launch = in_launch[lane][session];
            item.epoch = in_epoch[lane][session];
            expected[lane][slot_cycle] = item;
            records++;
            if (slot_cycle != cycle) waited++;
            if (cycle == 0) first_cycle++;
          end
        end
      end

      // Check the slot against the model
      begin
        automatic bit ord_expected = expected[0].exists(cycle);
        automatic bit exe_expected = expected[1].exists(cycle);
        automatic int slot_session = cycle % NUM_SESSIONS;
        automatic bit order_looks = ord_expected && expected[0][cycle].reason == REASON_NONE;
        automatic bit rb_can_take = readback.req_valid && !ord_expected
            && (readback.req_table != readback.TABLE_POSITION_LEDGER || next_shown_free);
        automatic bit cancel_expected = !ord_expected && gate_cancel.offer_valid[slot_session]
            && !(readback_hold && rb_can_take);
        automatic bit rb_expected = rb_can_take && !cancel_expected;
        automatic logic [NUM_SESSIONS-1:0] take_expected = '0;
        if (cancel_expected) take_expected[slot_session] = 1'b1;
        if (slot.session != SESSION_W'(cycle % NUM_SESSIONS)) begin
          $display("ERROR N=%0d cycle %0d: slot session %0d", NUM_SESSIONS, cycle, slot.session);
          errors++;
        end
        if (slot.ord_valid !== (ord_expected || cancel_expected) ||
            slot.exe_valid !== exe_expected || slot.rb_valid !== rb_expected ||
            readback.req_ready !== rb_expected || gate_cancel.take !== take_expected ||
            slot.slot_valid !== (ord_expected || cancel_expected || exe_expected || rb_expected))
        begin
          $display("ERROR N=%0d cycle %0d: lanes %b%b%b ready %b take %b, model %b%b%b%b",
                   NUM_SESSIONS, cycle, slot.ord_valid, slot.exe_valid, slot.rb_valid,
                   readback.req_ready, gate_cancel.take, ord_expected, cancel_expected,
                   exe_expected, rb_expected);
          errors++;
        end
        if (ord_expected) begin
          automatic item_t item = expected[0][cycle];
          automatic order_rec_t rec = order_rec_t'(item.rec);
          rec.flags = '0;
          if (slot.ord !== rec || slot.ord_reason !== item.reason ||
              slot.ord_launch !== item.launch || slot.ord_epoch !== item.epoch) begin
            $display("ERROR N=%0d cycle %0d: order lane fields differ", NUM_SESSIONS, cycle);
            errors++;
          end
          expected[0].delete(cycle);
        end
        if (exe_expected) begin
          automatic item_t item = expected[1][cycle];
          if (slot.exe !== exec_rec_t'(item.rec) || slot.exe_reason !== item.reason ||
              slot.exe_launch !== item.launch) begin
            $display("ERROR N=%0d cycle %0d: execution lane fields differ", NUM_SESSIONS, cycle);
            errors++;
          end
          expected[1].delete(cycle);
        end
        if (cancel_expected) begin
          automatic order_rec_t rec = '0;
          rec.msg_type = TYPE_CANCEL;
          rec.session = SESSION_FIELD_W'(slot_session);
          rec.handle = gate_cancel.offer_handle[slot_session];
          rec.generation = gate_cancel.offer_generation[slot_session];
          rec.account = gate_cancel.offer_account[slot_session];
          rec.flags[FLAG_GATE_CANCEL] = 1'b1;
          if (slot.ord !== rec || slot.ord_reason !== REASON_NONE) begin
            $display("ERROR N=%0d cycle %0d: gate cancel fields differ", NUM_SESSIONS, cycle);
            errors++;
          end
          cancel_taken[slot_session] = 1;
          cancels++;
        end
        if (ord_expected && exe_expected) shared_slots++;
        if (rb_expected) begin
          if (slot.rb_table !== readback.req_table || slot.rb_index !== readback.req_index ||
              slot.rb_key !== readback.req_key) begin
            $display("ERROR N=%0d cycle %0d: readback fields differ", NUM_SESSIONS, cycle);
            errors++;
          end
          if (cycle == 0) first_cycle++;
          if (readback_hold && gate_cancel.offer_valid[slot_session]) readbacks_first++;
          readbacks++;
          taken = 1;
        end

        // Let the instrument command take the port granted by the preview of the cycle before
        if (slot.command_waiting && command_pause == 0 && command_granted && !order_looks) begin
          if (command_run + 1 > longest_command) longest_command = command_run + 1;
          if (command_run + 1 > HOLD_WAIT + NUM_SESSIONS + 1) begin
            $display("ERROR N=%0d cycle %0d: instrument command took its port after %0d cycles",
                     NUM_SESSIONS, cycle, command_run + 1);
            errors++;
          end
          command_taken = 1;
        end
      end

      if (records >= records_wanted && expected[0].size() == 0 && expected[1].size() == 0) begin
        done = 1;
      end

      // Check the preview, which leaves out a record at its last beat under the hold
      begin
        automatic int next_session = (cycle + 1) % NUM_SESSIONS;
        automatic bit ahead_expected[LANES];
        for (int lane = 0; lane < LANES; lane++) begin
          ahead_expected[lane] = expected[lane].exists(cycle + 1)
              ? expected[lane][cycle + 1].reason == REASON_NONE
              : in_ahead[lane][next_session] && !hold;
        end
        if (slot.ahead_ord_valid !== ahead_expected[0]
            || slot.ahead_exe_valid !== ahead_expected[1]) begin
          $display("ERROR N=%0d cycle %0d: preview %b%b, model %b%b", NUM_SESSIONS, cycle,
                   slot.ahead_ord_valid, slot.ahead_exe_valid, ahead_expected[0],
                   ahead_expected[1]);
          errors++;
        end
        next_shown_free = !(in_ahead[0][next_session] && !hold) && !expected[0].exists(cycle + 1);
        command_granted = slot.command_waiting && command_pause == 0 && !slot.ahead_ord_valid;
      end

      // Count the waits and find the hold of the next cycle
      if (readback.req_valid && !taken) begin
        readback_run++;
      end else begin
        readback_run = 0;
      end
      if (readback.req_valid) readback_age++;
      if (taken) begin
        if (readback_age > longest_readback) longest_readback = readback_age;
        if (readback_age > HOLD_WAIT + NUM_SESSIONS + 1) begin
          $display("ERROR N=%0d cycle %0d: readback took its slot after %0d cycles",
                   NUM_SESSIONS, cycle, readback_age);
          errors++;
        end
        readback_age = 0;
      end
      if (slot.command_waiting) command_run++;
      else command_run = 0;
      if (command_pause > 0) command_pause--;
      hold_before = hold;
      readback_hold = readback_run >= HOLD_WAIT;
      hold = readback_hold || slot.command_waiting && command_run >= HOLD_WAIT;
      if (readback_run == HOLD_WAIT) readback_holds++;
      if (slot.command_waiting && command_run == HOLD_WAIT) command_holds++;
      cycle++;
    end
  end

endmodule
