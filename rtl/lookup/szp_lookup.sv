// Lookup unit

module szp_lookup
  import szp_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS = 32768,
    parameter int unsigned NUM_HANDLES = 65536
) (
    input logic clk,
    input logic rst,
    szp_slot_if.lookup slot,
    szp_ledger_if.unit ledger,
    szp_order_ctx_if.user order_ctx,
    szp_exec_delta_if.user exec_delta,
    szp_hash_update_if.lookup hash_update,
    szp_cmd_if.responder cmd,
    szp_lookup_if.lookup lookup,
    output logic init_busy
);

  localparam int unsigned INIT_W = $clog2(NUM_HANDLES) + 1;
  localparam int unsigned PRIME_CYCLES = 4;
  localparam int unsigned INIT_CYCLES = NUM_HANDLES + PRIME_CYCLES;

  // Sweep every table after reset
  logic [INIT_W-1:0] init_count;
  logic init_valid;

  always_ff @(posedge clk) begin
    if (rst) init_count <= '0;
    else if (init_busy) init_count <= init_count + 1'b1;
  end

  assign init_valid = 32'(init_count) < NUM_HANDLES;
  assign init_busy  = 32'(init_count) < INIT_CYCLES;

  // Lanes of the slot
  logic order_look;
  logic exe_look;
  logic order_new;
  logic order_allocates;
  logic readback_look;
  logic [ACCOUNT_FIELD_W+INSTRUMENT_ID_W-1:0] order_pair;

  // Gate cancels name their order by handle, so they leave the tables alone. They come from the
  // kill unit in the slot itself and cannot be read ahead.
  always_comb begin
    order_look = slot.slot_valid && slot.ord_valid && slot.ord_reason == REASON_NONE && !init_busy
        && !slot.ord.flags[FLAG_GATE_CANCEL];
    exe_look = slot.slot_valid && slot.exe_valid && slot.exe_reason == REASON_NONE && !init_busy;
    order_new = slot.ord.msg_type == TYPE_NEW;
    order_allocates = slot.ord.msg_type == TYPE_NEW || slot.ord.msg_type == TYPE_REPLACE;

    // Look up a positions readback on the order lane, without allocating
    readback_look = slot.slot_valid && slot.rb_valid && !slot.ord_valid
        && slot.rb_table == 2'd1 && !init_busy;
    order_pair = readback_look ? {slot.rb_index[ACCOUNT_FIELD_W-1:0], slot.rb_key}
        : {slot.ord.account, slot.ord.instrument};
    if (readback_look) order_allocates = 1'b0;
  end

  // Keys of the next slot
  logic readback_ahead;

  assign readback_ahead = slot.ahead_rb_valid && slot.ahead_rb_table == 2'd1;

  // Instruments
  szp_lookup_instr #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .INIT_W(INIT_W)
  ) u_instr (
      .clk         (clk),
      .rst         (rst),
      .init_valid  (init_valid),
      .init_index  (init_count),
      .init_busy   (init_busy),
      .look_valid  (order_look),
      .look_key    (slot.ord.instrument),
      .ahead_valid (slot.ahead_ord_valid),
      .ahead_key   (slot.ahead_ord_instrument),
      .result_hit  (lookup.ord_instr_hit),
      .result_value(lookup.ord_instr_index),
      .result_value_ahead(lookup.ord_instr_index_ahead),
      .req_valid   (cmd.req_valid),
      .req_ready   (cmd.req_ready),
      .req_op      (cmd.req_op),
      .req_id      (cmd.req_id),
      .req_index   (cmd.req_index),
      .resp_valid  (cmd.resp_valid),
      .resp_status (cmd.resp_status),
      .resp_index  (cmd.resp_index),
      .command_waiting(slot.command_waiting)
  );

  // Client order IDs
  reason_e [3:0] coid_verdict;

  szp_lookup_coid #(
      .NUM_HANDLES(NUM_HANDLES)
  ) u_coid (
      .clk         (clk),
      .rst         (rst),
      .init_valid  (init_valid),
      .init_index  (init_count[INIT_W-2:0]),
      .look_valid  (order_look),
      .look_new    (order_new),
      .look_key    ({slot.session, slot.ord.coid}),
      .ahead_valid (slot.ahead_ord_valid),
      .ahead_key   ({slot.ahead_session, slot.ahead_ord_coid}),
      .result_hit  (lookup.ord_coid_hit),
      .result_value({lookup.ord_coid_handle, lookup.ord_coid_generation}),
      .result_handle_ahead(lookup.ord_coid_handle_ahead),
      .verdict     (coid_verdict),
      .accept      (ledger.ord_accept),
      .accept_value({order_ctx.handle, order_ctx.generation}),
      .delete_valid(hash_update.coid_delete_valid),
      .delete_value({hash_update.coid_delete_handle, hash_update.coid_delete_generation}),
      .delete_key  ({hash_update.coid_delete_session, hash_update.coid_delete_coid})
  );

  // Positions
  reason_e [3:0] ai_verdict;
  logic [1:0] ai_hit;
  logic [1:0][AI_INDEX_W-1:0] ai_index;
  logic [1:0] ai_write_valid;
  logic [1:0][AI_INDEX_W-1:0] ai_write_index;

  szp_lookup_ai #(
      .NUM_HANDLES(NUM_HANDLES)
  ) u_ai (
      .clk(clk),
      .rst(rst),
      .init_valid(init_valid),
      .init_index(init_count[INIT_W-2:0]),
      .look_valid({exe_look, order_look || readback_look}),
      .look_key({{slot.exe.account, slot.exe.instrument}, order_pair}),
      .order_allocates(order_allocates),
      .ahead_valid({slot.ahead_exe_valid, slot.ahead_ord_valid}),
      .ahead_key({{slot.ahead_exe_account, slot.ahead_exe_instrument},
                  {slot.ahead_ord_account, slot.ahead_ord_instrument}}),
      .ahead_readback(readback_ahead),
      .ahead_readback_key({slot.ahead_rb_account, slot.ahead_rb_key}),
      .exe_fill(exec_delta.fill),
      .result_hit(ai_hit),
      .result_index(ai_index),
      .verdict(ai_verdict),
      .exe_full(lookup.exe_position_full),
      .accept(ledger.ord_accept),
      .free_valid(hash_update.ai_free_valid),
      .free_index(hash_update.ai_free_index),
      .free_key({hash_update.ai_free_account, hash_update.ai_free_instrument}),
      .write_valid(ai_write_valid),
      .write_index(ai_write_index)
  );

  assign lookup.ord_ai_hit = ai_hit[0];
  assign lookup.ord_ai_index = ai_index[0];
  assign lookup.exe_ai_hit = ai_hit[1];
  assign lookup.exe_ai_index = ai_index[1];
  assign lookup.ord_ai_write_valid = ai_write_valid[0];
  assign lookup.ord_ai_write_index = ai_write_index[0];
  assign lookup.exe_ai_write_valid = ai_write_valid[1];
  assign lookup.exe_ai_write_index = ai_write_index[1];

  // Merge capacity verdicts, the lower code first
  always_comb begin
    for (int unsigned combination = 0; combination < 4; combination++) begin
      lookup.ord_reason[combination] = (coid_verdict[combination] != REASON_NONE)
          ? coid_verdict[combination] : ai_verdict[combination];
    end
  end

endmodule
