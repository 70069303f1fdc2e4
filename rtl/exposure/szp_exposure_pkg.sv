// Exposure unit types and split arithmetic

package szp_exposure_pkg;
  import szp_pkg::*;

  // Ledger widths. The exposure proof narrows the notional ledger through the macro.
`ifdef SZP_LEDGER_NOTIONAL_W
  localparam int unsigned LEDGER_NOTIONAL_W = `SZP_LEDGER_NOTIONAL_W;
`else
  localparam int unsigned LEDGER_NOTIONAL_W = 104;
`endif
  localparam int unsigned LEDGER_QTY_W = 66;
  localparam int unsigned NOTIONAL_LOW_W = LEDGER_NOTIONAL_W / 2;
  localparam int unsigned QTY_LOW_W = LEDGER_QTY_W / 2;
  localparam int unsigned GUARD_W = 6;
  localparam int unsigned WINDOW = STAGE_LEDGER;

  typedef logic [LEDGER_NOTIONAL_W-1:0] notional_t;
  typedef logic [LEDGER_QTY_W-1:0] qty_t;

  // Ends of the saturating sums. NET and the entry net notional are signed, G is unsigned, and
  // P ends where its 64-bit readback field does.
  localparam notional_t NET_MAX = {1'b0, {(LEDGER_NOTIONAL_W - 1) {1'b1}}};
  localparam notional_t NET_MIN = ~NET_MAX;
  localparam notional_t GROSS_MAX = '1;
  localparam qty_t POSITION_MAX = qty_t'({1'b0, {(POSITION_W - 1) {1'b1}}});
  localparam qty_t POSITION_MIN = ~POSITION_MAX;

  // Every fill notional is below 2^FILL_W. The narrow proof ledger assumes its fills below
  // an eighth of its range, which keeps the margins of the end tests. Only the exposure proof
  // harness reads it.
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned FILL_W = (LEDGER_NOTIONAL_W > NOTIONAL_W) ? NOTIONAL_W - 1
      : LEDGER_NOTIONAL_W - 3;
  // verilator lint_on UNUSEDPARAM

  // Whether a sum sits at its upper or lower end
  typedef struct packed {
    logic high;
    logic low;
  } ends_t;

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

  // A term held as bits plus a carry-in, so that a negation needs no carry chain
  typedef struct packed {
    notional_t bits;
    logic carry;
  } noperand_t;

  typedef struct packed {
    qty_t bits;
    logic carry;
  } qoperand_t;

  // Carry-save sums, resolved by one add in the next stage
  typedef struct packed {
    notional_t sum;
    notional_t carry;
  } ncsa_t;

  typedef struct packed {
    qty_t sum;
    qty_t carry;
  } qcsa_t;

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

  // Operands of one carry-save reduction
  localparam int unsigned NOTIONAL_TERMS = 16;
  localparam int unsigned QTY_TERMS = 8;

  // Chunks of a quantity sign test
  localparam int unsigned QTY_CHUNK_W = 11;
  localparam int unsigned QTY_CHUNKS = LEDGER_QTY_W / QTY_CHUNK_W;

  // Limit compares are formed wider than the ledger, so that no sum of their operands wraps.
  // AB and AS stay below 2^104, NET and G stay within their ends, and every delta is below
  // 2^96, which keeps each compare within 2^106 of zero.
  localparam int unsigned COMPARE_CHUNK_W = 12;
  localparam int unsigned COMPARE_W = (LEDGER_NOTIONAL_W + 4 + COMPARE_CHUNK_W - 1)
      / COMPARE_CHUNK_W * COMPARE_CHUNK_W;
  localparam int unsigned COMPARE_CHUNKS = COMPARE_W / COMPARE_CHUNK_W;

  // Top bits of a running total that tell whether a difference of two totals wrapped
  localparam int unsigned WRAP_W = 8;

  typedef logic [COMPARE_W-1:0] wide_t;

  typedef struct packed {
    wide_t bits;
    logic carry;
  } woperand_t;

  typedef struct packed {
    wide_t sum;
    wide_t carry;
  } wcsa_t;

  // Chunk sums of a carry-save value, each taken with a carry-in of zero
  typedef struct packed {
    logic [COMPARE_CHUNKS-1:0] carry_out;
    logic [COMPARE_CHUNKS-1:0] ones;
    logic [COMPARE_CHUNKS-1:0] zero;
    logic top;
    logic top_rest_ones;
  } wflags_t;

  typedef struct packed {
    logic [QTY_CHUNKS-1:0] carry_out;
    logic [QTY_CHUNKS-1:0] ones;
    logic [QTY_CHUNKS-1:0] zero;
    logic top;
    logic top_rest_ones;
  } qflags_t;

  // Notional split terms
  function automatic nsplit_t nterm(input notional_t value);
    nterm.low  = $signed({{GUARD_W{1'b0}}, value[NOTIONAL_LOW_W-1:0]});
    nterm.high = value[LEDGER_NOTIONAL_W-1:NOTIONAL_LOW_W];
  endfunction

  function automatic nsplit_t nsub(input nsplit_t a, input nsplit_t b);
    nsub.low  = a.low - b.low;
    nsub.high = a.high - b.high;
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

  function automatic qsplit_t qsub(input qsplit_t a, input qsplit_t b);
    qsub.low  = a.low - b.low;
    qsub.high = a.high - b.high;
  endfunction

  function automatic qty_t qresolve(input qsplit_t sum);
    logic [LEDGER_QTY_W-QTY_LOW_W-1:0] high;
    high = sum.high + {{(LEDGER_QTY_W - QTY_LOW_W - GUARD_W) {sum.low[QTY_LOW_W+GUARD_W-1]}},
                       sum.low[QTY_LOW_W+GUARD_W-1:QTY_LOW_W]};
    qresolve = {high, sum.low[QTY_LOW_W-1:0]};
  endfunction

  // Operand of an amount that is added, subtracted or left out
  function automatic noperand_t noperand(input logic on, input logic negative,
                                         input notional_t amount);
    noperand.bits  = on ? (negative ? ~amount : amount) : '0;
    noperand.carry = on && negative;
  endfunction

  function automatic qoperand_t qoperand(input logic on, input logic negative, input qty_t amount);
    qoperand.bits  = on ? (negative ? ~amount : amount) : '0;
    qoperand.carry = on && negative;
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

  function automatic noperand_t gate_operand(input logic on, input noperand_t operand);
    gate_operand = on ? operand : '0;
  endfunction

  // One 3:2 compressor level. Bit 0 of its carry is free and takes a carry-in.
  function automatic wcsa_t wcompress(input wide_t a, input wide_t b, input wide_t c,
                                      input logic carry_in);
    logic [COMPARE_W-2:0] majority;
    majority = (a[COMPARE_W-2:0] & b[COMPARE_W-2:0]) | (a[COMPARE_W-2:0] & c[COMPARE_W-2:0])
        | (b[COMPARE_W-2:0] & c[COMPARE_W-2:0]);
    wcompress.sum = a ^ b ^ c;
    wcompress.carry = {majority, carry_in};
  endfunction

  // Ledger sums are the low bits of the wide ones, because no carry runs downward
  function automatic ncsa_t nnarrow(input wcsa_t value);
    nnarrow.sum   = value.sum[LEDGER_NOTIONAL_W-1:0];
    nnarrow.carry = value.carry[LEDGER_NOTIONAL_W-1:0];
  endfunction

  function automatic ncsa_t ncompress(input notional_t a, input notional_t b, input notional_t c,
                                      input logic carry_in);
    ncompress = nnarrow(wcompress(wide_t'(a), wide_t'(b), wide_t'(c), carry_in));
  endfunction

  function automatic qcsa_t qcompress(input qty_t a, input qty_t b, input qty_t c,
                                      input logic carry_in);
    logic [LEDGER_QTY_W-2:0] majority;
    majority = (a[LEDGER_QTY_W-2:0] & b[LEDGER_QTY_W-2:0]) | (a[LEDGER_QTY_W-2:0] & c[LEDGER_QTY_W-2:0])
        | (b[LEDGER_QTY_W-2:0] & c[LEDGER_QTY_W-2:0]);
    qcompress.sum = a ^ b ^ c;
    qcompress.carry = {majority, carry_in};
  endfunction

  // Add one operand to a carry-save sum
  function automatic ncsa_t naccumulate(input ncsa_t value, input noperand_t operand);
    naccumulate = ncompress(value.sum, value.carry, operand.bits, operand.carry);
  endfunction

  function automatic wcsa_t waccumulate(input wcsa_t value, input woperand_t operand);
    waccumulate = wcompress(value.sum, value.carry, operand.bits, operand.carry);
  endfunction

  function automatic qcsa_t qaccumulate(input qcsa_t value, input qoperand_t operand);
    qaccumulate = qcompress(value.sum, value.carry, operand.bits, operand.carry);
  endfunction

  // Operands of a compare. A signed operand, or one below 2^103, is sign-extended from its
  // bits, which also holds for a negated one. An unsigned one up to 2^104 - 1 is widened
  // with zeros, or ones when negated.
  function automatic woperand_t wsigned(input noperand_t operand);
    wsigned.bits  = {{(COMPARE_W - LEDGER_NOTIONAL_W) {operand.bits[LEDGER_NOTIONAL_W-1]}},
                     operand.bits};
    wsigned.carry = operand.carry;
  endfunction

  function automatic woperand_t wunsigned(input logic on, input logic negative,
                                          input notional_t amount);
    wunsigned.bits  = on ? (negative ? ~wide_t'(amount) : wide_t'(amount)) : '0;
    wunsigned.carry = on && negative;
  endfunction

  // The open notional is a reserved total less a released one, both kept modulo 2^104. It stays
  // below 2^104 - 2^96, so the difference wrapped exactly when the top bits of the reserved
  // total are below those of the released one, and the negated released total then gains 2^104.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic open_wrapped(input notional_t reserved, input notional_t released);
    open_wrapped = reserved[LEDGER_NOTIONAL_W-1-:WRAP_W] < released[LEDGER_NOTIONAL_W-1-:WRAP_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic woperand_t wreleased(input notional_t released, input logic wrapped);
    wreleased.bits  = {{(COMPARE_W - LEDGER_NOTIONAL_W) {!wrapped}}, ~released};
    wreleased.carry = 1'b1;
  endfunction

  // Reduce the operands in a queue of 3:2 steps, which gives the depth of a Wallace tree. Two
  // zero rows lead, so that there is one step, and one free carry bit, for every operand.
  function automatic wcsa_t wreduce(input woperand_t operand[NOTIONAL_TERMS]);
    wide_t row[3*NOTIONAL_TERMS+2];
    wcsa_t step;
    row[0] = '0;
    row[1] = '0;
    for (int i = 0; i < NOTIONAL_TERMS; i++) begin
      row[i+2] = operand[i].bits;
    end
    for (int s = 0; s < NOTIONAL_TERMS; s++) begin
      step = wcompress(row[3*s], row[3*s+1], row[3*s+2], operand[s].carry);
      row[NOTIONAL_TERMS+2+2*s] = step.sum;
      row[NOTIONAL_TERMS+3+2*s] = step.carry;
    end
    wreduce.sum   = row[3*NOTIONAL_TERMS];
    wreduce.carry = row[3*NOTIONAL_TERMS+1];
  endfunction

  function automatic ncsa_t nreduce(input noperand_t operand[NOTIONAL_TERMS]);
    woperand_t wide[NOTIONAL_TERMS];
    for (int i = 0; i < NOTIONAL_TERMS; i++) wide[i] = wsigned(operand[i]);
    nreduce = nnarrow(wreduce(wide));
  endfunction

  function automatic qcsa_t qreduce(input qoperand_t operand[QTY_TERMS]);
    qty_t  row[3*QTY_TERMS+2];
    qcsa_t step;
    row[0] = '0;
    row[1] = '0;
    for (int i = 0; i < QTY_TERMS; i++) begin
      row[i+2] = operand[i].bits;
    end
    for (int s = 0; s < QTY_TERMS; s++) begin
      step = qcompress(row[3*s], row[3*s+1], row[3*s+2], operand[s].carry);
      row[QTY_TERMS+2+2*s] = step.sum;
      row[QTY_TERMS+3+2*s] = step.carry;
    end
    qreduce.sum   = row[3*QTY_TERMS];
    qreduce.carry = row[3*QTY_TERMS+1];
  endfunction

  // Final add of a carry-save sum
  function automatic notional_t nsum(input ncsa_t value);
    nsum = value.sum + value.carry;
  endfunction

  function automatic qty_t qsum(input qcsa_t value);
    qsum = value.sum + value.carry;
  endfunction

  // Zero test of a carry-save sum without carry propagation
  function automatic logic qzero(input qcsa_t value);
    qty_t toggle;
    logic [LEDGER_QTY_W-2:0] generate_or;
    toggle = value.sum ^ value.carry;
    generate_or = value.sum[LEDGER_QTY_W-2:0] | value.carry[LEDGER_QTY_W-2:0];
    qzero = (toggle == {generate_or, 1'b0});
  endfunction

  function automatic logic nzero(input ncsa_t value);
    notional_t toggle;
    logic [LEDGER_NOTIONAL_W-2:0] generate_or;
    toggle = value.sum ^ value.carry;
    generate_or = value.sum[LEDGER_NOTIONAL_W-2:0] | value.carry[LEDGER_NOTIONAL_W-2:0];
    nzero = (toggle == {generate_or, 1'b0});
  endfunction

  // Equality of a carry-save sum with a constant, also without carry propagation
  function automatic logic nmatch(input ncsa_t value, input notional_t constant);
    nmatch = nzero(ncompress(value.sum, value.carry, ~constant, 1'b1));
  endfunction

  function automatic logic qmatch(input qcsa_t value, input qty_t constant);
    qmatch = qzero(qcompress(value.sum, value.carry, ~constant, 1'b1));
  endfunction

  // Ends of a stored sum
  function automatic ends_t net_ends(input notional_t value);
    net_ends.high = value == NET_MAX;
    net_ends.low  = value == NET_MIN;
  endfunction

  function automatic ends_t position_ends(input qty_t value);
    position_ends.high = value == POSITION_MAX;
    position_ends.low  = value == POSITION_MIN;
  endfunction

  // Chunk flags of a carry-save sum, for a sign test in the next stage
  function automatic wflags_t wflags(input wcsa_t value);
    logic [COMPARE_CHUNK_W:0] chunk;
    chunk = '0;
    for (int k = 0; k < COMPARE_CHUNKS; k++) begin
      chunk = {1'b0, value.sum[k*COMPARE_CHUNK_W+:COMPARE_CHUNK_W]}
          + {1'b0, value.carry[k*COMPARE_CHUNK_W+:COMPARE_CHUNK_W]};
      wflags.carry_out[k] = chunk[COMPARE_CHUNK_W];
      wflags.ones[k] = &chunk[COMPARE_CHUNK_W-1:0];
      wflags.zero[k] = chunk[COMPARE_CHUNK_W-1:0] == '0;
    end
    wflags.top = chunk[COMPARE_CHUNK_W-1];
    wflags.top_rest_ones = &chunk[COMPARE_CHUNK_W-2:0];
  endfunction

  function automatic qflags_t qflags(input qcsa_t value);
    logic [QTY_CHUNK_W:0] chunk;
    chunk = '0;
    for (int k = 0; k < QTY_CHUNKS; k++) begin
      chunk = {1'b0, value.sum[k*QTY_CHUNK_W+:QTY_CHUNK_W]}
          + {1'b0, value.carry[k*QTY_CHUNK_W+:QTY_CHUNK_W]};
      qflags.carry_out[k] = chunk[QTY_CHUNK_W];
      qflags.ones[k] = &chunk[QTY_CHUNK_W-1:0];
      qflags.zero[k] = chunk[QTY_CHUNK_W-1:0] == '0;
    end
    qflags.top = chunk[QTY_CHUNK_W-1];
    qflags.top_rest_ones = &chunk[QTY_CHUNK_W-2:0];
  endfunction

  // Strict positivity from the chunk flags. A chunk that is all ones becomes zero and passes
  // the carry on; the top bit flips when the bits below it are all ones.
  function automatic logic wpositive(input wflags_t flags);
    logic [COMPARE_CHUNKS:0] carry;
    logic zero;
    logic top;
    carry[0] = 1'b0;
    zero = 1'b1;
    for (int k = 0; k < COMPARE_CHUNKS; k++) begin
      zero = zero && (carry[k] ? flags.ones[k] : flags.zero[k]);
      carry[k+1] = flags.carry_out[k] || (flags.ones[k] && carry[k]);
    end
    top = carry[COMPARE_CHUNKS-1] ? (flags.top ^ flags.top_rest_ones) : flags.top;
    wpositive = !top && !zero;
  endfunction

  function automatic logic qpositive(input qflags_t flags);
    logic [QTY_CHUNKS:0] carry;
    logic zero;
    logic top;
    carry[0] = 1'b0;
    zero = 1'b1;
    for (int k = 0; k < QTY_CHUNKS; k++) begin
      zero = zero && (carry[k] ? flags.ones[k] : flags.zero[k]);
      carry[k+1] = flags.carry_out[k] || (flags.ones[k] && carry[k]);
    end
    top = carry[QTY_CHUNKS-1] ? (flags.top ^ flags.top_rest_ones) : flags.top;
    qpositive = !top && !zero;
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
    nwiden = notional_t'(value);
  endfunction

endpackage
