// Versioned limit tables, instruments and reference prices

class szp_limit_version;
  u64_t tag;
  logic [LIMIT_ENTRY_W-1:0] value;

  function new(u64_t tag, logic [LIMIT_ENTRY_W-1:0] value);
    this.tag   = tag;
    this.value = value;
  endfunction
endclass

class szp_limit_table;
  szp_limit_version versions[int][$];

  function void clear();
    versions.delete();
  endfunction

  // Replace a version with the same tag, otherwise add one
  function void stage(int index, u64_t tag, logic [LIMIT_ENTRY_W-1:0] value);
    szp_limit_version version = new(tag, value);
    if (versions.exists(index)) begin
      foreach (versions[index][position]) begin
        if (versions[index][position].tag == tag) begin
          versions[index][position] = version;
          return;
        end
      end
    end
    versions[index].push_back(version);
  endfunction

  // Select the newest version that applies to the epoch
  function bit lookup(int index, u64_t epoch, output logic [LIMIT_ENTRY_W-1:0] value);
    bit   found = 0;
    u64_t best = 0;
    value = '0;
    if (!versions.exists(index)) return 0;
    foreach (versions[index][position]) begin
      if (versions[index][position].tag <= epoch && (!found || versions[index][position].tag >= best)) begin
        found = 1;
        best  = versions[index][position].tag;
        value = versions[index][position].value;
      end
    end
    return found;
  endfunction
endclass

// Instrument insert or delete with the window in which it lands
class szp_instrument_event;
  bit insert;
  int index;
  longint from_cycle;
  longint to_cycle;
endclass

class szp_instrument_map;
  szp_instrument_event events[u64_t][$];
  int present[u64_t];

  function void clear();
    events.delete();
    present.delete();
  endfunction

  function void record(u64_t id, bit insert, int index, longint from_cycle, longint to_cycle);
    szp_instrument_event item = start(id, insert, index, from_cycle);
    finish(id, item, 1, to_cycle);
  endfunction

  // A command in flight may land in any cycle until its status is read, so orders decided before
  // then may see either table
  function szp_instrument_event start(u64_t id, bit insert, int index, longint from_cycle);
    szp_instrument_event item = new();
    item.insert = insert;
    item.index = index;
    item.from_cycle = from_cycle;
    item.to_cycle = longint'(1) << 62;
    events[id].push_back(item);
    return item;
  endfunction

  // Close the window of a command, or drop it when the command changed nothing
  function void finish(u64_t id, szp_instrument_event item, bit changed, longint to_cycle);
    if (!changed) begin
      int position[$] = events[id].find_first_index(x) with (x == item);
      if (position.size() != 0) events[id].delete(position[0]);
      return;
    end
    item.to_cycle = to_cycle;
    if (item.insert) present[id] = item.index;
    else present.delete(id);
  endfunction

  // Every index an order in this slot may see, -1 for absent
  function void candidates(u64_t id, longint slot, ref int options[$]);
    int states[$];
    int next  [$];
    options.delete();
    states.push_back(-1);
    if (events.exists(id)) begin
      foreach (events[id][position]) begin
        szp_instrument_event item = events[id][position];
        if (item.from_cycle > slot) break;
        next.delete();
        foreach (states[k]) begin
          int applied = item.insert ? (states[k] < 0 ? item.index : states[k]) : -1;
          if (item.to_cycle >= slot) next.push_back(states[k]);
          next.push_back(applied);
        end
        states.delete();
        foreach (next[k]) begin
          int seen[$] = states.find_first_index(x) with (x == next[k]);
          if (seen.size() == 0) states.push_back(next[k]);
        end
      end
    end
    options = states;
  endfunction
endclass

class szp_reference_update;
  longint done_cycle;
  longint latest_write;
  longint visible_cycle;
  bit clear;
  logic [PRICE_W-1:0] price;
endclass

// One possible reference state of an instrument
class szp_reference_state;
  bit valid;
  logic [PRICE_W-1:0] price;
  longint done_cycle;
endclass

