// Readback and instrument command monitor

// One READ_CMD or INSTR_CMD write answered OKAY, and what the polls of its status showed. The
// command ends in the first cycle in which its status reads not busy, which lies after last_busy
// and no later than first_clear.
class szp_tb_command;
  int kind;
  string name;
  longint written;
  longint last_busy;
  longint first_clear;
  bit late;

  function new(int kind, string name, longint written);
    this.kind = kind;
    this.name = name;
    this.written = written;
    last_busy = written;
    first_clear = -1;
  endfunction

  function bit ended();
    return first_clear >= 0;
  endfunction
endclass

// A beat that would complete a record, held while a command may have been in flight
class szp_tb_command_stall;
  string stream;
  longint cycle;
endclass

class szp_tb_command_monitor;
  // Cycles a command waits before the framers may hold a beat that would complete a record, and
  // cycles from its write to the cycle in which its status reads not busy
  localparam longint HOLD_WAIT = 32;
  localparam longint END_BOUND = 128;

  // A status poll that would land within this many cycles before the bound waits for the bound,
  // so that a command still busy there is seen busy there
  localparam longint POLL_ALIGN = 16;

  localparam int READBACK = 0;
  localparam int INSTRUMENT = 1;

  szp_tb_command active[2];
  szp_tb_command history[$];
  szp_tb_command_stall pending[$];

  // Results
  int started[2];
  int finished[2];
  int late_count;
  int unjudged;
  int cut_count;
  longint longest_low[2];
  longint longest_high[2];
  int holds;
  int holds_near_end;

  function new();
    longest_low = '{default: 0};
    longest_high = '{default: 0};
  endfunction

  // The register map ignores address bits 1:0
  static function int command_kind(logic [15:0] address);
    logic [15:0] word = {address[15:2], 2'b00};
    if (word == REG_READ_CMD) return READBACK;
    if (word == REG_INSTR_CMD) return INSTRUMENT;
    return -1;
  endfunction

  static function int status_kind(logic [15:0] address);
    logic [15:0] word = {address[15:2], 2'b00};
    if (word == REG_READ_STATUS) return READBACK;
    if (word == REG_INSTR_STATUS) return INSTRUMENT;
    return -1;
  endfunction

  // A command write answered OKAY. Such a write is refused while a command of its kind is busy,
  // so the previous one has ended by then even if nobody polled it.
  function void written(logic [15:0] address, longint cycle);
    int kind = command_kind(address);
    szp_tb_command command;
    if (kind < 0) return;
    if (active[kind] != null && !active[kind].ended()) close(active[kind], cycle, 0);
    command = new(kind, kind == READBACK ? "READ_CMD" : "INSTR_CMD", cycle);
    active[kind] = command;
    history.push_back(command);
    started[kind]++;
  endfunction

  // The cycle a status poll should land on, or -1 when the poll needs no care
  function longint poll_deadline(logic [15:0] address);
    int kind = status_kind(address);
    if (kind < 0 || active[kind] == null || active[kind].ended()) return -1;
    return active[kind].written + END_BOUND;
  endfunction

  // A status read answered OKAY, with the cycle in which the read was accepted
  function void polled(logic [15:0] address, longint accepted, bit busy);
    int kind = status_kind(address);
    szp_tb_command command;
    if (kind < 0 || active[kind] == null || active[kind].ended()) return;
    command = active[kind];
    if (busy) begin
      if (accepted > command.last_busy) command.last_busy = accepted;
      if (accepted >= command.written + END_BOUND && !command.late) begin
        command.late = 1;
        late_count++;
        szp_tb_log::error($sformatf(
                          "%s written at cycle %0d still reads busy at cycle %0d, %0d cycles after the write (bound %0d)",
                          command.name, command.written, accepted, accepted - command.written,
                          END_BOUND));
      end
      return;
    end
    close(command, accepted, 1);
  endfunction

  function void close(szp_tb_command command, longint clear_cycle, bit seen);
    int kind = command.kind;
    longint bound = command.written + END_BOUND;
    command.first_clear = clear_cycle;
    finished[kind]++;
    if (command.last_busy + 1 - command.written > longest_low[kind])
      longest_low[kind] = command.last_busy + 1 - command.written;
    if (clear_cycle - command.written > longest_high[kind])
      longest_high[kind] = clear_cycle - command.written;
    if (!command.late && command.last_busy < bound && clear_cycle > bound) begin
      unjudged++;
      szp_tb_log::error($sformatf(
                        "%s written at cycle %0d ended between cycles %0d and %0d, %s, so the bound of %0d cycles was not checked",
                        command.name, command.written, command.last_busy + 1, clear_cycle,
                        seen ? "and no poll landed on the bound" : "seen only by the next command write",
                        END_BOUND));
    end
    judge_stalls(0);
  endfunction

  // Whether a held beat that would complete a record can be explained by a command in flight. The
  // command's end is rarely known in the cycle of the beat, so the beat is kept and judged once it
  // is.
  function bit hold_allowed(string stream, longint cycle);
    bit possible = 0;
    foreach (history[k]) begin
      szp_tb_command command = history[k];
      if (command.written + HOLD_WAIT > cycle) continue;
      if (command.ended() && command.first_clear <= cycle) continue;
      possible = 1;
    end
    if (possible) begin
      szp_tb_command_stall stall = new();
      stall.stream = stream;
      stall.cycle = cycle;
      pending.push_back(stall);
      judge_stalls(0);
    end
    return possible;
  endfunction

  // A held beat is legal while some command written at least HOLD_WAIT cycles earlier is surely
  // still busy. Between its last busy poll and its first clear one the end is unknown, and such a
  // beat is counted apart and let pass.
  function void judge_stalls(bit final_pass);
    szp_tb_command_stall kept[$];
    foreach (pending[k]) begin
      szp_tb_command_stall stall = pending[k];
      bit surely = 0;
      bit open = 0;
      bit near_end = 0;
      foreach (history[n]) begin
        szp_tb_command command = history[n];
        if (command.written + HOLD_WAIT > stall.cycle) continue;
        if (stall.cycle <= command.last_busy) surely = 1;
        else if (!command.ended()) open = 1;
        else if (stall.cycle < command.first_clear) near_end = 1;
      end
      if (surely) begin
        holds++;
      end else if (open && !final_pass) begin
        kept.push_back(stall);
      end else if (near_end || open) begin
        holds++;
        holds_near_end++;
      end else begin
        szp_tb_log::error($sformatf(
                          "%s: tready low at cycle %0d on a beat that would complete a record, after every command written %0d or more cycles earlier had ended",
                          stall.stream, stall.cycle, HOLD_WAIT));
      end
    end
    pending = kept;
    if (pending.size() == 0) begin
      szp_tb_command open_commands[$];
      foreach (history[n]) if (!history[n].ended()) open_commands.push_back(history[n]);
      history = open_commands;
    end
  endfunction

  // A reset clears busy, so a command still in flight ends there. Cycle numbers restart after it.
  function void reset();
    foreach (active[kind]) begin
      if (active[kind] != null && !active[kind].ended()) cut_count++;
      active[kind] = null;
    end
    if (pending.size() > 0) judge_stalls(1);
    history.delete();
  endfunction

  // A command whose bound has passed must have been seen to end
  function void finish(longint cycle);
    foreach (active[kind]) begin
      szp_tb_command command = active[kind];
      if (command == null || command.ended() || command.late) continue;
      if (cycle < command.written + END_BOUND) continue;
      unjudged++;
      szp_tb_log::error($sformatf(
                        "%s written at cycle %0d was last seen busy at cycle %0d and never seen to end",
                        command.name, command.written, command.last_busy));
    end
    judge_stalls(1);
    if (started[READBACK] + started[INSTRUMENT] == 0) return;
    $display("register commands: %0d readbacks, the longest ending %0d to %0d cycles after its write, %0d instrument commands, the longest %0d to %0d, bound %0d",
             finished[READBACK], longest_low[READBACK], longest_high[READBACK],
             finished[INSTRUMENT], longest_low[INSTRUMENT], longest_high[INSTRUMENT], END_BOUND);
    $display("register commands: %0d late, %0d not judged, %0d cut by reset, %0d beats held after a command waited %0d cycles (%0d of them within a poll of its end)",
             late_count, unjudged, cut_count, holds, HOLD_WAIT, holds_near_end);
  endfunction
endclass
