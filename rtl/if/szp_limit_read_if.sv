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

  // Next cycle's rd_en and rd_index, taken by a table that reads from registers
  logic ahead_en;
  logic [INDEX_W-1:0] ahead_index;

  modport reader(
      output rd_en, output rd_index, output rd_epoch, input rd_data,
      output ahead_en, output ahead_index
  );
  modport observer(
      input rd_en, input rd_index, input rd_epoch, input rd_data,
      input ahead_en, input ahead_index
  );
  modport table_port(
      input rd_en, input rd_index, input rd_epoch, output rd_data,
      input ahead_en, input ahead_index
  );
endinterface
