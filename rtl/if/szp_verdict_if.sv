// Check verdicts at stage S+9, one reason per accept combination
//
// Combination index c = {accept of the slot two ahead, accept of the slot one ahead}.

interface szp_verdict_if (
    input logic clk
);
  import szp_pkg::*;

  reason_e [3:0] reason;

  modport checker_port(output reason);
  modport decision(input reason);
endinterface
