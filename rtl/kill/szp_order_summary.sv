// Ownership summary

module szp_order_summary
  import szp_pkg::*;
#(
    parameter  int unsigned NUM_ACCOUNTS = 4096,
    parameter  int unsigned NUM_HANDLES  = 65536,
    localparam int unsigned ACCOUNT_W    = (NUM_ACCOUNTS > 1) ? $clog2(NUM_ACCOUNTS) : 1,
    localparam int unsigned BANKS        = (NUM_HANDLES >= 512) ? 16 : 1,
    localparam int unsigned ROW_HANDLES  = (NUM_HANDLES >= 512) ? 32 : NUM_HANDLES,
    localparam int unsigned STEP_HANDLES = BANKS * ROW_HANDLES,
    localparam int unsigned ROWS         = NUM_HANDLES / STEP_HANDLES,
    localparam int unsigned ROW_W        = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned ENTRY_W      = 1 + SESSION_W + ACCOUNT_W + GEN_W + 1
) (
    input  logic                                          clk,
    input  logic                                          rst,
    // Order lane at L
    input  logic                                          accept_valid,
    input  logic [ HANDLE_W-1:0]                          accept_handle,
    input  logic [    GEN_W-1:0]                          accept_generation,
    input  logic [SESSION_W-1:0]                          accept_session,
    input  logic [ACCOUNT_W-1:0]                          accept_account,
    input  logic                                          cancel_valid,
    input  logic [ HANDLE_W-1:0]                          cancel_handle,
    // Execution lane at L
    input  logic                                          free_valid,
    input  logic [ HANDLE_W-1:0]                          free_handle,
    // Refused cancel of a live order, one cycle after L
    input  logic                                          refuse_valid,
    input  logic [ HANDLE_W-1:0]                          refuse_handle,
    // Sweep read from a register copy per bank, data one cycle later
    input  logic [    BANKS-1:0]                          sweep_read,
    input  logic [    BANKS-1:0][              ROW_W-1:0] sweep_row,
    output logic [    BANKS-1:0][ROW_HANDLES*ENTRY_W-1:0] sweep_order,
    output logic [    BANKS-1:0][        ROW_HANDLES-1:0] sweep_exec,
    output logic [    BANKS-1:0][        ROW_HANDLES-1:0] sweep_answer,
    output logic                                          init_busy
);

  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned COLUMN_W = (ROW_HANDLES > 1) ? $clog2(ROW_HANDLES) : 1;
  localparam int unsigned ORDER_ROW_W = ROW_HANDLES * ENTRY_W;

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [ACCOUNT_W-1:0] account;
    logic [GEN_W-1:0] generation;
  } attributes_t;

  typedef struct packed {
    logic valid;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
    logic [COLUMN_W-1:0] column;
  } place_t;

  typedef struct packed {
    logic valid;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
  } write_t;

  function automatic place_t place_of(input logic valid, input logic [HANDLE_W-1:0] handle);
    place_t place;
    place.valid = valid;
    place.column = COLUMN_W'(handle & HANDLE_W'(ROW_HANDLES - 1));
    place.bank = BANK_W'((handle >> $clog2(ROW_HANDLES)) & HANDLE_W'(BANKS - 1));
    place.row = ROW_W'((handle >> $clog2(STEP_HANDLES)) & HANDLE_W'(ROWS - 1));
    return place;
  endfunction

  // Initialization
  logic                                           init_write;
  logic        [      ROW_W-1:0]                  init_row;

  // Order half read-modify-write
  place_t                                         order_place;
  place_t                                         cancel_place;
  place_t                                         order_lane_place;
  place_t                                         order_op;
  logic                                           order_op_cancel;
  attributes_t                                    order_op_entry;
  logic        [      BANKS-1:0][ORDER_ROW_W-1:0] order_read;
  logic        [ORDER_ROW_W-1:0]                  order_old;
  logic        [ORDER_ROW_W-1:0]                  order_new;
  logic                                           order_toggle;
  write_t                                         order_last;
  logic        [ORDER_ROW_W-1:0]                  order_last_data;

  // Execution half read-modify-write
  place_t                                         exec_place;
  place_t                                         exec_op;
  logic        [      BANKS-1:0][ROW_HANDLES-1:0] exec_read;
  logic        [ROW_HANDLES-1:0]                  exec_old;
  logic        [ROW_HANDLES-1:0]                  exec_new;
  write_t                                         exec_last;
  logic        [ROW_HANDLES-1:0]                  exec_last_data;

  // Cancel answer half read-modify-write
  logic                                           free_q;
  logic        [     HANDLE_W-1:0]                free_handle_q;
  place_t                                         answer_place;
  place_t                                         answer_op;
  logic                                           answer_op_clear;
  logic        [      BANKS-1:0][ROW_HANDLES-1:0] answer_read;
  logic        [ROW_HANDLES-1:0]                  answer_old;
  logic        [ROW_HANDLES-1:0]                  answer_new;
  write_t                                         answer_last;
  logic        [ROW_HANDLES-1:0]                  answer_last_data;
  logic        [      BANKS-1:0][ROW_HANDLES-1:0] answer_sweep_read;
  logic        [        ROW_W-1:0]                sweep_row_q;

  // Clear every row of both halves after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      init_write <= 1'b1;
      init_row   <= '0;
    end else if (init_write) begin
      init_write <= init_row != ROW_W'(ROWS - 1);
      init_row   <= init_row + 1'b1;
    end
  end

  assign init_busy   = init_write;

  // Locate the handles of both lanes
  assign order_place = place_of(accept_valid, accept_handle);
  assign cancel_place = place_of(cancel_valid, cancel_handle);
  assign order_lane_place = accept_valid ? order_place : cancel_place;
  assign exec_place = place_of(free_valid, free_handle);

  // Take a terminal order one cycle late, beside the refusals that arrive one cycle after L.
  // The two come from the execution report of one slot, so they never meet.
  always_ff @(posedge clk) begin
    if (rst) begin
      free_q <= 1'b0;
    end else begin
      free_q <= free_valid;
    end
    free_handle_q <= free_handle;
  end

  assign answer_place = place_of(refuse_valid || free_q, refuse_valid ? refuse_handle
                                 : free_handle_q);

  // Register each lane's operation while its row is read
  always_ff @(posedge clk) begin
    if (rst) begin
      order_op.valid    <= 1'b0;
      exec_op.valid     <= 1'b0;
      answer_op.valid   <= 1'b0;
      order_last.valid  <= 1'b0;
      exec_last.valid   <= 1'b0;
      answer_last.valid <= 1'b0;
    end else begin
      order_op.valid    <= order_lane_place.valid;
      exec_op.valid     <= exec_place.valid;
      answer_op.valid   <= answer_place.valid;
      order_last.valid  <= order_op.valid;
      exec_last.valid   <= exec_op.valid;
      answer_last.valid <= answer_op.valid;
    end
  end

  always_ff @(posedge clk) begin
    order_op.bank <= order_lane_place.bank;
    order_op.row <= order_lane_place.row;
    order_op.column <= order_lane_place.column;
    order_op_cancel <= !accept_valid;
    order_op_entry.session <= accept_session;
    order_op_entry.account <= accept_account;
    order_op_entry.generation <= accept_generation;
    exec_op.bank <= exec_place.bank;
    exec_op.row <= exec_place.row;
    exec_op.column <= exec_place.column;
    order_last.bank <= order_op.bank;
    order_last.row <= order_op.row;
    order_last_data <= order_new;
    exec_last.bank <= exec_op.bank;
    exec_last.row <= exec_op.row;
    exec_last_data <= exec_new;
    answer_op.bank <= answer_place.bank;
    answer_op.row <= answer_place.row;
    answer_op.column <= answer_place.column;
    answer_op_clear <= !refuse_valid;
    answer_last.bank <= answer_op.bank;
    answer_last.row <= answer_op.row;
    answer_last_data <= answer_new;
    sweep_row_q <= sweep_row[0];
  end

  // Merge the row with the write of the cycle before, which the read could not see
  always_comb begin
    if (order_last.valid && order_last.bank == order_op.bank && order_last.row == order_op.row)
    begin
      order_old = order_last_data;
    end else begin
      order_old = order_read[order_op.bank];
    end
    order_toggle = order_old[order_op.column*ENTRY_W+ENTRY_W-1];
    order_new = order_old;
    if (order_op_cancel) begin
      order_new[order_op.column*ENTRY_W] = !order_old[order_op.column*ENTRY_W];
    end else begin
      order_new[order_op.column*ENTRY_W+:ENTRY_W] = {
        !order_toggle,
        order_op_entry.session,
        order_op_entry.account,
        order_op_entry.generation,
        1'b0
      };
    end
  end

  always_comb begin
    if (exec_last.valid && exec_last.bank == exec_op.bank && exec_last.row == exec_op.row) begin
      exec_old = exec_last_data;
    end else begin
      exec_old = exec_read[exec_op.bank];
    end
    exec_new = exec_old;
    exec_new[exec_op.column] = !exec_old[exec_op.column];
  end

  // Toggle on a refused cancel and clear when the order ends, so that a new order of the
  // handle starts with its cancel toggles equal
  always_comb begin
    if (answer_last.valid && answer_last.bank == answer_op.bank
        && answer_last.row == answer_op.row) begin
      answer_old = answer_last_data;
    end else begin
      answer_old = answer_read[answer_op.bank];
    end
    answer_new = answer_old;
    answer_new[answer_op.column] = !answer_op_clear && !answer_old[answer_op.column];
  end

  // Give the sweep the answer written in the cycle of its read, which the RAM read missed.
  // A refusal that completed before the boundary is written at Tk+23 at the latest.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_answer_forward
    assign sweep_answer[bank] = (answer_last.valid && answer_last.bank == BANK_W'(bank)
        && answer_last.row == sweep_row_q) ? answer_last_data : answer_sweep_read[bank];
  end

  // Banks, each half with a port for its lane and a port for the sweep
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic order_write;
    logic exec_write;
    logic answer_write;

    assign order_write  = init_write || (order_op.valid && order_op.bank == BANK_W'(bank));
    assign exec_write   = init_write || (exec_op.valid && exec_op.bank == BANK_W'(bank));
    assign answer_write = init_write || (answer_op.valid && answer_op.bank == BANK_W'(bank));

    szp_ram_2r1w #(
        .DEPTH(ROWS),
        .WIDTH(ORDER_ROW_W)
    ) u_order (
        .clk      (clk),
        .rst      (rst),
        .rd_en_a  (order_lane_place.valid && order_lane_place.bank == BANK_W'(bank)),
        .rd_addr_a(order_lane_place.row),
        .rd_data_a(order_read[bank]),
        .rd_en_b  (sweep_read[bank]),
        .rd_addr_b(sweep_row[bank]),
        .rd_data_b(sweep_order[bank]),
        .wr_en    (order_write),
        .wr_addr  (init_write ? init_row : order_op.row),
        .wr_data  (init_write ? '0 : order_new)
    );

    szp_ram_2r1w #(
        .DEPTH(ROWS),
        .WIDTH(ROW_HANDLES)
    ) u_exec (
        .clk      (clk),
        .rst      (rst),
        .rd_en_a  (exec_place.valid && exec_place.bank == BANK_W'(bank)),
        .rd_addr_a(exec_place.row),
        .rd_data_a(exec_read[bank]),
        .rd_en_b  (sweep_read[bank]),
        .rd_addr_b(sweep_row[bank]),
        .rd_data_b(sweep_exec[bank]),
        .wr_en    (exec_write),
        .wr_addr  (init_write ? init_row : exec_op.row),
        .wr_data  (init_write ? '0 : exec_new)
    );

    szp_ram_2r1w #(
        .DEPTH(ROWS),
        .WIDTH(ROW_HANDLES)
    ) u_answer (
        .clk      (clk),
        .rst      (rst),
        .rd_en_a  (answer_place.valid && answer_place.bank == BANK_W'(bank)),
        .rd_addr_a(answer_place.row),
        .rd_data_a(answer_read[bank]),
        .rd_en_b  (sweep_read[bank]),
        .rd_addr_b(sweep_row[bank]),
        .rd_data_b(answer_sweep_read[bank]),
        .wr_en    (answer_write),
        .wr_addr  (init_write ? init_row : answer_op.row),
        .wr_data  (init_write ? '0 : answer_new)
    );
  end

endmodule
