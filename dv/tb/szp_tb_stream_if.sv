// Testbench stream interface

interface szp_tb_stream_if (
    input logic   clk,
    input logic   rst,
    input longint cycle
);
  logic tvalid;
  logic tready;
  logic [63:0] tdata;
  logic [7:0] tkeep;
  logic tlast;

  modport source(input clk, rst, cycle, tready, output tvalid, tdata, tkeep, tlast);
  modport sink(input clk, rst, cycle, tvalid, tdata, tkeep, tlast, output tready);
  modport monitor(input clk, rst, cycle, tvalid, tready, tdata, tkeep, tlast);
endinterface
