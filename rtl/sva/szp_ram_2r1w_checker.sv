// Two-read one-write RAM checks

module szp_ram_2r1w_checker #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    parameter  bit          READ_AHEAD = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst,
    input logic              rd_en_a,
    input logic [ADDR_W-1:0] rd_addr_a,
    input logic [ WIDTH-1:0] rd_data_a,
    input logic              rd_en_b,
    input logic [ADDR_W-1:0] rd_addr_b,
    input logic [ WIDTH-1:0] rd_data_b,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data
);

  // Skip the first edge, where the driving registers still hold power-up values
  bit armed;
  always_ff @(posedge clk) armed <= 1'b1;

  // Check enables
  assert property (@(posedge clk) armed |-> !$isunknown(
      rd_en_a
  ) && !$isunknown(
      rd_en_b
  ) && !$isunknown(
      wr_en
  ))
  else $error("szp_ram_2r1w: enable is unknown");

  // Check read ports
  assert property (@(posedge clk) armed && rd_en_a |-> !$isunknown(
      rd_addr_a
  ) && 32'(rd_addr_a) < DEPTH)
  else $error("szp_ram_2r1w: read address a %0d unknown or out of range", rd_addr_a);

  assert property (@(posedge clk) armed && rd_en_b |-> !$isunknown(
      rd_addr_b
  ) && 32'(rd_addr_b) < DEPTH)
  else $error("szp_ram_2r1w: read address b %0d unknown or out of range", rd_addr_b);

  // Check write port
  assert property (@(posedge clk) armed && wr_en |-> !$isunknown(wr_addr) && 32'(wr_addr) < DEPTH)
  else $error("szp_ram_2r1w: write address %0d unknown or out of range", wr_addr);

  assert property (@(posedge clk) armed && wr_en |-> !$isunknown(wr_data))
  else $error("szp_ram_2r1w: write data has unknown bits");

  // Check reads that reach the tiles in the cycle after a write of their row, unless reset
  // dropped the write
  if (READ_AHEAD) begin : g_ahead
    assert property (@(posedge clk) armed && wr_en && !rst && rd_en_a && rd_addr_a == wr_addr
        |=> ##1 rd_data_a == $past(wr_data, 2))
    else
      $error("szp_ram_2r1w: read a after a write of row %0d missed the new data", $past(rd_addr_a));

    assert property (@(posedge clk) armed && wr_en && !rst && rd_en_b && rd_addr_b == wr_addr
        |=> ##1 rd_data_b == $past(wr_data, 2))
    else
      $error("szp_ram_2r1w: read b after a write of row %0d missed the new data", $past(rd_addr_b));
  end else begin : g_direct
    assert property (@(posedge clk) armed && $past(
        wr_en && !rst
    ) && rd_en_a && rd_addr_a == $past(
        wr_addr
    ) |=> rd_data_a == $past(
        wr_data, 2
    ))
    else
      $error("szp_ram_2r1w: read a after a write of row %0d missed the new data", $past(rd_addr_a));

    assert property (@(posedge clk) armed && $past(
        wr_en && !rst
    ) && rd_en_b && rd_addr_b == $past(
        wr_addr
    ) |=> rd_data_b == $past(
        wr_data, 2
    ))
    else
      $error("szp_ram_2r1w: read b after a write of row %0d missed the new data", $past(rd_addr_b));
  end

endmodule
