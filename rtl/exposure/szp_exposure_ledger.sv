// Account and positions ledger storage

module szp_exposure_ledger
  import szp_pkg::*;
  import szp_exposure_pkg::*;
#(
    parameter int unsigned NUM_ACCOUNTS = 4096,
    parameter int unsigned NUM_HANDLES = 65536,
    localparam int unsigned ACCOUNT_INDEX_W = (NUM_ACCOUNTS > 1) ? $clog2(NUM_ACCOUNTS) : 1,
    localparam int unsigned POSITION_INDEX_W = (NUM_HANDLES > 1) ? $clog2(NUM_HANDLES) : 1
) (
    input  logic clk,
    input  logic rst,
    output logic init_busy,

    // Reads presented at stage 3 and made at stage 4, port a for the order lane and port b
    // for the execution lane
    input logic [1:0] account_read,
    input logic [1:0][ACCOUNT_INDEX_W-1:0] account_index,
    input logic [1:0] position_read,
    input logic [1:0][POSITION_INDEX_W-1:0] position_index,

    // Row data at stage 6
    output account_order_t [1:0] account_order_row,
    output account_exec_t [1:0] account_exec_row,
    output position_order_row_t [1:0] position_order_row,
    output position_exec_row_t [1:0] position_exec_row,

    // Writes decided at L, made in the next cycle
    input logic account_order_write,
    input logic [ACCOUNT_INDEX_W-1:0] account_order_index,
    input account_order_t account_order_data,
    input logic account_exec_write,
    input logic [ACCOUNT_INDEX_W-1:0] account_exec_index,
    input account_exec_t account_exec_data,
    input logic position_order_write,
    input logic [POSITION_INDEX_W-1:0] position_order_index,
    input position_order_t position_order_data,
    input logic position_exec_write,
    input logic [POSITION_INDEX_W-1:0] position_exec_index,
    input position_exec_t position_exec_data,
    input logic position_exec_follow
);
  localparam int unsigned SWEEP_ROWS = (NUM_ACCOUNTS > NUM_HANDLES) ? NUM_ACCOUNTS : NUM_HANDLES;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_ROWS + 1);

  // Sweep state
  logic [SWEEP_W-1:0] sweep_row;
  logic sweep_account;

  // Write-back registers
  logic account_order_write_q;
  logic [ACCOUNT_INDEX_W-1:0] account_order_index_q;
  account_order_t account_order_data_q;
  logic account_exec_write_q;
  logic [ACCOUNT_INDEX_W-1:0] account_exec_index_q;
  account_exec_t account_exec_data_q;
  logic position_order_write_q;
  logic [POSITION_INDEX_W-1:0] position_order_index_q;
  position_order_t position_order_data_q;
  logic position_exec_write_q;
  logic [POSITION_INDEX_W-1:0] position_exec_index_q;
  position_exec_t position_exec_data_q;
  logic position_exec_follow_q;

  // Row data at stage 5
  account_order_t [1:0] account_order_read;
  account_exec_t [1:0] account_exec_read;
  position_order_row_t [1:0] position_order_read;
  position_exec_row_t [1:0] position_exec_read;

  // Tags
  logic order_tag_read;
  logic exec_tag_read;
  logic order_tag_bypass_q;
  logic order_tag_bypass_value_q;
  logic exec_tag_bypass_q;
  logic exec_tag_bypass_value_q;
  logic order_tag_seen;
  logic exec_tag_new;
  logic order_tag_new;
  logic exec_tag_seen;

  // Sweep every row once after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      sweep_row <= '0;
      init_busy <= 1'b1;
    end else if (init_busy) begin
      sweep_row <= sweep_row + SWEEP_W'(1);
      if (sweep_row == SWEEP_W'(SWEEP_ROWS - 1)) begin
        init_busy <= 1'b0;
      end
    end
  end

  assign sweep_account = sweep_row < SWEEP_W'(NUM_ACCOUNTS);

  // Register the writes decided at L
  always_ff @(posedge clk) begin
    if (rst) begin
      account_order_write_q  <= 1'b0;
      account_exec_write_q   <= 1'b0;
      position_order_write_q <= 1'b0;
      position_exec_write_q  <= 1'b0;
    end else begin
      account_order_write_q  <= account_order_write;
      account_exec_write_q   <= account_exec_write;
      position_order_write_q <= position_order_write;
      position_exec_write_q  <= position_exec_write;
    end
    account_order_index_q <= account_order_index;
    account_order_data_q <= account_order_data;
    account_exec_index_q <= account_exec_index;
    account_exec_data_q <= account_exec_data;
    position_order_index_q <= position_order_index;
    position_order_data_q <= position_order_data;
    position_exec_index_q <= position_exec_index;
    position_exec_data_q <= position_exec_data;
    position_exec_follow_q <= position_exec_follow;
  end

  // Tag reads at L. A tag written in this cycle is not in the read, so it is taken directly.
  assign order_tag_read = position_exec_write;
  assign exec_tag_read  = position_order_write;

  always_ff @(posedge clk) begin
    order_tag_bypass_q <= position_order_write_q && position_order_index_q == position_exec_index;
    order_tag_bypass_value_q <= order_tag_new;
    exec_tag_bypass_q <= position_exec_write_q && position_exec_index_q == position_order_index;
    exec_tag_bypass_value_q <= exec_tag_new;
  end

  // Tags of the rows written in this cycle
  logic order_tag_ram;
  logic exec_tag_ram;

  always_comb begin
    order_tag_seen = order_tag_bypass_q ? order_tag_bypass_value_q : order_tag_ram;
    exec_tag_new   = position_exec_follow_q ? order_tag_seen : !order_tag_seen;
    if (position_exec_write_q && position_exec_index_q == position_order_index_q) begin
      exec_tag_seen = exec_tag_new;
    end else begin
      exec_tag_seen = exec_tag_bypass_q ? exec_tag_bypass_value_q : exec_tag_ram;
    end
    order_tag_new = exec_tag_seen;
  end

  // Account ledger halves
  szp_ram_2r1w #(
      .DEPTH(NUM_ACCOUNTS),
      .WIDTH($bits(account_order_t)),
      .READ_AHEAD(1'b1)
  ) u_account_order (
      .clk(clk),
      .rst(rst),
      .rd_en_a(account_read[0]),
      .rd_addr_a(account_index[0]),
      .rd_data_a(account_order_read[0]),
      .rd_en_b(account_read[1]),
      .rd_addr_b(account_index[1]),
      .rd_data_b(account_order_read[1]),
      .wr_en(init_busy ? sweep_account : account_order_write_q),
      .wr_addr(init_busy ? sweep_row[ACCOUNT_INDEX_W-1:0] : account_order_index_q),
      .wr_data(init_busy ? '0 : account_order_data_q)
  );

  szp_ram_2r1w #(
      .DEPTH(NUM_ACCOUNTS),
      .WIDTH($bits(account_exec_t)),
      .READ_AHEAD(1'b1)
  ) u_account_exec (
      .clk(clk),
      .rst(rst),
      .rd_en_a(account_read[0]),
      .rd_addr_a(account_index[0]),
      .rd_data_a(account_exec_read[0]),
      .rd_en_b(account_read[1]),
      .rd_addr_b(account_index[1]),
      .rd_data_b(account_exec_read[1]),
      .wr_en(init_busy ? sweep_account : account_exec_write_q),
      .wr_addr(init_busy ? sweep_row[ACCOUNT_INDEX_W-1:0] : account_exec_index_q),
      .wr_data(init_busy ? '0 : account_exec_data_q)
  );

  // Positions ledger halves and their tag copies
  szp_ram_2r1w #(
      .DEPTH(NUM_HANDLES),
      .WIDTH($bits(position_order_row_t)),
      .READ_AHEAD(1'b1)
  ) u_position_order (
      .clk(clk),
      .rst(rst),
      .rd_en_a(position_read[0]),
      .rd_addr_a(position_index[0]),
      .rd_data_a(position_order_read[0]),
      .rd_en_b(position_read[1]),
      .rd_addr_b(position_index[1]),
      .rd_data_b(position_order_read[1]),
      .wr_en(init_busy || position_order_write_q),
      .wr_addr(init_busy ? sweep_row[POSITION_INDEX_W-1:0] : position_order_index_q),
      .wr_data(init_busy ? '0 : {order_tag_new, position_order_data_q})
  );

  szp_ram_2r1w #(
      .DEPTH(NUM_HANDLES),
      .WIDTH($bits(position_exec_row_t)),
      .READ_AHEAD(1'b1)
  ) u_position_exec (
      .clk(clk),
      .rst(rst),
      .rd_en_a(position_read[0]),
      .rd_addr_a(position_index[0]),
      .rd_data_a(position_exec_read[0]),
      .rd_en_b(position_read[1]),
      .rd_addr_b(position_index[1]),
      .rd_data_b(position_exec_read[1]),
      .wr_en(init_busy || position_exec_write_q),
      .wr_addr(init_busy ? sweep_row[POSITION_INDEX_W-1:0] : position_exec_index_q),
      .wr_data(init_busy ? '0 : {exec_tag_new, position_exec_data_q})
  );

  szp_ram_1r1w #(
      .DEPTH(NUM_HANDLES),
      .WIDTH(1)
  ) u_order_tag (
      .clk(clk),
      .rst(rst),
      .rd_en(order_tag_read),
      .rd_addr(position_exec_index),
      .rd_data(order_tag_ram),
      .wr_en(init_busy || position_order_write_q),
      .wr_addr(init_busy ? sweep_row[POSITION_INDEX_W-1:0] : position_order_index_q),
      .wr_data(init_busy ? 1'b0 : order_tag_new)
  );

  szp_ram_1r1w #(
      .DEPTH(NUM_HANDLES),
      .WIDTH(1)
  ) u_exec_tag (
      .clk(clk),
      .rst(rst),
      .rd_en(exec_tag_read),
      .rd_addr(position_order_index),
      .rd_data(exec_tag_ram),
      .wr_en(init_busy || position_exec_write_q),
      .wr_addr(init_busy ? sweep_row[POSITION_INDEX_W-1:0] : position_exec_index_q),
      .wr_data(init_busy ? 1'b0 : exec_tag_new)
  );

  // Register the rows before the lanes merge them, so that the macro read mux has a cycle
  // of its own
  always_ff @(posedge clk) begin
    account_order_row  <= account_order_read;
    account_exec_row   <= account_exec_read;
    position_order_row <= position_order_read;
    position_exec_row  <= position_exec_read;
  end

endmodule
