// Per-account counters

module szp_audit_counters
  import szp_pkg::*;
#(
    parameter int unsigned NUM_ACCOUNTS = 4096
) (
    input logic clk,
    input logic rst,

    input logic                          ord_valid,
    input logic    [ACCOUNT_FIELD_W-1:0] ord_account,
    input logic                          ord_accept,
    input reason_e                       ord_reason,

    input logic                       exe_valid,
    input logic [ACCOUNT_FIELD_W-1:0] exe_account,
    input logic                       exe_fill,
    input logic                       exe_flagged,

    input logic        rb_valid,
    input logic [31:0] rb_index,
    input logic        rb_clear,

    szp_readback_if.responder readback,

    output logic init_busy
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned REJECT_CLASSES = 8;
  localparam int unsigned ORDER_COUNTS = 2 + REJECT_CLASSES;
  localparam int unsigned EXEC_COUNTS = 3;
  localparam int unsigned ORDER_ROW_W = (ORDER_COUNTS + EXEC_COUNTS) * COUNT_W;
  localparam int unsigned EXEC_ROW_W = EXEC_COUNTS * COUNT_W;
  localparam int unsigned ADDR_W = (NUM_ACCOUNTS > 1) ? $clog2(NUM_ACCOUNTS) : 1;
  localparam logic [ADDR_W-1:0] LAST_ROW = ADDR_W'(NUM_ACCOUNTS - 1);

  localparam int unsigned DECIDED = 0;
  localparam int unsigned ACCEPTED = 1;
  localparam int unsigned FIRST_REJECT = 2;
  localparam int unsigned REPORTS = 0;
  localparam int unsigned FILLS = 1;
  localparam int unsigned FLAGGED = 2;

  // The order row keeps the execution counts seen at its last clear, so the
  // execution table itself is never written by a readback
  typedef struct packed {
    logic [EXEC_COUNTS-1:0][COUNT_W-1:0]  exec_offset;
    logic [ORDER_COUNTS-1:0][COUNT_W-1:0] count;
  } order_row_t;

  typedef logic [EXEC_COUNTS-1:0][COUNT_W-1:0] exec_row_t;

  // Reject class of a reason code
  function automatic int unsigned reject_class(input reason_e reason);
    if (reason <= REASON_BAD_FIELD) return 0;
    if (reason == REASON_UNKNOWN_ACCOUNT) return 1;
    if (reason == REASON_KILLED) return 3;
    if (reason inside {REASON_SESSION_MSG_RATE, REASON_ACCOUNT_MSG_RATE,
                       REASON_SESSION_ORDER_RATE, REASON_ACCOUNT_ORDER_RATE}) begin
      return 2;
    end
    if (reason <= REASON_QTY_BELOW_FILLED) return 4;
    if (reason <= REASON_MAX_NOTIONAL) return 5;
    if (reason <= REASON_POSITION_SHORT_LIMIT) return 6;
    return 7;
  endfunction

  logic                           sweeping;
  logic       [       ADDR_W-1:0] sweep_row;

  logic                           ord_hit;
  logic                           exe_hit;
  logic                           rb_hit;

  logic                           ord_q;
  logic                           exe_q;
  logic                           rb_q;
  logic                           rb_hit_q;
  logic                           rb_clear_q;
  logic       [       ADDR_W-1:0] order_row_q;
  logic       [       ADDR_W-1:0] exe_row_q;
  logic       [       ADDR_W-1:0] rb_row_q;
  logic       [ ORDER_COUNTS-1:0] order_step;
  logic       [  EXEC_COUNTS-1:0] exec_step;
  logic       [ ORDER_COUNTS-1:0] order_step_q;
  logic       [  EXEC_COUNTS-1:0] exec_step_q;

  logic       [  ORDER_ROW_W-1:0] order_read;
  logic       [   EXEC_ROW_W-1:0] exe_read;
  logic       [   EXEC_ROW_W-1:0] rb_exec_read;

  logic                           order_write;
  logic       [       ADDR_W-1:0] order_write_row;
  order_row_t                     order_write_data;
  logic                           exec_write;
  logic       [       ADDR_W-1:0] exec_write_row;
  exec_row_t                      exec_write_data;

  logic                           order_last_valid;
  logic       [       ADDR_W-1:0] order_last_row;
  order_row_t                     order_last_data;
  logic                           exec_last_valid;
  logic       [       ADDR_W-1:0] exec_last_row;
  exec_row_t                      exec_last_data;

  order_row_t                     order_base;
  exec_row_t                      exe_base;
  exec_row_t                      exe_next;
  exec_row_t                      rb_exec;
  exec_row_t                      rb_exec_now;
  logic       [LIMIT_ENTRY_W-1:0] rb_data;

  assign ord_hit = ord_valid && 32'(ord_account) < 32'(NUM_ACCOUNTS);
  assign exe_hit = exe_valid && 32'(exe_account) < 32'(NUM_ACCOUNTS);
  assign rb_hit  = rb_valid && rb_index < 32'(NUM_ACCOUNTS);

  // Clear both tables after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      sweeping  <= 1'b1;
      sweep_row <= '0;
    end else if (sweeping) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == LAST_ROW) sweeping <= 1'b0;
    end
  end

  assign init_busy = sweeping;

  // Read both tables
  szp_ram_1r1w #(
      .DEPTH(NUM_ACCOUNTS),
      .WIDTH(ORDER_ROW_W)
  ) u_order_counts (
      .clk    (clk),
      .rst    (rst),
      .rd_en  (ord_hit || rb_hit),
      .rd_addr(ord_valid ? ADDR_W'(ord_account) : ADDR_W'(rb_index)),
      .rd_data(order_read),
      .wr_en  (order_write),
      .wr_addr(order_write_row),
      .wr_data(order_write_data)
  );

  szp_ram_2r1w #(
      .DEPTH(NUM_ACCOUNTS),
      .WIDTH(EXEC_ROW_W)
  ) u_exec_counts (
      .clk      (clk),
      .rst      (rst),
      .rd_en_a  (exe_hit),
      .rd_addr_a(ADDR_W'(exe_account)),
      .rd_data_a(exe_read),
      .rd_en_b  (rb_hit),
      .rd_addr_b(ADDR_W'(rb_index)),
      .rd_data_b(rb_exec_read),
      .wr_en    (exec_write),
      .wr_addr  (exec_write_row),
      .wr_data  (exec_write_data)
  );

  // Register the requests beside the read
  always_ff @(posedge clk) begin
    if (rst) begin
      ord_q <= 1'b0;
      exe_q <= 1'b0;
      rb_q  <= 1'b0;
    end else begin
      ord_q <= ord_hit;
      exe_q <= exe_hit;
      rb_q  <= rb_valid;
    end
  end

  always_comb begin
    order_step = '0;
    order_step[DECIDED] = 1'b1;
    order_step[ACCEPTED] = ord_accept;
    if (!ord_accept) order_step[FIRST_REJECT+reject_class(ord_reason)] = 1'b1;
    exec_step = '0;
    exec_step[REPORTS] = 1'b1;
    exec_step[FILLS] = exe_fill;
    exec_step[FLAGGED] = exe_flagged;
  end

  always_ff @(posedge clk) begin
    rb_hit_q <= rb_hit;
    rb_clear_q <= rb_clear;
    order_row_q <= ord_valid ? ADDR_W'(ord_account) : ADDR_W'(rb_index);
    exe_row_q <= ADDR_W'(exe_account);
    rb_row_q <= ADDR_W'(rb_index);
    order_step_q <= order_step;
    exec_step_q <= exec_step;
  end

  // Take the row written last cycle, which the read could not see
  always_comb begin
    order_base = order_row_t'(order_read);
    if (order_last_valid && order_last_row == order_row_q) order_base = order_last_data;

    exe_base = exec_row_t'(exe_read);
    if (exec_last_valid && exec_last_row == exe_row_q) exe_base = exec_last_data;

    rb_exec = exec_row_t'(rb_exec_read);
    if (exec_last_valid && exec_last_row == rb_row_q) rb_exec = exec_last_data;
  end

  // Count the execution report
  always_comb begin
    for (int n = 0; n < EXEC_COUNTS; n++) begin
      exe_next[n] = exe_base[n] + COUNT_W'(exec_step_q[n]);
    end
  end

  // The readback sees its own slot's report, which comes first in the slot
  always_comb begin
    exec_write = sweeping || exe_q;
    exec_write_row = sweeping ? sweep_row : exe_row_q;
    exec_write_data = sweeping ? '0 : exe_next;
  end

  assign rb_exec_now = (exe_q && exe_row_q == rb_row_q) ? exe_next : rb_exec;

  // Count the decision, or clear on a readback
  always_comb begin
    order_write = 1'b0;
    order_write_row = order_row_q;
    order_write_data = order_base;
    if (sweeping) begin
      order_write = 1'b1;
      order_write_row = sweep_row;
      order_write_data = '0;
    end else if (ord_q) begin
      order_write = 1'b1;
      for (int n = 0; n < ORDER_COUNTS; n++) begin
        order_write_data.count[n] = order_base.count[n] + COUNT_W'(order_step_q[n]);
      end
    end else if (rb_q && rb_hit_q && rb_clear_q) begin
      order_write = 1'b1;
      order_write_data.count = '0;
      order_write_data.exec_offset = rb_exec_now;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      order_last_valid <= 1'b0;
      exec_last_valid  <= 1'b0;
    end else begin
      order_last_valid <= order_write;
      exec_last_valid  <= exec_write;
    end
  end

  always_ff @(posedge clk) begin
    order_last_row  <= order_write_row;
    order_last_data <= order_write_data;
    exec_last_row   <= exec_write_row;
    exec_last_data  <= exec_write_data;
  end

  // Answer the readback a cycle later
  always_comb begin
    rb_data = '0;
    if (rb_hit_q) begin
      for (int n = 0; n < ORDER_COUNTS; n++) rb_data[n*COUNT_W+:COUNT_W] = order_base.count[n];
      for (int n = 0; n < EXEC_COUNTS; n++) begin
        rb_data[(ORDER_COUNTS+n)*COUNT_W+:COUNT_W] = rb_exec_now[n] - order_base.exec_offset[n];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      readback.resp_valid <= 1'b0;
      readback.resp_hit   <= 1'b0;
      readback.resp_data  <= '0;
    end else begin
      readback.resp_valid <= rb_q;
      readback.resp_hit   <= rb_q && rb_hit_q;
      readback.resp_data  <= rb_q ? rb_data : '0;
    end
  end

endmodule
