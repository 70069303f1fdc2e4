// One-read one-write RAM checks

module szp_ram_1r1w_checker #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    parameter  bit          READ_AHEAD = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [ WIDTH-1:0] rd_data,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data
);

  // Skip the first edge, where the driving registers still hold power-up values
  bit armed;
  always_ff @(posedge clk) armed <= 1'b1;

  // Check read port
  assert property (@(posedge clk) armed |-> !$isunknown(rd_en) && !$isunknown(wr_en))
  else $error("szp_ram_1r1w: enable is unknown");

  assert property (@(posedge clk) armed && rd_en |-> !$isunknown(rd_addr) && 32'(rd_addr) < DEPTH)
  else $error("szp_ram_1r1w: read address %0d unknown or out of range", rd_addr);

  // Check write port
  assert property (@(posedge clk) armed && wr_en |-> !$isunknown(wr_addr) && 32'(wr_addr) < DEPTH)
  else $error("szp_ram_1r1w: write address %0d unknown or out of range", wr_addr);

  assert property (@(posedge clk) armed && wr_en |-> !$isunknown(wr_data))
  else $error("szp_ram_1r1w: write data has unknown bits");

  // Check a read that reaches the tiles in the cycle after a write of its row, unless reset
  // dropped the write
  if (READ_AHEAD) begin : g_ahead
    assert property (@(posedge clk) armed && wr_en && !rst && rd_en && rd_addr == wr_addr
        |=> ##1 rd_data == $past(wr_data, 2))
    else $error("szp_ram_1r1w: read after a write of row %0d missed the new data", $past(rd_addr));
  end else begin : g_direct
    assert property (@(posedge clk) armed && $past(
        wr_en && !rst
    ) && rd_en && rd_addr == $past(
        wr_addr
    ) |=> rd_data == $past(
        wr_data, 2
    ))
    else $error("szp_ram_1r1w: read after a write of row %0d missed the new data", $past(rd_addr));
  end

endmodule
