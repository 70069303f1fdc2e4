// Decision checks

module szp_decision_chk
  import szp_pkg::*;
#(
    localparam int unsigned REASON_CODES = int'(REASON_CAPACITY_POSITIONS) + 1
) (
    input logic    clk,
    input logic    rst,
    input logic    slot_ord_valid,
    input logic    slot_gate_cancel,
    input logic    ledger_ord_valid,
    input logic    ledger_ord_accept,
    input reason_e ledger_ord_reason,
    input logic    handoff_valid,
    input logic    handoff_accept,
    input logic    send_valid,
    input logic    drop_valid,

    input logic    [3:0]                   ledger_refused,
    input logic    [3:0][REASON_CODES-1:1] ledger_set,
    input reason_e [3:0]                   ledger_lookup_reason
);

  logic [STAGE_HANDOFF:0] ord_shadow;
  logic [STAGE_HANDOFF:0] gate_shadow;

  // Shadow the order lane down the pipeline
  always_ff @(posedge clk) begin
    if (rst) begin
      ord_shadow  <= '0;
      gate_shadow <= '0;
    end else begin
      ord_shadow  <= {ord_shadow[STAGE_HANDOFF-1:0], slot_ord_valid};
      gate_shadow <= {gate_shadow[STAGE_HANDOFF-1:0], slot_ord_valid && slot_gate_cancel};
    end
  end

  // Check the ledger broadcast
  assert property (@(posedge clk) disable iff (rst) ledger_ord_valid == ord_shadow[STAGE_LEDGER-1])
  else $error("szp_decision_chk: order lane reached L at the wrong stage");

  assert property (@(posedge clk) disable iff (rst)
      ledger_ord_accept |-> ledger_ord_valid && ledger_ord_reason == REASON_NONE)
  else $error("szp_decision_chk: accept without a valid order or with a reason");

  assert property (@(posedge clk) disable iff (rst)
      ledger_ord_valid && !ledger_ord_accept |-> ledger_ord_reason != REASON_NONE)
  else $error("szp_decision_chk: reject without a reason");

  // Check that every refusal carries a known code, in the set or as the lookup code
  for (genvar combination = 0; combination < 4; combination++) begin : g_combination
    logic lookup_known;
    assign lookup_known = ledger_lookup_reason[combination] != REASON_NONE
        && int'(ledger_lookup_reason[combination]) < int'(REASON_CODES);

    assert property (@(posedge clk) disable iff (rst)
        ledger_ord_valid |-> ledger_refused[combination]
        == (ledger_set[combination] != '0 || lookup_known))
    else $error("szp_decision_chk: verdict reason outside the known codes");
  end

  // Check the hand-off follows L by one cycle
  assert property (@(posedge clk) disable iff (rst)
      handoff_valid == (ord_shadow[STAGE_HANDOFF-1] && !gate_shadow[STAGE_HANDOFF-1]))
  else $error("szp_decision_chk: hand-off at the wrong stage");

  // Check that every gate cancel is either sent or dropped, once
  assert property (@(posedge clk) disable iff (rst)
      drop_valid |-> gate_shadow[STAGE_LEDGER-1] && !ledger_ord_accept)
  else $error("szp_decision_chk: gate cancel dropped without a refusal at L");

  assert property (@(posedge clk) disable iff (rst)
      gate_shadow[STAGE_LEDGER-1] && !ledger_ord_accept |-> drop_valid)
  else $error("szp_decision_chk: refused gate cancel not returned");

  assert property (@(posedge clk) disable iff (rst)
      send_valid |-> gate_shadow[STAGE_HANDOFF-1] && !handoff_valid)
  else $error("szp_decision_chk: gate cancel sent outside its hand-off");

  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) && handoff_valid |-> handoff_accept == $past(
      ledger_ord_accept
  ))
  else $error("szp_decision_chk: hand-off accept differs from L");

endmodule

bind szp_decision szp_decision_chk u_decision_chk (
    .clk                 (clk),
    .rst                 (rst),
    .slot_ord_valid      (slot.ord_valid),
    .slot_gate_cancel    (slot.ord.flags[FLAG_GATE_CANCEL]),
    .ledger_ord_valid    (ledger.ord_valid),
    .ledger_ord_accept   (ledger.ord_accept),
    .ledger_ord_reason   (ledger.ord_reason),
    .handoff_valid       (handoff.valid),
    .handoff_accept      (handoff.accept),
    .send_valid          (gate_cancel.send_valid),
    .drop_valid          (gate_cancel.drop_valid),
    .ledger_refused      (ledger_refused),
    .ledger_set          (ledger_set),
    .ledger_lookup_reason(ledger_lookup_reason)
);
