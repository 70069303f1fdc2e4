// Decision broadcast at the ledger stage L

interface szp_ledger_if (
    input logic clk
);
  import szp_pkg::*;

  logic slot_valid;
  logic [SESSION_W-1:0] session;
  logic ord_valid;
  logic ord_accept;
  reason_e ord_reason;
  logic exe_valid;

  modport decision(
      output slot_valid, output session, output ord_valid, output ord_accept,
      output ord_reason, output exe_valid
  );
  modport unit(
      input slot_valid, input session, input ord_valid, input ord_accept,
      input ord_reason, input exe_valid
  );
endinterface
