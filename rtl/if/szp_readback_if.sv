// Table readback request and response

interface szp_readback_if (
    input logic clk
);
  import szp_pkg::*;

  localparam logic [1:0] TABLE_ACCOUNT_LEDGER = 2'd0;
  localparam logic [1:0] TABLE_POSITION_LEDGER = 2'd1;
  localparam logic [1:0] TABLE_ORDER_STATE = 2'd2;
  localparam logic [1:0] TABLE_COUNTERS = 2'd3;

  logic req_valid;
  logic req_ready;
  logic [1:0] req_table;
  logic [31:0] req_index;
  logic [INSTRUMENT_ID_W-1:0] req_key;
  logic resp_valid;
  logic resp_hit;
  logic [511:0] resp_data;

  // Responses come from the unit that owns the table and are merged at the top

  modport requester(
      output req_valid, input req_ready, output req_table, output req_index, output req_key,
      input resp_valid, input resp_hit, input resp_data
  );
  modport injector(
      input req_valid, output req_ready, input req_table, input req_index, input req_key
  );
  modport responder(output resp_valid, output resp_hit, output resp_data);
endinterface
