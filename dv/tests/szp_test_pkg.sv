// Top-level tests

package szp_test_pkg;
  import szp_pkg::*;
  import szp_model_pkg::*;
  import szp_tb_pkg::*;

  `include "szp_test_base.svh"
  `include "szp_test_orders.svh"
  `include "szp_test_checks.svh"
  `include "szp_test_framing.svh"
  `include "szp_test_epochs.svh"
  `include "szp_test_corners.svh"
  `include "szp_test_capacity.svh"
  `include "szp_test_positions.svh"
  `include "szp_test_system.svh"
  `include "szp_test_traffic.svh"
  `include "szp_test_models.svh"
  `include "szp_test_kill.svh"
  `include "szp_test_reset.svh"
  `include "szp_test_races.svh"
  `include "szp_test_rate.svh"
  `include "szp_test_audit.svh"
  `include "szp_test_coverage.svh"
  `include "szp_test_registers.svh"
  `include "szp_test_references.svh"
  `include "szp_test_sweep.svh"
  `include "szp_test_ahead.svh"
  `include "szp_test_readback.svh"
  `include "szp_test_collar.svh"
  `include "szp_test_ledgers.svh"
  `include "szp_test_kill_commits.svh"
  `include "szp_test_held_commands.svh"
  `include "szp_test_entry_ends.svh"
  `include "szp_test_gross_range.svh"
  `include "szp_test_net_range.svh"
  `include "szp_test_open_totals.svh"
  `include "szp_test_catalog.svh"
endpackage
