// Reference ledger model for the exposure unit testbench

package tb_szp_exposure_model_pkg;
  import szp_pkg::*;

  typedef logic signed [159:0] wide_t;

  typedef bit [REASON_W-1:0] reason_t;

  // One slot as the testbench sees it
  typedef struct {
    int id;
    int cycle;
    string tag;
    // Order lane
    bit ord_valid;
    reason_t ord_reason;
    int ord_account;
    int ord_instrument;
    bit risk_check;
    bit sell;
    bit [NOTIONAL_W-1:0] reserve;
    bit [POSITION_W-1:0] reserve_qty;
    reason_t other_reason;
    bit ord_write_valid_junk;
    // Limits the order reads
    bit enabled;
    bit [NOTIONAL_W-1:0] limit_open_buy;
    bit [NOTIONAL_W-1:0] limit_open_sell;
    bit [NOTIONAL_W-1:0] limit_net_long;
    bit [NOTIONAL_W-1:0] limit_net_short;
    bit [NOTIONAL_W-1:0] limit_gross;
    bit [POSITION_W-1:0] max_long;
    bit [POSITION_W-1:0] max_short;
    // Execution lane
    bit exe_valid;
    reason_t exe_reason;
    bit [TYPE_W-1:0] exe_type;
    int exe_account;
    int exe_instrument;
    bit exe_sell;
    bit [QTY_W-1:0] fill_qty;
    bit [PRICE_W-1:0] fill_price;
    bit fixed_release;
    bit apply;
    bit [NOTIONAL_W-1:0] release_amount;
    bit [POSITION_W-1:0] release_qty;
    // Release if the replace one (bit 0) or two (bit 1) slots ahead is accepted
    bit [1:0] release_alt_on;
    bit [NOTIONAL_W-1:0] release_alt_amount;
    bit [POSITION_W-1:0] release_alt_qty;
    // Readback
    bit rb_valid;
    bit [1:0] rb_table;
    bit [31:0] rb_index;
    bit [31:0] rb_key;
    // Lookup answers sampled at the slot
    bit fixed_lookup;
    bit snapshot_lookup;
    bit ord_hit_snapshot;
    int ord_index_snapshot;
    bit exe_hit_snapshot;
    int exe_index_snapshot;
    // Decision
    bit expected_valid;
    reason_t expected[4];
    bit accept;
    reason_t selected;
    int combo;
    // Ledger stage outcome
    bit exe_write_valid;
    int exe_write_index;
    bit ord_write_valid;
    int ord_write_index;
    bit free_valid;
    int free_index;
    bit full;
  } slot_t;

  typedef struct {
    wide_t open_buy;
    wide_t open_sell;
    wide_t net;
    wide_t gross;
  } account_t;

  typedef struct {
    int index;
    wide_t position;
    wide_t open_buy;
    wide_t open_sell;
    wide_t net;
  } pair_t;

  function automatic wide_t wabs(wide_t value);
    return (value < 0) ? -value : value;
  endfunction

  // Ends of the saturating sums
  localparam wide_t NET_HIGH = (wide_t'(1) <<< 103) - 1;
  localparam wide_t NET_LOW = -(wide_t'(1) <<< 103);
  localparam wide_t GROSS_HIGH = (wide_t'(1) <<< 104) - 1;
  localparam wide_t POSITION_HIGH = (wide_t'(1) <<< 63) - 1;
  localparam wide_t POSITION_LOW = -(wide_t'(1) <<< 63);

  // One change to a sum that sticks at its ends
  function automatic wide_t saturate(wide_t value, wide_t change, wide_t low, wide_t high);
    wide_t result;
    if (value == low || value == high) return value;
    result = value + change;
    if (result >= high) return high;
    if (result <= low) return low;
    return result;
  endfunction

  function automatic bit at_end(wide_t value, wide_t low, wide_t high);
    return value == low || value == high;
  endfunction

  function automatic wide_t notional_of(logic [PRICE_W-1:0] price, logic [QTY_W-1:0] qty);
    logic [PRICE_W-1:0] magnitude;
    magnitude = price[PRICE_W-1] ? -price : price;
    return wide_t'({96'd0, magnitude}) * wide_t'({128'd0, qty});
  endfunction

  function automatic longint pair_key(int account, int instrument);
    return (longint'(account) << 32) | longint'(unsigned'(instrument));
  endfunction

  function automatic bit is_fill(logic [TYPE_W-1:0] kind);
    return kind == EXEC_FILL || kind == EXEC_PARTIAL_FILL;
  endfunction

  class ledger_model;
    int num_accounts;
    account_t accounts[int];
    pair_t pairs[longint];
    int free_list[$];
    bit lifo;

    function new(int accounts_in_build);
      num_accounts = accounts_in_build;
    endfunction

    function ledger_model copy();
      ledger_model other;
      other = new(num_accounts);
      other.accounts = accounts;
      other.pairs = pairs;
      // Verdicts need only the head of the free list
      for (int i = 0; i < free_list.size() && i < 16; i++) other.free_list.push_back(free_list[i]);
      other.lifo = lifo;
      return other;
    endfunction

    function account_t account(int number);
      account_t zero;
      zero = '{default: 0};
      return accounts.exists(number) ? accounts[number] : zero;
    endfunction

    function bit exists(int number, int instrument);
      return pairs.exists(pair_key(number, instrument));
    endfunction

    // Execution lane of a slot; returns the write and free it makes
    function void apply_exec(ref slot_t slot);
      longint key;
      wide_t fill;
      wide_t fill_qty;
      wide_t old_net;
      wide_t gross_change;
      account_t acct;
      pair_t entry;
      bit has_entry;
      slot.exe_write_valid = 0;
      slot.free_valid = 0;
      slot.full = 0;
      if (!(slot.exe_valid && slot.exe_reason == REASON_NONE)) return;
      fill = 0;
      fill_qty = 0;
      if (is_fill(slot.exe_type)) begin
        fill = notional_of(slot.fill_price, slot.fill_qty);
        fill_qty = wide_t'({128'd0, slot.fill_qty});
        if (slot.exe_sell) begin
          fill = -fill;
          fill_qty = -fill_qty;
        end
      end
      key = pair_key(slot.exe_account, slot.exe_instrument);
      has_entry = pairs.exists(key);
      if (slot.exe_account < num_accounts) begin
        acct = account(slot.exe_account);
        if (slot.apply) begin
          if (slot.exe_sell) acct.open_sell -= wide_t'({64'd0, slot.release_amount});
          else acct.open_buy -= wide_t'({64'd0, slot.release_amount});
        end
        acct.net = saturate(acct.net, fill, NET_LOW, NET_HIGH);
        accounts[slot.exe_account] = acct;
      end
      if (!has_entry && is_fill(slot.exe_type)) begin
        if (free_list.size() == 0) begin
          slot.full = 1;
          return;
        end
        entry = '{index: free_list.pop_front(), default: 0};
        has_entry = 1;
      end else if (has_entry) begin
        entry = pairs[key];
      end
      if (!has_entry) return;
      slot.exe_write_valid = 1;
      slot.exe_write_index = entry.index;
      old_net = entry.net;
      entry.position = saturate(entry.position, fill_qty, POSITION_LOW, POSITION_HIGH);
      entry.net = saturate(entry.net, fill, NET_LOW, NET_HIGH);
      if (slot.apply) begin
        if (slot.exe_sell) entry.open_sell -= wide_t'({96'd0, slot.release_qty});
        else entry.open_buy -= wide_t'({96'd0, slot.release_qty});
      end

      // The report changes the gross once: by the entry's new size, or by its removal
      gross_change = wabs(entry.net) - wabs(old_net);
      if (entry.position == 0 && entry.open_buy == 0 && entry.open_sell == 0) begin
        gross_change = -wabs(old_net);
      end
      if (slot.exe_account < num_accounts) begin
        acct = account(slot.exe_account);
        acct.gross = saturate(acct.gross, gross_change, -1, GROSS_HIGH);
      end
      if (entry.position == 0 && entry.open_buy == 0 && entry.open_sell == 0) begin
        slot.free_valid = 1;
        slot.free_index = entry.index;
        if (lifo) free_list.push_front(entry.index);
        else free_list.push_back(entry.index);
        pairs.delete(key);
      end else begin
        pairs[key] = entry;
      end
      if (slot.exe_account < num_accounts) accounts[slot.exe_account] = acct;
    endfunction

    // Order lane of a slot once decided
    function void apply_order(ref slot_t slot, input bit accept);
      longint key;
      pair_t entry;
      account_t acct;
      if (!(accept && slot.ord_valid && slot.ord_reason == REASON_NONE && slot.risk_check)) return;
      if (slot.ord_account < num_accounts) begin
        acct = account(slot.ord_account);
        if (slot.sell) acct.open_sell += wide_t'({64'd0, slot.reserve});
        else acct.open_buy += wide_t'({64'd0, slot.reserve});
        accounts[slot.ord_account] = acct;
      end
      key = pair_key(slot.ord_account, slot.ord_instrument);
      if (pairs.exists(key)) begin
        entry = pairs[key];
      end else begin
        entry = '{index: free_list.pop_front(), default: 0};
      end
      if (slot.sell) entry.open_sell += wide_t'({96'd0, slot.reserve_qty});
      else entry.open_buy += wide_t'({96'd0, slot.reserve_qty});
      pairs[key] = entry;
    endfunction

    // Exposure verdict of the order lane against the current state
    function reason_e evaluate(slot_t slot);
      account_t acct;
      pair_t entry;
      wide_t n;
      wide_t d;
      wide_t reach;
      wide_t limit_max;
      bit reducing;
      bit net_end;
      bit position_end;
      if (!(slot.ord_valid && slot.ord_reason == REASON_NONE)) return REASON_NONE;
      if (slot.ord_account >= num_accounts || !slot.enabled) return REASON_UNKNOWN_ACCOUNT;
      if (!slot.risk_check || (slot.reserve == 0 && slot.reserve_qty == 0)) return REASON_NONE;
      acct  = account(slot.ord_account);
      entry = '{default: 0};
      if (pairs.exists(pair_key(slot.ord_account, slot.ord_instrument))) begin
        entry = pairs[pair_key(slot.ord_account, slot.ord_instrument)];
      end
      n = wide_t'({64'd0, slot.reserve});
      d = wide_t'({96'd0, slot.reserve_qty});
      if (slot.sell) begin
        reach = entry.open_sell + d - entry.position;
        limit_max = wide_t'({96'd0, slot.max_short});
      end else begin
        reach = entry.position + entry.open_buy + d;
        limit_max = wide_t'({96'd0, slot.max_long});
      end
      // A sum at an end stands for an unknown amount beyond it
      net_end = at_end(acct.net, NET_LOW, NET_HIGH);
      position_end = at_end(entry.position, POSITION_LOW, POSITION_HIGH);
      reducing = reach <= 0 && !position_end;
      if (!slot.sell) begin
        if (!reducing && acct.open_buy + n > wide_t'({64'd0, slot.limit_open_buy}))
          return REASON_OPEN_BUY_LIMIT;
        if (net_end || acct.net + acct.open_buy + n > wide_t'({64'd0, slot.limit_net_long}))
          return REASON_NET_LONG_LIMIT;
      end else begin
        if (!reducing && acct.open_sell + n > wide_t'({64'd0, slot.limit_open_sell}))
          return REASON_OPEN_SELL_LIMIT;
        if (net_end || acct.open_sell + n - acct.net > wide_t'({64'd0, slot.limit_net_short}))
          return REASON_NET_SHORT_LIMIT;
      end
      if (!reducing && acct.gross + acct.open_buy + acct.open_sell + n > wide_t'({64'd0, slot.limit_gross}))
        return REASON_GROSS_LIMIT;
      if (!reducing && (position_end || reach > limit_max))
        return slot.sell ? REASON_POSITION_SHORT_LIMIT : REASON_POSITION_LONG_LIMIT;
      return REASON_NONE;
    endfunction
  endclass

  // Slot builders for scripted traffic
  class slots;
    // Settle the release once the accepts of the two slots ahead are known
    static function slot_t settle(slot_t s, bit one_accept, bit two_accept);
      if ((s.release_alt_on[0] && one_accept) || (s.release_alt_on[1] && two_accept)) begin
        s.release_amount = s.release_alt_amount;
        s.release_qty = s.release_alt_qty;
      end
      s.release_alt_on = '0;
      return s;
    endfunction

    static function slot_t empty();
      slot_t s;
      s.tag = "";
      s.ord_reason = REASON_NONE;
      s.exe_reason = REASON_NONE;
      s.other_reason = REASON_NONE;
      s.selected = REASON_NONE;
      for (int c = 0; c < 4; c++) s.expected[c] = REASON_NONE;
      return s;
    endfunction

    static function slot_t order_slot(string tag, int account, int instrument, bit sell,
                                      logic [NOTIONAL_W-1:0] reserve, logic [POSITION_W-1:0] qty);
      slot_t s;
      s = empty();
      s.tag = tag;
      s.ord_valid = 1;
      s.ord_account = account;
      s.ord_instrument = instrument;
      s.sell = sell;
      s.risk_check = 1;
      s.reserve = reserve;
      s.reserve_qty = qty;
      return s;
    endfunction

    static function void add_fill(inout slot_t s, input int account, input int instrument,
                                  input bit sell, input int qty, input int price);
      s.exe_valid = 1;
      s.exe_type = EXEC_FILL;
      s.exe_account = account;
      s.exe_instrument = instrument;
      s.exe_sell = sell;
      s.fill_qty = qty;
      s.fill_price = PRICE_W'(price);
      s.fixed_release = 1;
      s.release_amount = '0;
      s.release_qty = '0;
    endfunction

    static function void add_cancel(inout slot_t s, input int account, input int instrument,
                                    input bit sell, input logic [NOTIONAL_W-1:0] release_amount,
                                    input logic [POSITION_W-1:0] release_qty);
      s.exe_valid = 1;
      s.exe_type = EXEC_CANCELLED;
      s.exe_account = account;
      s.exe_instrument = instrument;
      s.exe_sell = sell;
      s.fixed_release = 1;
      s.release_amount = release_amount;
      s.release_qty = release_qty;
    endfunction

    static function slot_t fill_slot(int account, int instrument, bit sell, int qty, int price);
      slot_t s;
      s = empty();
      add_fill(s, account, instrument, sell, qty, price);
      return s;
    endfunction

  endclass

endpackage
