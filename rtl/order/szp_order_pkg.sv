// Order state layouts and helpers

package szp_order_pkg;
  import szp_pkg::*;

  // Pipeline depth of the forwarding records
  localparam int unsigned ORDER_LAST = 14;
  localparam int unsigned EXEC_LAST = 10;

  // Requests of a report's own session still undecided when it reaches stage 8
  localparam int unsigned NEAR_WINDOW = 3;

  typedef struct packed {
    logic [QTY_W-1:0]   quantity;
    logic [PRICE_W-1:0] magnitude;
  } terms_t;

  // Order half, written by the order lane
  typedef struct packed {
    logic valid;
    logic [GEN_W-1:0] generation;
    logic [SESSION_W-1:0] session;
    logic [ACCOUNT_FIELD_W-1:0] account;
    logic [INSTRUMENT_ID_W-1:0] instrument;
    logic sell;
    logic [COID_W-1:0] coid;
    terms_t [1:0] terms;
    logic [1:0] negative;
    logic replace_request;
    logic cancel_request;
    logic reserve_toggle;
    logic [NOTIONAL_W-1:0] reserved;
    logic [QTY_W-1:0] reserved_qty;
  } order_half_t;

  // Execution half, written by the execution lane
  typedef struct packed {
    logic written;
    logic [GEN_W-1:0] generation;
    logic term_select;
    logic replace_response;
    logic cancel_response;
    logic closed;
    logic [QTY_W-1:0] filled;
    logic reserve_seen;
    logic [NOTIONAL_W-1:0] reserved;
    logic [QTY_W-1:0] reserved_qty;
  } exec_half_t;

  // Both halves of one handle
  typedef struct packed {
    order_half_t order;
    exec_half_t  exec;
  } order_copy_t;

  // State derived from the two halves
  typedef struct packed {
    logic current;
    logic live;
    logic replace_pending;
    logic cancel_pending;
    logic term_select;
    logic replace_response;
    logic cancel_response;
    logic [QTY_W-1:0] filled;
    logic [NOTIONAL_W-1:0] reserved;
    logic [QTY_W-1:0] reserved_qty;
  } order_state_t;

  // Table writes at L
  typedef struct packed {
    logic valid;
    logic allocate;
    logic [HANDLE_W-1:0] handle;
    order_half_t row;
  } order_write_t;

  typedef struct packed {
    logic valid;
    logic [HANDLE_W-1:0] handle;
    exec_half_t row;
  } exec_write_t;

  // Reservation after an execution report
  typedef enum logic [1:0] {
    AFTER_KEEP = 2'd0,
    AFTER_CURRENT = 2'd1,
    AFTER_LARGER = 2'd2,
    AFTER_ZERO = 2'd3
  } after_e;

  // Order lane record seen by the execution lane
  typedef struct packed {
    logic valid;
    logic is_new;
    logic is_cancel;
    logic is_replace;
    logic gate;
    logic [SESSION_W-1:0] session;
    logic target;
    logic [HANDLE_W-1:0] handle;
    terms_t terms;
    logic [NOTIONAL_W-1:0] reserved_after;
    logic [QTY_W-1:0] reserved_qty_after;
    logic accepted;
  } order_fwd_t;

  // Execution lane record seen by the order lane
  typedef struct packed {
    logic valid;
    logic [SESSION_W-1:0] session;
    logic [HANDLE_W-1:0] handle;
    logic [GEN_W-1:0] generation;
    logic changed;
    exec_half_t row;
    logic [NEAR_WINDOW:1] near_open;
    logic alt_closed;
    after_e choice;
    logic [NOTIONAL_W-1:0] reserved_before;
    logic [QTY_W-1:0] reserved_qty_before;
    logic [QTY_W-1:0] leaves_current;
    logic [QTY_W-1:0] leaves_pending;
    logic [NOTIONAL_W-1:0] product_current;
    logic [NOTIONAL_W-1:0] product_pending;
    logic writes;
    logic write_term_select;
  } exec_fwd_t;

  // Readback response of one handle
  typedef struct packed {
    logic [23:0] reserved_bits;
    logic [QTY_W-1:0] reserved_qty;
    logic [NOTIONAL_W-1:0] reserved;
    logic [QTY_W-1:0] filled;
    terms_t pending_terms;
    terms_t current_terms;
    logic [COID_W-1:0] coid;
    logic [INSTRUMENT_ID_W-1:0] instrument;
    logic [ACCOUNT_FIELD_W-1:0] account;
    logic [7:0] session;
    logic [GEN_W-1:0] generation;
    logic [7:0] flags;
  } order_readback_t;

  localparam int unsigned READBACK_ALLOCATED = 0;
  localparam int unsigned READBACK_LIVE = 1;
  localparam int unsigned READBACK_SELL = 2;
  localparam int unsigned READBACK_REPLACE_PENDING = 3;
  localparam int unsigned READBACK_CANCEL_PENDING = 4;

  // Magnitude of a signed price. A negation inverts every bit above the lowest set bit, so the
  // bits below each bit are ORed in a prefix tree of six levels. The incrementer of ~price
  // mapped to a chain of ORs that took about 1.8 ns from the slot's price.
  function automatic logic [PRICE_W-1:0] price_magnitude(input logic [PRICE_W-1:0] price);
    logic [PRICE_W-1:0] below;
    below = {price[PRICE_W-2:0], 1'b0};
    for (int shift = 1; shift < int'(PRICE_W); shift = shift * 2) begin
      below = below | (below << shift);
    end
    return price[PRICE_W-1] ? (price ^ below) : price;
  endfunction

  // Quantity left after a fill, never below zero
  function automatic logic [QTY_W-1:0] leaves_of(input logic [QTY_W-1:0] quantity,
                                                 input logic [QTY_W-1:0] filled,
                                                 input logic [QTY_W-1:0] fill);
    logic [QTY_W+1:0] difference;
    difference = {2'b00, quantity} - {2'b00, filled} - {2'b00, fill};
    return difference[QTY_W+1] ? '0 : difference[QTY_W-1:0];
  endfunction

  // Cumulative fill, held at the largest quantity
  function automatic logic [QTY_W-1:0] add_fill(input logic [QTY_W-1:0] filled,
                                                input logic [QTY_W-1:0] fill);
    logic [QTY_W:0] sum;
    sum = {1'b0, filled} + {1'b0, fill};
    return sum[QTY_W] ? '1 : sum[QTY_W-1:0];
  endfunction

  // Combine the halves of one handle; most order fields are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic order_state_t derive(input order_half_t order, input exec_half_t exec);
    order_state_t state;
    state.current = exec.written && exec.generation == order.generation;
    state.live = order.valid && !(state.current && exec.closed);
    state.term_select = state.current && exec.term_select;
    state.replace_response = state.current && exec.replace_response;
    state.cancel_response = state.current && exec.cancel_response;
    state.replace_pending = order.replace_request ^ state.replace_response;
    state.cancel_pending = order.cancel_request ^ state.cancel_response;
    state.filled = state.current ? exec.filled : '0;
    if (state.current && exec.reserve_seen == order.reserve_toggle) begin
      state.reserved = exec.reserved;
      state.reserved_qty = exec.reserved_qty;
    end else begin
      state.reserved = order.reserved;
      state.reserved_qty = order.reserved_qty;
    end
    return state;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Apply this cycle's table writes to a held copy; allocation does not matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic order_copy_t snoop(input order_copy_t copy, input logic [HANDLE_W-1:0] handle,
                                        input order_write_t order_write,
                                        input exec_write_t exec_write);
    order_copy_t result;
    result = copy;
    if (order_write.valid && order_write.handle == handle) result.order = order_write.row;
    if (exec_write.valid && exec_write.handle == handle) result.exec = exec_write.row;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Sixteen-bit partial products of a 64 by 32 multiply
  function automatic logic [7:0][31:0] partial_products(input logic [63:0] a, input logic [31:0] b);
    logic [7:0][31:0] products;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 2; j++) begin
        products[2*i+j] = 32'(a[16*i+:16]) * 32'(b[16*j+:16]);
      end
    end
    return products;
  endfunction

  // Wide adds run in 32-bit slices that form both carries, so no carry chain spans 96 bits
  localparam int unsigned SLICE_W = 32;
  localparam int unsigned SLICES = NOTIONAL_W / SLICE_W;
  localparam int unsigned ADDENDS = 9;

  typedef struct packed {
    logic [NOTIONAL_W-1:0] sum;
    logic [NOTIONAL_W-1:0] carry;
  } carry_save_t;

  function automatic logic [NOTIONAL_W:0] add_wide(
      input logic [NOTIONAL_W-1:0] a, input logic [NOTIONAL_W-1:0] b, input logic carry_in);
    logic [NOTIONAL_W-1:0] sum;
    logic carry;
    logic [SLICE_W:0] plain;
    logic [SLICE_W:0] plus_one;
    carry = carry_in;
    for (int k = 0; k < int'(SLICES); k++) begin
      plain = {1'b0, a[SLICE_W*k+:SLICE_W]} + {1'b0, b[SLICE_W*k+:SLICE_W]};
      plus_one = {1'b0, a[SLICE_W*k+:SLICE_W]} + {1'b0, b[SLICE_W*k+:SLICE_W]} + 1'b1;
      sum[SLICE_W*k+:SLICE_W] = carry ? plus_one[SLICE_W-1:0] : plain[SLICE_W-1:0];
      carry = carry ? plus_one[SLICE_W] : plain[SLICE_W];
    end
    return {carry, sum};
  endfunction

  // a - b as a + ~b + 1 with a Kogge-Stone carry tree. The execution lane subtracts from a
  // reservation that crosses over from the order table in the same stage, so the borrow takes
  // seven prefix levels instead of rippling across the slices.
  function automatic logic [NOTIONAL_W-1:0] subtract_wide(input logic [NOTIONAL_W-1:0] a,
                                                          input logic [NOTIONAL_W-1:0] b);
    logic [NOTIONAL_W-1:0] propagate;
    logic [NOTIONAL_W-1:0] group_generate;
    logic [NOTIONAL_W-1:0] group_propagate;
    logic [NOTIONAL_W-1:0] difference;
    propagate = a ^ ~b;
    group_generate = a & ~b;
    group_propagate = propagate;

    // Fold the carry-in of one into bit 0
    group_generate[0] = group_generate[0] | propagate[0];

    // Combine spans of 1, 2, 4 and so on, high bits first so that each level reads the last
    for (int span = 1; span < int'(NOTIONAL_W); span = span * 2) begin
      for (int i = int'(NOTIONAL_W) - 1; i >= span; i--) begin
        group_generate[i]  = group_generate[i] | (group_propagate[i] & group_generate[i-span]);
        group_propagate[i] = group_propagate[i] & group_propagate[i-span];
      end
    end

    // Sum bits with the carry out of the bits below
    difference[0] = !propagate[0];
    for (int i = 1; i < int'(NOTIONAL_W); i++) begin
      difference[i] = propagate[i] ^ group_generate[i-1];
    end
    return difference;
  endfunction

  // a - b - c in 97 bits, as a + ~b + ~c + 2 through one carry-save level
  function automatic logic [NOTIONAL_W:0] change_of(input logic [NOTIONAL_W-1:0] a,
                                                    input logic [NOTIONAL_W-1:0] b,
                                                    input logic [NOTIONAL_W-1:0] c);
    logic [NOTIONAL_W:0] x;
    logic [NOTIONAL_W:0] y;
    logic [NOTIONAL_W:0] z;
    logic [NOTIONAL_W:0] sum;
    logic [NOTIONAL_W:0] carry;
    logic [NOTIONAL_W:0] low;
    x = {1'b0, a};
    y = ~{1'b0, b};
    z = ~{1'b0, c};
    sum = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
    carry[0] = 1'b1;
    low = add_wide(sum[NOTIONAL_W-1:0], carry[NOTIONAL_W-1:0], 1'b1);
    return {sum[NOTIONAL_W] ^ carry[NOTIONAL_W] ^ low[NOTIONAL_W], low[NOTIONAL_W-1:0]};
  endfunction

  // Unsigned a >= b from slice compares
  function automatic logic at_least(input logic [NOTIONAL_W-1:0] a, input logic [NOTIONAL_W-1:0] b);
    logic result;
    result = 1'b1;
    for (int k = 0; k < int'(SLICES); k++) begin
      if (a[SLICE_W*k+:SLICE_W] != b[SLICE_W*k+:SLICE_W]) begin
        result = a[SLICE_W*k+:SLICE_W] > b[SLICE_W*k+:SLICE_W];
      end
    end
    return result;
  endfunction

  // Carry-save adder, modulo 2^96
  function automatic carry_save_t compress(input logic [NOTIONAL_W-1:0] a,
                                           input logic [NOTIONAL_W-1:0] b,
                                           input logic [NOTIONAL_W-1:0] c);
    carry_save_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Sum of nine addends by a four-level carry-save tree and one sliced add
  function automatic logic [NOTIONAL_W-1:0] sum_addends(
      input logic [ADDENDS-1:0][NOTIONAL_W-1:0] addends);
    carry_save_t first_a;
    carry_save_t first_b;
    carry_save_t first_c;
    carry_save_t second_a;
    carry_save_t second_b;
    carry_save_t third;
    carry_save_t fourth;
    // The carry out of a sum modulo 2^96 is dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NOTIONAL_W:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    first_a = compress(addends[0], addends[1], addends[2]);
    first_b = compress(addends[3], addends[4], addends[5]);
    first_c = compress(addends[6], addends[7], addends[8]);
    second_a = compress(first_a.sum, first_a.carry, first_b.sum);
    second_b = compress(first_b.carry, first_c.sum, first_c.carry);
    third = compress(second_a.sum, second_a.carry, second_b.sum);
    fourth = compress(third.sum, third.carry, second_b.carry);
    total = add_wide(fourth.sum, fourth.carry, 1'b0);
    return total[NOTIONAL_W-1:0];
  endfunction

  // Partial products placed at their weights
  function automatic logic [ADDENDS-1:0][NOTIONAL_W-1:0] product_terms(
      input logic [7:0][31:0] products);
    logic [ADDENDS-1:0][NOTIONAL_W-1:0] terms;
    terms = '0;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 2; j++) begin
        terms[2*i+j] = NOTIONAL_W'(products[2*i+j]) << (16 * (i + j));
      end
    end
    return terms;
  endfunction

  // Sum of partial products, exact in 96 bits
  function automatic logic [NOTIONAL_W-1:0] product_sum(input logic [7:0][31:0] products);
    return sum_addends(product_terms(products));
  endfunction

  // A reservation less a product, from one tree: a - p equals ~(~a + p)
  function automatic logic [NOTIONAL_W-1:0] release_of(input logic [NOTIONAL_W-1:0] reserved,
                                                       input logic [7:0][31:0] products);
    logic [ADDENDS-1:0][NOTIONAL_W-1:0] terms;
    terms = product_terms(products);
    terms[ADDENDS-1] = ~reserved;
    return ~sum_addends(terms);
  endfunction

  // Reservation left by an execution report
  function automatic logic [NOTIONAL_W-1:0] notional_after(
      input after_e choice, input logic [NOTIONAL_W-1:0] prior,
      input logic [NOTIONAL_W-1:0] current, input logic [NOTIONAL_W-1:0] pending);
    case (choice)
      AFTER_CURRENT: return current;
      AFTER_LARGER: return at_least(current, pending) ? current : pending;
      AFTER_ZERO: return '0;
      default: return prior;
    endcase
  endfunction

  function automatic logic [QTY_W-1:0] quantity_after(
      input after_e choice, input logic [QTY_W-1:0] prior, input logic [QTY_W-1:0] current,
      input logic [QTY_W-1:0] pending);
    case (choice)
      AFTER_CURRENT: return current;
      AFTER_LARGER: return (current >= pending) ? current : pending;
      AFTER_ZERO: return '0;
      default: return prior;
    endcase
  endfunction

endpackage
