// Gate-cancel path between kill, issue, decision and egress

interface szp_gate_cancel_if #(
    parameter int unsigned NUM_SESSIONS = 4
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk
    /* verilator lint_on UNUSEDSIGNAL */
);
  import szp_pkg::*;

  // Head of each session's match buffer, offered to the slot issue
  logic [NUM_SESSIONS-1:0] offer_valid;
  logic [NUM_SESSIONS-1:0][HANDLE_W-1:0] offer_handle;
  logic [NUM_SESSIONS-1:0][GEN_W-1:0] offer_generation;
  logic [NUM_SESSIONS-1:0][ACCOUNT_FIELD_W-1:0] offer_account;
  logic [NUM_SESSIONS-1:0] take;

  // Gate cancel refused by the order verdict at L
  logic drop_valid;
  logic [SESSION_W-1:0] drop_session;

  // Accepted gate cancel at the hand-off
  logic send_valid;
  logic [SESSION_W-1:0] send_session;
  order_rec_t send_rec;

  // First beat of a gate cancel loaded on m_ord
  logic [NUM_SESSIONS-1:0] started;

  modport kill(
      output offer_valid,
      output offer_handle,
      output offer_generation,
      output offer_account,
      input take,
      input drop_valid,
      input drop_session,
      input started
  );
  modport issue(
      input offer_valid,
      input offer_handle,
      input offer_generation,
      input offer_account,
      output take
  );
  modport decision(
      output drop_valid,
      output drop_session,
      output send_valid,
      output send_session,
      output send_rec
  );
  modport egress(input send_valid, input send_session, input send_rec, output started);
endinterface