class szp_reference_table;
  // Latest table write after T_ref, the delay that each update waiting ahead adds, and the cycles
  // around T_ref from which an order sees the new price for certain
  localparam longint WRITE_WITHIN = 10;
  localparam longint DELAY_PER_WAITING = 9;
  localparam longint SEEN_FROM = 7;
  localparam longint SEEN_BEFORE = 5;

  // Updates that can hold s_ref
  localparam int HOLD_WAITING = 2;

  szp_reference_update updates[int][$];
  szp_reference_update recent[$];

  function void clear();
    updates.delete();
    recent.delete();
  endfunction

  // Updates that may still wait for their table write in a cycle. Each waits from T_ref+1 up to
  // and including its write, taken at its latest.
  function int waiting_at(longint cycle);
    int count = 0;
    foreach (recent[k]) if (recent[k].done_cycle < cycle && cycle <= recent[k].latest_write) count++;
    return count;
  endfunction

  // Completion cycle of the latest update, -1 before the first
  function longint latest_done();
    return recent.size() == 0 ? -1 : recent[$].done_cycle;
  endfunction

  // Every update already waiting delays this one by up to 9 cycles. An update completes only in
  // a cycle with tready high, in which the hold rule lets at most one other update wait, so k is
  // capped there however loose the latest writes are.
  function void record(int index, bit clear, logic [PRICE_W-1:0] price, longint done_cycle);
    szp_reference_update item = new();
    int waiting = waiting_at(done_cycle);
    if (waiting > HOLD_WAITING - 1) waiting = HOLD_WAITING - 1;
    recent = recent.find(x) with (x.latest_write >= done_cycle);
    item.clear = clear;
    item.price = price;
    item.done_cycle = done_cycle;
    item.latest_write = done_cycle + WRITE_WITHIN + DELAY_PER_WAITING * waiting;
    item.visible_cycle = done_cycle + SEEN_FROM + DELAY_PER_WAITING * waiting;
    recent.push_back(item);
    updates[index].push_back(item);
  endfunction

  // An order completing at or before T_ref-5 sees the old price, at or after the visible cycle the new one
  function void candidates(int index, longint order_done, ref szp_reference_state options[$]);
    szp_reference_state state = new();
    options.delete();
    state.valid = 0;
    if (updates.exists(index)) begin
      foreach (updates[index][position]) begin
        szp_reference_update item = updates[index][position];
        szp_reference_state  next;
        if (order_done <= item.done_cycle - SEEN_BEFORE) break;
        if (order_done < item.visible_cycle) options.push_back(state);
        next = new();
        next.valid = !item.clear;
        next.price = item.price;
        next.done_cycle = item.done_cycle;
        state = next;
      end
    end
    options.push_back(state);
  endfunction
endclass

// Account limits entry, laid out as the interface specification gives it
class szp_account_entry;
  logic [NOTIONAL_W-1:0] open_buy;
  logic [NOTIONAL_W-1:0] open_sell;
  logic [NOTIONAL_W-1:0] net_long;
  logic [NOTIONAL_W-1:0] net_short;
  logic [NOTIONAL_W-1:0] gross;
  bit enabled;

  function logic [LIMIT_ENTRY_W-1:0] pack();
    logic [LIMIT_ENTRY_W-1:0] bits = '0;
    bits[95:0] = open_buy;
    bits[191:96] = open_sell;
    bits[287:192] = net_long;
    bits[383:288] = net_short;
    bits[479:384] = gross;
    bits[480] = enabled;
    return bits;
  endfunction

  function void unpack(logic [LIMIT_ENTRY_W-1:0] bits);
    open_buy = bits[95:0];
    open_sell = bits[191:96];
    net_long = bits[287:192];
    net_short = bits[383:288];
    gross = bits[479:384];
    enabled = bits[480];
  endfunction
endclass

// Instrument limits entry
class szp_instrument_entry;
  logic [63:0] tick_inverse;
  logic [63:0] tick_bound;
  logic [QTY_W-1:0] max_quantity;
  logic [NOTIONAL_W-1:0] max_notional;
  logic [POSITION_W-1:0] max_long;
  logic [POSITION_W-1:0] max_short;
  logic [15:0] collar_bps;
  logic [5:0] tick_shift;
  bit restricted;
  bit halted;
  bit needs_reference;
  logic [63:0] tick_odd;

  function logic [LIMIT_ENTRY_W-1:0] pack();
    logic [LIMIT_ENTRY_W-1:0] bits = '0;
    bits[63:0] = tick_inverse;
    bits[127:64] = tick_bound;
    bits[159:128] = max_quantity;
    bits[255:160] = max_notional;
    bits[319:256] = max_long;
    bits[383:320] = max_short;
    bits[399:384] = collar_bps;
    bits[405:400] = tick_shift;
    bits[406] = restricted;
    bits[407] = halted;
    bits[408] = needs_reference;
    bits[511:448] = tick_odd;
    return bits;
  endfunction

  function void unpack(logic [LIMIT_ENTRY_W-1:0] bits);
    tick_inverse = bits[63:0];
    tick_bound = bits[127:64];
    max_quantity = bits[159:128];
    max_notional = bits[255:160];
    max_long = bits[319:256];
    max_short = bits[383:320];
    collar_bps = bits[399:384];
    tick_shift = bits[405:400];
    restricted = bits[406];
    halted = bits[407];
    needs_reference = bits[408];
    tick_odd = bits[511:448];
  endfunction

  // Derive the constants software writes for a tick of odd times a power of two
  function void set_tick(logic [63:0] odd, int shift);
    logic [127:0] product;
    logic [ 63:0] inverse = 64'd1;
    tick_odd   = odd;
    tick_shift = shift[5:0];
    if (odd == 0) begin
      tick_inverse = 0;
      tick_bound   = 0;
      return;
    end

    // Newton steps double the correct low bits of the inverse each time
    inverse = odd;
    for (int step = 0; step < 6; step++) inverse = inverse * (64'd2 - odd * inverse);
    tick_inverse = inverse;
    tick_bound = 64'hFFFF_FFFF_FFFF_FFFF / odd;
    product = 128'(odd) * 128'(tick_inverse);
    if (product[63:0] != 64'd1) $display("ERROR model: tick inverse of %0d is wrong", odd);
  endfunction
endclass
