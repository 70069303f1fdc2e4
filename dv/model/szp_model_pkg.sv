// Reference model

package szp_model_pkg;
  import szp_pkg::*;

  typedef logic signed [127:0] wide_t;
  typedef longint unsigned u64_t;

  // Signed copies of the package timing constants for cycle arithmetic
  localparam longint LATENCY = longint'(DECISION_LATENCY);
  localparam longint SPACING = longint'(RECORD_SPACING);
  localparam longint COMMIT_LAG = longint'(COMMIT_DELAY);
  localparam longint STAGE_HOLD = longint'(STAGING_HOLD);
  localparam longint LEDGER_STAGE = longint'(STAGE_LEDGER);

  typedef enum int {
    KIND_ORDER,
    KIND_EXEC,
    KIND_REF,
    KIND_GATE_CANCEL
  } kind_e;

  `include "szp_model_txn.svh"
  `include "szp_model_hash.svh"
  `include "szp_model_limits.svh"
  `include "szp_model_registers.svh"
  `include "szp_model_kill.svh"
  `include "szp_model_rate.svh"
  `include "szp_model_gate.svh"
endpackage
