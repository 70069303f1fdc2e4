// Lookup results at stage S+3 and final positions index at L

interface szp_lookup_if (
    input logic clk
);
  import szp_pkg::*;

  // Order lane, stage S+3
  logic ord_instr_hit;
  logic [INSTRUMENT_INDEX_W-1:0] ord_instr_index;
  logic ord_coid_hit;
  logic [HANDLE_W-1:0] ord_coid_handle;
  logic [GEN_W-1:0] ord_coid_generation;
  logic ord_ai_hit;
  logic [AI_INDEX_W-1:0] ord_ai_index;

  // Order lane's instrument index and COID handle a cycle ahead, stage S+2
  logic [INSTRUMENT_INDEX_W-1:0] ord_instr_index_ahead;
  logic [HANDLE_W-1:0] ord_coid_handle_ahead;

  // Execution lane, stage S+3
  logic exe_ai_hit;
  logic [AI_INDEX_W-1:0] exe_ai_index;

  // Capacity verdicts per accept combination, stage S+9
  reason_e [3:0] ord_reason;
  logic exe_position_full;

  // Positions row written at L
  logic ord_ai_write_valid;
  logic [AI_INDEX_W-1:0] ord_ai_write_index;
  logic exe_ai_write_valid;
  logic [AI_INDEX_W-1:0] exe_ai_write_index;

  modport lookup(
      output ord_instr_hit, output ord_instr_index, output ord_instr_index_ahead,
      output ord_coid_hit, output ord_coid_handle, output ord_coid_generation,
      output ord_coid_handle_ahead,
      output ord_ai_hit, output ord_ai_index,
      output exe_ai_hit, output exe_ai_index,
      output ord_reason, output exe_position_full,
      output ord_ai_write_valid, output ord_ai_write_index,
      output exe_ai_write_valid, output exe_ai_write_index
  );
  modport user(
      input ord_instr_hit, input ord_instr_index, input ord_instr_index_ahead,
      input ord_coid_hit, input ord_coid_handle, input ord_coid_generation,
      input ord_coid_handle_ahead,
      input ord_ai_hit, input ord_ai_index,
      input exe_ai_hit, input exe_ai_index,
      input ord_reason, input exe_position_full,
      input ord_ai_write_valid, input ord_ai_write_index,
      input exe_ai_write_valid, input exe_ai_write_index
  );
endinterface
