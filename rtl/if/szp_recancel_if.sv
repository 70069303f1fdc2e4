// Refused cancel of a live order, from the order table to the kill unit

interface szp_recancel_if (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk
    /* verilator lint_on UNUSEDSIGNAL */
);
  import szp_pkg::*;

  // Report that refused a cancel or a replace and left its order live with no
  // cancel pending, one cycle after its ledger stage, and whether it refused a
  // cancel
  logic valid;
  logic cancel;
  logic [SESSION_W-1:0] session;
  logic [ACCOUNT_FIELD_W-1:0] account;
  logic [HANDLE_W-1:0] handle;
  logic [GEN_W-1:0] generation;
  logic [STAMP_W-1:0] launch;

  modport order(
      output valid,
      output cancel,
      output session,
      output account,
      output handle,
      output generation,
      output launch
  );
  modport kill(
      input valid,
      input cancel,
      input session,
      input account,
      input handle,
      input generation,
      input launch
  );
endinterface
