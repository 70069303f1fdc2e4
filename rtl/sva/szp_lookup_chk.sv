// Lookup unit checks

module szp_lookup_chk
  import szp_pkg::*;
#(
    parameter int unsigned NUM_HANDLES = 65536,
    parameter int unsigned MAX_COMMAND_CYCLES = 512
) (
    input logic clk,
    input logic rst,
    input logic init_busy,
    input logic slot_valid,
    input logic ord_valid,
    input logic exe_valid,
    input logic ledger_ord_valid,
    input logic req_valid,
    input logic req_ready,
    input logic resp_valid,
    input reason_e [3:0] ord_reason,
    input logic ord_write_valid,
    input logic [AI_INDEX_W-1:0] ord_write_index,
    input logic exe_write_valid,
    input logic [AI_INDEX_W-1:0] exe_write_index,
    input logic order_look,
    input logic [TYPE_W-1:0] order_type,
    input logic coid_plan,
    input logic ai_allocate,
    input logic [INSTRUMENT_INDEX_W-1:0] instr_index,
    input logic [INSTRUMENT_INDEX_W-1:0] instr_index_ahead
);

  localparam int unsigned INIT_CYCLES = NUM_HANDLES + 4;

  logic outstanding;
  int unsigned waited;
  int unsigned busy_cycles;

  // Track the command in progress
  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= 1'b0;
      waited <= 0;
    end else begin
      if (req_valid && req_ready) outstanding <= 1'b1;
      else if (resp_valid) outstanding <= 1'b0;
      waited <= outstanding ? waited + 1 : 0;
    end
  end

  // Carry cancels to L
  logic [STAGE_LEDGER:1] cancel_stage;

  always_ff @(posedge clk) begin
    if (rst) cancel_stage <= '0;
    else cancel_stage <= {cancel_stage[STAGE_LEDGER-1:1], order_look && order_type == TYPE_CANCEL};
  end

  // Count the sweep
  always_ff @(posedge clk) begin
    if (rst) busy_cycles <= 0;
    else if (init_busy) busy_cycles <= busy_cycles + 1;
  end

  // Sweep runs once, for its stated length
  assert property (@(posedge clk) disable iff (rst) !init_busy |=> !init_busy);
  assert property (@(posedge clk) disable iff (rst) $fell(init_busy) |-> busy_cycles == INIT_CYCLES)
  else $error("szp_lookup: sweep took %0d cycles", busy_cycles);

  // No record and no command while the tables are swept
  assert property (@(posedge clk) disable iff (rst)
      init_busy |-> !(slot_valid && (ord_valid || exe_valid)) && !req_ready);
  assert property (@(posedge clk) disable iff (rst) init_busy |-> !ledger_ord_valid);

  // One response per request, in bounded time
  assert property (@(posedge clk) disable iff (rst) resp_valid |-> outstanding);
  assert property (@(posedge clk) disable iff (rst) outstanding |-> !req_ready);
  assert property (@(posedge clk) disable iff (rst) waited < MAX_COMMAND_CYCLES)
  else $error("szp_lookup: command waited %0d cycles", waited);
  assert property (@(posedge clk) disable iff (rst) req_valid && !req_ready |=> req_valid);

  // Only capacity verdicts leave the unit
  for (genvar combination = 0; combination < 4; combination++) begin : g_reason
    assert property (@(posedge clk) disable iff (rst)
        ord_reason[combination] == REASON_NONE
        || ord_reason[combination] == REASON_CAPACITY_COID
        || ord_reason[combination] == REASON_CAPACITY_POSITIONS);
  end

  // A cancel, a gate cancel with its zero COID included, changes no table
  assert property (@(posedge clk) disable iff (rst)
      cancel_stage[STAGE_LEDGER] |-> !coid_plan && !ai_allocate)
  else $error("szp_lookup: a cancel changed a table");

  // Rows written at L are in range
  assert property (@(posedge clk) disable iff (rst)
      ord_write_valid |-> 32'(ord_write_index) < NUM_HANDLES);
  assert property (@(posedge clk) disable iff (rst)
      exe_write_valid |-> 32'(exe_write_index) < NUM_HANDLES);

  // The instrument index given a cycle ahead is the one the lane returns next
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> instr_index == $past(
      instr_index_ahead
  ));

endmodule

bind szp_lookup szp_lookup_chk #(
    .NUM_HANDLES(NUM_HANDLES)
) u_lookup_chk (
    .clk             (clk),
    .rst             (rst),
    .init_busy       (init_busy),
    .slot_valid      (slot.slot_valid),
    .ord_valid       (slot.ord_valid),
    .exe_valid       (slot.exe_valid),
    .ledger_ord_valid(ledger.ord_valid),
    .req_valid       (cmd.req_valid),
    .req_ready       (cmd.req_ready),
    .resp_valid      (cmd.resp_valid),
    .ord_reason      (lookup.ord_reason),
    .ord_write_valid (lookup.ord_ai_write_valid),
    .ord_write_index (lookup.ord_ai_write_index),
    .exe_write_valid (lookup.exe_ai_write_valid),
    .exe_write_index (lookup.exe_ai_write_index),
    .order_look      (order_look),
    .order_type      (slot.ord.msg_type),
    .coid_plan       (u_coid.stage_plan[szp_pkg::STAGE_LEDGER].valid),
    .ai_allocate     (u_ai.pop_second),
    .instr_index     (lookup.ord_instr_index),
    .instr_index_ahead(lookup.ord_instr_index_ahead)
);
