// Testbench AXI4-Lite interface

interface szp_tb_axil_if (
    input logic   clk,
    input logic   rst,
    input longint cycle
);
  logic awvalid;
  logic awready;
  logic [15:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [15:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;

  modport master(
      input clk, rst, cycle, awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp,
      output awvalid, awaddr, wvalid, wdata, wstrb, bready, arvalid, araddr, rready
  );
endinterface
