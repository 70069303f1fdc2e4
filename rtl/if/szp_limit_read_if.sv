// Versioned limit table read port, two-cycle latency

interface szp_limit_read_if #(
    parameter int unsigned INDEX_W = 16
) (
    input logic clk
);
  import szp_pkg::*;

  logic rd_en;
  logic [INDEX_W-1:0] rd_index;
  logic [EPOCH_W-1:0] rd_epoch;
  logic [LIMIT_ENTRY_W-1:0] rd_data;

  modport reader(output rd_en, output rd_index, output rd_epoch, input rd_data);
  modport observer(input rd_en, input rd_index, input rd_epoch, input rd_data);
  modport table_port(input rd_en, input rd_index, input rd_epoch, output rd_data);
endinterface
