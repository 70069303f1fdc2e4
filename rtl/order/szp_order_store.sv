// Order state storage and its clear after reset

module szp_order_store
  import szp_pkg::*;
  import szp_order_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 65536,
    localparam int unsigned INDEX_W = (NUM_HANDLES > 1) ? $clog2(NUM_HANDLES) : 1
) (
    input logic clk,
    input logic rst,

    // Order lane read, presented a cycle ahead
    input logic order_rd_en,
    input logic [INDEX_W-1:0] order_rd_index,
    output order_half_t order_rd_order,
    output exec_half_t order_rd_exec,

    // Execution lane read
    input logic exec_rd_en,
    input logic [INDEX_W-1:0] exec_rd_index,
    output order_half_t exec_rd_order,
    output exec_half_t exec_rd_exec,

    // Writes at L; allocation does not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input order_write_t order_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input exec_write_t  exec_write,

    output logic busy
);
  logic sweep_busy;
  logic [INDEX_W-1:0] sweep_index;
  logic order_wr_en;
  logic [INDEX_W-1:0] order_wr_index;
  order_half_t order_wr_row;
  logic exec_wr_en;
  logic [INDEX_W-1:0] exec_wr_index;
  exec_half_t exec_wr_row;

  // Handles below NUM_HANDLES need only the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [INDEX_W-1:0] index_of(input logic [HANDLE_W-1:0] handle);
    return handle[INDEX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Order half and execution half, one array per lane. The order lane presents its read a
  // cycle ahead, so its arrays take the read from register copies. The execution lane reads
  // at S from the slot and keeps the direct read.
  szp_ram_1r1w #(
      .DEPTH     (NUM_HANDLES),
      .WIDTH     ($bits(order_half_t)),
      .READ_AHEAD(1'b1)
  ) u_order_half_order_lane (
      .clk    (clk),
      .rst    (rst),
      .rd_en  (order_rd_en),
      .rd_addr(order_rd_index),
      .rd_data(order_rd_order),
      .wr_en  (order_wr_en),
      .wr_addr(order_wr_index),
      .wr_data(order_wr_row)
  );

  szp_ram_1r1w #(
      .DEPTH(NUM_HANDLES),
      .WIDTH($bits(order_half_t))
  ) u_order_half_exec_lane (
      .clk    (clk),
      .rst    (rst),
      .rd_en  (exec_rd_en),
      .rd_addr(exec_rd_index),
      .rd_data(exec_rd_order),
      .wr_en  (order_wr_en),
      .wr_addr(order_wr_index),
      .wr_data(order_wr_row)
  );

  szp_ram_1r1w #(
      .DEPTH     (NUM_HANDLES),
      .WIDTH     ($bits(exec_half_t)),
      .READ_AHEAD(1'b1)
  ) u_exec_half_order_lane (
      .clk    (clk),
      .rst    (rst),
      .rd_en  (order_rd_en),
      .rd_addr(order_rd_index),
      .rd_data(order_rd_exec),
      .wr_en  (exec_wr_en),
      .wr_addr(exec_wr_index),
      .wr_data(exec_wr_row)
  );

  szp_ram_1r1w #(
      .DEPTH(NUM_HANDLES),
      .WIDTH($bits(exec_half_t))
  ) u_exec_half_exec_lane (
      .clk    (clk),
      .rst    (rst),
      .rd_en  (exec_rd_en),
      .rd_addr(exec_rd_index),
      .rd_data(exec_rd_exec),
      .wr_en  (exec_wr_en),
      .wr_addr(exec_wr_index),
      .wr_data(exec_wr_row)
  );

  // Clear every row after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      sweep_busy  <= 1'b1;
      sweep_index <= '0;
    end else if (sweep_busy) begin
      sweep_index <= sweep_index + 1'b1;
      if (32'(sweep_index) == NUM_HANDLES - 1) sweep_busy <= 1'b0;
    end
  end

  assign busy = sweep_busy;

  assign order_wr_en = sweep_busy || order_write.valid;
  assign order_wr_index = sweep_busy ? sweep_index : index_of(order_write.handle);
  assign order_wr_row = sweep_busy ? '0 : order_write.row;
  assign exec_wr_en = sweep_busy || exec_write.valid;
  assign exec_wr_index = sweep_busy ? sweep_index : index_of(exec_write.handle);
  assign exec_wr_row = sweep_busy ? '0 : exec_write.row;

endmodule
