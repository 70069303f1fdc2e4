// One-port RAM checks

module szp_ram_1rw_checker #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    parameter  bit          READ_AHEAD = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wdata,
    input logic [ WIDTH-1:0] rdata
);

  // Skip the first edge, where the driving registers still hold power-up values
  bit armed;
  always_ff @(posedge clk) armed <= 1'b1;

  // Check controls and addresses
  assert property (@(posedge clk) armed |-> !$isunknown(en))
  else $error("szp_ram_1rw: enable is unknown");

  assert property (@(posedge clk) armed && en |-> !$isunknown(we) && !$isunknown(addr))
  else $error("szp_ram_1rw: write enable or address is unknown");

  assert property (@(posedge clk) armed && en |-> 32'(addr) < DEPTH)
  else $error("szp_ram_1rw: address %0d out of range", addr);

  // Check write data
  assert property (@(posedge clk) armed && en && we |-> !$isunknown(wdata))
  else $error("szp_ram_1rw: write data has unknown bits");

  // Check a read in the cycle after a write of its row, unless reset dropped the write
  if (READ_AHEAD) begin : g_ahead
    assert property (@(posedge clk) armed && $past(
        en && we && !rst
    ) && en && !we && addr == $past(
        addr
    ) |=> ##1 rdata == $past(
        wdata, 3
    ))
    else $error("szp_ram_1rw: read after a write of row %0d missed the new data", $past(addr));
  end else begin : g_direct
    assert property (@(posedge clk) armed && $past(
        en && we && !rst
    ) && en && !we && addr == $past(
        addr
    ) |=> rdata == $past(
        wdata, 2
    ))
    else $error("szp_ram_1rw: read after a write of row %0d missed the new data", $past(addr));
  end

endmodule
