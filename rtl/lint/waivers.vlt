// Lint waivers, each with its reason above it
`verilator_config

// The package holds the shared constants of every build and of the register
// header; the small, large and tiny sizes and the codes of units not in this
// release are not all referenced in one build
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/szp_pkg.sv"

// Every interface takes the clock so that bound checkers can sample it;
// interfaces without a checker leave it unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv" -match "*'clk'*"

// The ledger broadcast and the slot carry fields that every unit may sample;
// no unit of either build needs these three
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/szp_ledger_if.sv" -match "*'slot_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/szp_ledger_if.sv" -match "*'exe_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/szp_slot_if.sv" -match "*'exe_launch'*"

// The reference framer stamps an epoch that reference prices do not use, and
// limit indices are 16 bits wide while the largest table needs 15
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/szp_rec_if.sv" -match "*'epoch'*"

// Only order and execution records are looked up, so nothing reads ahead of a
// reference record
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/szp_rec_if.sv" -match "*'ahead'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/szp_limit_read_if.sv" -match "*'rd_index'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/szp_limit_read_if.sv" -match "*'ahead_index'*"

// Command codes are defined in the interface for both of its sides
lint_off -rule UNUSEDPARAM -file "*rtl/if/*.sv"

// The simulation-only random fill draws whole 32-bit words, and the bits past
// the row width are dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/szp_ram_*.sv" -match "*'bits'*"


// Outputs the top leaves open: the egress window flag (the gate-cancel queue
// keeps its own window state), the reference stream's sequence number (it has
// none) and the configuration unit's own sweep flag (its busy output covers it)
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/szp_gate.sv"
