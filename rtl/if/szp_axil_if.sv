// AXI4-Lite slave signals

interface szp_axil_if (
    input logic clk
);
  import szp_pkg::*;

  logic awvalid;
  logic awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic wvalid;
  logic wready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [AXIL_DATA_W/8-1:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic rvalid;
  logic rready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [1:0] rresp;

  modport master(
      output awvalid, input awready, output awaddr, output wvalid, input wready, output wdata,
      output wstrb, input bvalid, output bready, input bresp, output arvalid, input arready,
      output araddr, input rvalid, output rready, input rdata, input rresp
  );
  modport slave(
      input awvalid, output awready, input awaddr, input wvalid, output wready, input wdata,
      input wstrb, output bvalid, input bready, output bresp, input arvalid, output arready,
      input araddr, output rvalid, input rready, output rdata, output rresp
  );
endinterface
