// Instrument table command and result

interface szp_cmd_if (
    input logic clk
);
  import szp_pkg::*;

  localparam logic [1:0] OP_INSERT = 2'd1;
  localparam logic [1:0] OP_DELETE = 2'd2;
  localparam logic [1:0] OP_FIND = 2'd3;

  localparam logic [2:0] STATUS_SUCCESS = 3'd0;
  localparam logic [2:0] STATUS_DUPLICATE = 3'd1;
  localparam logic [2:0] STATUS_FULL = 3'd2;
  localparam logic [2:0] STATUS_NOT_FOUND = 3'd3;
  localparam logic [2:0] STATUS_BAD_INDEX = 3'd4;

  logic req_valid;
  logic req_ready;
  logic [1:0] req_op;
  logic [INSTRUMENT_ID_W-1:0] req_id;
  logic [INSTRUMENT_INDEX_W-1:0] req_index;
  logic resp_valid;
  logic [2:0] resp_status;
  logic [INSTRUMENT_INDEX_W-1:0] resp_index;

  modport requester(
      output req_valid, input req_ready, output req_op, output req_id, output req_index,
      input resp_valid, input resp_status, input resp_index
  );
  modport responder(
      input req_valid, output req_ready, input req_op, input req_id, input req_index,
      output resp_valid, output resp_status, output resp_index
  );
endinterface
