// Exposure unit types and split arithmetic

package szp_exposure_pkg;
  import szp_pkg::*;

  // Ledger widths
  localparam int unsigned LEDGER_NOTIONAL_W = 104;
  localparam int unsigned LEDGER_QTY_W = 66;
  localparam int unsigned NOTIONAL_LOW_W = LEDGER_NOTIONAL_W / 2;
  localparam int unsigned QTY_LOW_W = LEDGER_QTY_W / 2;
  localparam int unsigned GUARD_W = 6;
  localparam int unsigned WINDOW = STAGE_LEDGER;

  typedef logic [LEDGER_NOTIONAL_W-1:0] notional_t;
  typedef logic [LEDGER_QTY_W-1:0] qty_t;

  // Account ledger halves
  typedef struct packed {
    notional_t reserved_buy;
    notional_t reserved_sell;
  } account_order_t;

  typedef struct packed {
    notional_t released_buy;
    notional_t released_sell;
    notional_t net;
    notional_t gross;
  } account_exec_t;

  // Positions ledger halves
  typedef struct packed {
    qty_t reserved_buy;
    qty_t reserved_sell;
  } position_order_t;

  typedef struct packed {
    qty_t released_buy;
    qty_t released_sell;
    qty_t position;
    notional_t net;
  } position_exec_t;

  // Rows as stored, each positions half with its tag bit
  typedef struct packed {
    logic tag;
    position_order_t value;
  } position_order_row_t;

  typedef struct packed {
    logic tag;
    position_exec_t value;
  } position_exec_row_t;

  // What a lane knows of its rows; known flags only matter before the RAM data merges
  typedef struct packed {
    logic account_order_known;
    account_order_t account_order;
    logic account_exec_known;
    account_exec_t account_exec;
    logic exists_known;
    logic exists;
    logic position_order_known;
    logic order_valid;
    position_order_t position_order;
    logic position_exec_known;
    position_exec_t position_exec;
  } view_t;

  // Positions key tracking before the RAM read
  typedef struct packed {
    logic seen;
    logic exists;
    logic [AI_INDEX_W-1:0] index;
  } locate_t;

  // Matches of one lane against the lanes of the slots ahead
  typedef struct packed {
    logic [WINDOW:1] exec_account;
    logic [WINDOW:1] exec_pair;
    logic [WINDOW:1] order_account;
    logic [WINDOW:1] order_pair;
  } match_t;

  // Capture selects of one lane in one cycle
  typedef struct packed {
    logic exec_account;
    logic exec_pair;
    logic order_account;
    logic order_pair;
  } capture_t;

  // Ledger change made by the slot at L, seen by every record behind it
  typedef struct packed {
    logic exec_account;
    account_exec_t account_exec;
    logic exec_position;
    logic exec_free;
    logic [AI_INDEX_W-1:0] exec_index;
    position_exec_t position_exec;
    logic order_account_pending;
    logic order_account;
    account_order_t account_order;
    logic order_position_pending;
    logic order_position;
    logic [AI_INDEX_W-1:0] order_index;
    position_order_t position_order;
  } ledger_event_t;

  // Deltas of one slot, known from stage 8
  typedef struct packed {
    logic order_on;
    logic order_sell;
    notional_t reserve;
    qty_t reserve_qty;
    logic exec_on;
    logic release_sell;
    notional_t release_notional;
    qty_t release_qty;
    logic [1:0] release_alt_on;
    notional_t release_notional_alt;
    qty_t release_qty_alt;
    logic fill_on;
    logic fill_sell;
    notional_t fill;
    qty_t fill_qty;
  } slot_delta_t;

  // A signed addend held as bits plus a carry, so that a negation needs no carry chain
  typedef struct packed {
    notional_t bits;
    logic carry;
  } noperand_t;

  // Account limits as the exposure checks use them
  typedef struct packed {
    logic enabled;
    notional_t open_buy;
    notional_t open_sell;
    notional_t net_long;
    notional_t net_short;
    notional_t gross;
  } limits_t;

  // Sums split into a low half with guard bits and a high half without carry-in
  typedef struct packed {
    logic signed [NOTIONAL_LOW_W+GUARD_W-1:0] low;
    logic [LEDGER_NOTIONAL_W-NOTIONAL_LOW_W-1:0] high;
  } nsplit_t;

  typedef struct packed {
    logic signed [QTY_LOW_W+GUARD_W-1:0] low;
    logic [LEDGER_QTY_W-QTY_LOW_W-1:0]   high;
  } qsplit_t;

  localparam nsplit_t NZERO = '0;
  localparam qsplit_t QZERO = '0;

  // Notional split terms
  function automatic nsplit_t nterm(input notional_t value);
    nterm.low  = $signed({{GUARD_W{1'b0}}, value[NOTIONAL_LOW_W-1:0]});
    nterm.high = value[LEDGER_NOTIONAL_W-1:NOTIONAL_LOW_W];
  endfunction

  function automatic nsplit_t nadd(input nsplit_t a, input nsplit_t b);
    nadd.low  = a.low + b.low;
    nadd.high = a.high + b.high;
  endfunction

  function automatic nsplit_t nsub(input nsplit_t a, input nsplit_t b);
    nsub.low  = a.low - b.low;
    nsub.high = a.high - b.high;
  endfunction

  function automatic nsplit_t nplus(input nsplit_t a, input logic on, input notional_t value);
    nplus = on ? nadd(a, nterm(value)) : a;
  endfunction

  function automatic nsplit_t nminus(input nsplit_t a, input logic on, input notional_t value);
    nminus = on ? nsub(a, nterm(value)) : a;
  endfunction

  // Add a signed amount given as magnitude and sign
  function automatic nsplit_t nsigned(input nsplit_t a, input logic on, input logic negative,
                                      input notional_t amount);
    nsigned = on ? (negative ? nsub(a, nterm(amount)) : nadd(a, nterm(amount))) : a;
  endfunction

  function automatic nsplit_t noperand(input nsplit_t a, input logic on, input noperand_t operand);
    nsplit_t term;
    term = nterm(operand.bits);
    term.low = term.low + $signed({{(NOTIONAL_LOW_W + GUARD_W - 1) {1'b0}}, operand.carry});
    noperand = on ? nadd(a, term) : a;
  endfunction

  function automatic notional_t nresolve(input nsplit_t sum);
    logic [LEDGER_NOTIONAL_W-NOTIONAL_LOW_W-1:0] high;
    high = sum.high + {{(LEDGER_NOTIONAL_W - NOTIONAL_LOW_W - GUARD_W) {sum.low[NOTIONAL_LOW_W+GUARD_W-1]}},
                       sum.low[NOTIONAL_LOW_W+GUARD_W-1:NOTIONAL_LOW_W]};
    nresolve = {high, sum.low[NOTIONAL_LOW_W-1:0]};
  endfunction

  // Quantity split terms
  function automatic qsplit_t qterm(input qty_t value);
    qterm.low  = $signed({{GUARD_W{1'b0}}, value[QTY_LOW_W-1:0]});
    qterm.high = value[LEDGER_QTY_W-1:QTY_LOW_W];
  endfunction

  function automatic qsplit_t qadd(input qsplit_t a, input qsplit_t b);
    qadd.low  = a.low + b.low;
    qadd.high = a.high + b.high;
  endfunction

  function automatic qsplit_t qsub(input qsplit_t a, input qsplit_t b);
    qsub.low  = a.low - b.low;
    qsub.high = a.high - b.high;
  endfunction

  function automatic qsplit_t qplus(input qsplit_t a, input logic on, input qty_t value);
    qplus = on ? qadd(a, qterm(value)) : a;
  endfunction

  function automatic qsplit_t qminus(input qsplit_t a, input logic on, input qty_t value);
    qminus = on ? qsub(a, qterm(value)) : a;
  endfunction

  function automatic qsplit_t qsigned(input qsplit_t a, input logic on, input logic negative,
                                      input qty_t amount);
    qsigned = on ? (negative ? qsub(a, qterm(amount)) : qadd(a, qterm(amount))) : a;
  endfunction

  function automatic qty_t qresolve(input qsplit_t sum);
    logic [LEDGER_QTY_W-QTY_LOW_W-1:0] high;
    high = sum.high + {{(LEDGER_QTY_W - QTY_LOW_W - GUARD_W) {sum.low[QTY_LOW_W+GUARD_W-1]}},
                       sum.low[QTY_LOW_W+GUARD_W-1:QTY_LOW_W]};
    qresolve = {high, sum.low[QTY_LOW_W-1:0]};
  endfunction

  // Operand forms of plus and minus a magnitude
  function automatic noperand_t abs_operand(input notional_t value);
    abs_operand.bits  = value[LEDGER_NOTIONAL_W-1] ? ~value : value;
    abs_operand.carry = value[LEDGER_NOTIONAL_W-1];
  endfunction

  function automatic noperand_t negative_abs_operand(input notional_t value);
    negative_abs_operand.bits  = value[LEDGER_NOTIONAL_W-1] ? value : ~value;
    negative_abs_operand.carry = ~value[LEDGER_NOTIONAL_W-1];
  endfunction

  // Carry-save step and a zero test of a two-vector sum without carry propagation
  function automatic logic [2*LEDGER_QTY_W-1:0] compress(input qty_t a, input qty_t b,
                                                         input qty_t c);
    qty_t sum;
    qty_t carry;
    sum = a ^ b ^ c;
    carry = {
      (a[LEDGER_QTY_W-2:0] & b[LEDGER_QTY_W-2:0]) | (a[LEDGER_QTY_W-2:0] & c[LEDGER_QTY_W-2:0])
             | (b[LEDGER_QTY_W-2:0] & c[LEDGER_QTY_W-2:0]),
      1'b0
    };
    compress = {sum, carry};
  endfunction

  function automatic logic pair_is_zero(input qty_t a, input qty_t b);
    qty_t toggle;
    logic [LEDGER_QTY_W-2:0] generate_or;
    toggle = a ^ b;
    generate_or = a[LEDGER_QTY_W-2:0] | b[LEDGER_QTY_W-2:0];
    pair_is_zero = (toggle == {generate_or, 1'b0});
  endfunction

  // Zero test of up to six signed quantity terms, each given as value and sign
  function automatic logic sum_is_zero(input qty_t value[6], input logic [5:0] negative);
    qty_t term[6];
    qty_t correction;
    logic [2*LEDGER_QTY_W-1:0] level_a;
    logic [2*LEDGER_QTY_W-1:0] level_b;
    logic [2*LEDGER_QTY_W-1:0] level_c;
    logic [2*LEDGER_QTY_W-1:0] level_d;
    correction = '0;
    for (int i = 0; i < 6; i++) begin
      term[i] = negative[i] ? ~value[i] : value[i];
      correction = correction + qty_t'(negative[i]);
    end
    level_a = compress(term[0], term[1], term[2]);
    level_b = compress(term[3], term[4], term[5]);
    level_c = compress(
        level_a[2*LEDGER_QTY_W-1:LEDGER_QTY_W],
        level_a[LEDGER_QTY_W-1:0],
        level_b[2*LEDGER_QTY_W-1:LEDGER_QTY_W]
    );
    level_d = compress(level_c[2*LEDGER_QTY_W-1:LEDGER_QTY_W], level_c[LEDGER_QTY_W-1:0],
                       level_b[LEDGER_QTY_W-1:0]);
    level_d =
        compress(level_d[2*LEDGER_QTY_W-1:LEDGER_QTY_W], level_d[LEDGER_QTY_W-1:0], correction);
    sum_is_zero = pair_is_zero(level_d[2*LEDGER_QTY_W-1:LEDGER_QTY_W], level_d[LEDGER_QTY_W-1:0]);
  endfunction

  // Release of a report when the replace it depends on is accepted or not
  // verilator lint_off UNUSEDSIGNAL
  function automatic notional_t nrelease(input slot_delta_t delta, input logic accepted);
    nrelease = accepted ? delta.release_notional_alt : delta.release_notional;
  endfunction

  function automatic qty_t qrelease(input slot_delta_t delta, input logic accepted);
    qrelease = accepted ? delta.release_qty_alt : delta.release_qty;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Widen a stored quantity or notional
  function automatic qty_t qwiden(input logic [POSITION_W-1:0] value);
    qwiden = {{(LEDGER_QTY_W - POSITION_W) {1'b0}}, value};
  endfunction

  function automatic notional_t nwiden(input logic [NOTIONAL_W-1:0] value);
    nwiden = {{(LEDGER_NOTIONAL_W - NOTIONAL_W) {1'b0}}, value};
  endfunction

  // Sign and strict positivity of a resolved sum
  function automatic logic npositive(input notional_t value);
    npositive = !value[LEDGER_NOTIONAL_W-1] && (value != '0);
  endfunction

  function automatic logic qpositive(input qty_t value);
    qpositive = !value[LEDGER_QTY_W-1] && (value != '0);
  endfunction

endpackage
