# Suizhou-PTR

Suizhou-PTR is an inline pre-trade risk gate for up to four 25GbE order-entry
sessions, written in SystemVerilog for ASAP7 at 390.625 MHz, the 25GBASE-R
64-bit stream clock. It decides every client order record against per-account,
per-instrument and per-account-instrument limits, token buckets and kill
switches, and forwards it to the venue or rejects it back to the client
exactly 20 cycles after its last beat. Execution reports from the venue keep
the gate's ledgers current, you can rewrite the limit tables through
AXI4-Lite while orders flow, and every decision leaves an audit record.

```
 client TCP engine                                            venue TCP engine
  s_ord[s] --> framer --+                                 +--> m_ord[s]  accepts, gate cancels
  m_rsp[s] <------------+-------------- egress[s] <-------+
                        |                                 |
  s_exe[s] --> framer --+  slot      lookup      static   |   ledger stage L
                        +-> issue --> COID, ---> checks --+-- exposure, order table,
  s_ref    --> framer --+  (TDM)      instrument,         |   execution ingest, rate,
                            ^         positions           |   decision, counters
  link_up  --> kill: ownership summary, sweep, gate cancels in free slots
  s_axil   --> config: registers, versioned limit tables, epochs, kill, readback
  ptp_time --> audit --> m_aud (1,024-bit, two records per beat)
```

The specification is `doc/interface.rst`, the microarchitecture
`doc/design.rst`, the review of the plan `doc/design_review.rst` and the
protocol models `doc/models.rst`. Software uses `sw/szp_regs.h`.

## Builds

| Parameter | Large (`rtl/szp_large.f`) | Small (`rtl/szp_small.f`) |
|---|---|---|
| Sessions | 4 | 1 |
| Accounts | 4,096 | 256 |
| Instruments | 32,768 | 4,096 |
| Open orders | 65,536 | 8,192 |

## Features

- Framing per stream: beat count, `tkeep`, type, session and sequence checks, field checks, one reject per malformed record, and the 6-cycle completion spacing.
- Slot issue with a fixed 20-cycle decision latency on every session.
- Cuckoo hash tables for instruments, client order IDs and account-instrument pairs, with eviction engines, stashes and software instrument commands. COID deletes match key, handle and generation, with a keyed retry for late and repeated deletes.
- Static checks: tick size by multiplicative inverse, maximum quantity, exact 96-bit notional, price collar by cross-multiplication, restricted, halted, missing and stale reference price.
- Exposure per account and per account-instrument pair with check and reserve at one stage, forwarding across all sessions and four-outcome precompute.
- Order state with handles, generations, replace and cancel pending, fills, late, over- and unattributed fills. An execution report one to three slots behind a replace or cancel of its order carries both outcomes into the exposure checks, and L selects one.
- Versioned limit tables with staged writes and an atomic commit on a record boundary, and readback of the ledgers, the order state and the counters.
- Token buckets per session and per account for messages and orders, with settings in the versioned session and global limit entries, exact refill from a 256-cycle tick with no divider and a background refresh that keeps every account exact across the tick wrap.
- Kill switch (global, per session, per account) and cancel on disconnect, with `KILLED` rejects from the Tk+8 boundary. An ownership summary split by lane is swept in 16 banks, and gate cancels travel in free slots and leave on `m_ord` every `SESSION_CANCEL_GAP` cycles in windows that no decision needs. A kill can be written while a sweep runs.
- Audit stream: one 512-bit record for every decision, gate cancel, flagged execution report and commit, two records per 1,024-bit beat, with a high-water hold on `s_ord` and `s_exe` so that no record is lost.
- Per-account counters in an order-lane and an execution-lane table, read and cleared through the readback path.

## Running

`make lint elab test mutants` is the test command, and `.ci/run` installs what
it needs and runs it. Tools: Verilator 5.052, slang, Yosys with `read_slang`,
OpenSTA (`sta`) and the ASAP7 platform of the OpenROAD flow for `make synth`,
ccache, Python 3.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint/waivers.vlt` and the Makefile |
| `make elab` | Yosys on both builds: no latch, combinational loop, undriven or multiply driven net |
| `make test` | Every test in `dv/tests.list`: unit tests and top-level tests on both builds |
| `make mutants` | The one-line RTL faults of `dv/mutants.tsv` (deliberate test bugs, each applied to a copy of the tree), each against its test |
| `make test-long` | The tests of `dv/tests_long.list` (200,000-order runs), outside CI and before each release |
| `make synth` | Yosys and OpenSTA on ASAP7 at the slow corner with the RAM macros, outside CI |
| `make model` | The two Murphi models in `model/` with Debian's `rumur`, outside CI |

## Measured results

Figures from the runs made for this release on an 8-core machine.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Decision latency, minimum and maximum over every decision of every top-level test | 20 and 20 cycles | 20 and 20 | `make test` |
| Backpressure with four sessions sending back-to-back orders and reports, commits throughout, 200,000 orders | none | 0 cycles with `tvalid` high and `tready` low, 200,000 orders and 198,836 reports in 300,762 cycles, latency 20 and 20 (`throughput_200k`) | `make test-long` |
| The same, 20,000 orders | none | 0 cycles, latency 20 and 20 (`throughput_20k`) | `make test` |
| Commit boundary: the first record governed by a commit | completes at Tc+8 | Tc+8, also for a commit written in a record's fourth beat on each session (`commit_boundary`, `commit_fourth_beat`) | `make test` |
| Mass cancel of 1,000 orders spread over four sessions, after about 64,000 orders | all leave within 6,000 cycles | last gate cancel starts at Tk+1,670 (`mass_cancel_spread`) | `make test` |
| Mass cancel of 1,000 orders on one session | all leave within 6,000 cycles | last gate cancel starts at Tk+6,056 (small) and Tk+6,170 (large), see the known issues (`mass_cancel_single`, `mass_cancel_single_large`) | `make test` |
| Open account-instrument pairs before the first `CAPACITY_POSITIONS` | 8,128 small, 65,472 large | 8,128 (`positions_capacity`), 65,472 orders and 64 fills at unit level (`lookup_capacity_pairs_large`) | `make test` |
| Audit records under `m_aud` stalls with four sessions sending | none lost | about 12,200 records checked in order, none lost (`audit_backpressure`) | `make test` |
| Lint, Verilator `-Wall` and slang, both builds | clean | clean | `make lint` |
| Elaboration, both builds | no latch, loop, undriven or multiply driven net | clean, about 30 s a build | `make elab` |
| Clock on ASAP7, slow corner, before placement, small build | 390.625 MHz (2,560 ps), no negative slack | worst slack -31,016 ps, 138,380 failing endpoints, 1,005,715 cells, 4,324 macros (see the known issues) | `make synth-small SYNTH_FLAGS=--quick` |
| Mutants, one-line RTL faults across the units | every row killed or waived | 38 of 40 killed (22 rows in control logic, 18 in data), 2 survived and waived as equivalent with reasons in `dv/mutants_waived.tsv` | `make mutants` |

## Known issues

The list holds every missed target, failing test and weakness found.

1. Mass cancel on one session misses its target: 1,000 gate cancels on one `m_ord` need 6,000 cycles by themselves, and the first cannot start before the sweep reaches the target's handles (Tk+62 in the small build, Tk+176 in the large build). Measured: the last gate cancel starts at Tk+6,056 and Tk+6,170. This is arithmetic and conflicts with the requirement, so every kill in the small build misses it.
2. At full rate on four sessions the COID chain finds almost no cycle to move, so `CAPACITY_COID` rejects begin at 41,824 open orders in the large build instead of 65,536 (`table_capacity`, a known-issue test in `make test`).
3. The COID table's queue of parked removals holds four. Its depth was measured (one at most in `lookup_load_large`, two in `lookup_load_mid`), not proven.
4. The clock is not met in synthesis, and no layout has been run. `make synth-small SYNTH_FLAGS=--quick` (single-pass ABC mapping, timed at the slow corner before placement) gives 1,005,715 cells, 1,425,424 um^2 of cell area and 4,324 macros, with a worst slack of -31,016 ps and 138,380 failing endpoints. The worst paths end at the write address of the order state's macro tiles, where one gate drives 1,024 macro pins unbuffered after 0.81 ns of logic, so the figure is dominated by fanout that placement would buffer. The run with the flow's ABC speed script spent over an hour in ABC without finishing, and the large build's synthesis had not finished when this release was cut. These paths look long for one 2,560 ps stage and are not yet timed on their own: the exposure unit's stage 8 released sums (now built for four outcomes), the execution lane's 96-bit subtract after a 3-to-1 select at S+7, the configuration unit's tag compares and version select, the notional and collar products, the read multiplexers after the macro tiles of the 65,536-deep tables, the lookup row hash between the slot register and the RAM address, and the rate unit's S+9 recurrence through the slot ahead.
5. When a gate cancel and a client replace of one order are both within three slots ahead of an execution report, the execution lane follows only the replace. The report's own ledger change is exact, but the closure it forwards to the next two slots is wrong when the replace is rejected, the gate cancel accepted and the fill takes the leaves to zero (Design, Order table and execution lane).
6. A `COMMIT` write waits while the audit hold is up or the previous commit's audit record has not been placed, so a stalled `m_aud` delays a commit.
7. Only accepted gate cancels are audited. A gate cancel dropped at L (its order ended or had a cancel pending first) leaves no audit record.
8. While a sweep is pending or running, kill releases are refused with SLVERR, and only one account kill can wait for a sweep, so a second account kill is refused until the first sweep starts.
9. The execution-lane audit record carries the epoch in force at its ledger stage, because the slot carries no epoch for execution reports.
10. The top-level audit check runs only in the tests that ask for it (`+check_audit`). A counter clear that meets an update in flight is tested at unit level only (`audit_counters`).
11. `coid_churn_200k` (200,000 orders) stays a known issue in `make test-long` until it passes in a full run.
12. No formal proof and no coverage measurement have been run.
13. The `no X written` assertions of the RAM checkers cannot fire in Verilator, which is two-state.
14. `.ci/run` took 36 minutes on an 8-core machine that was also running two syntheses, with 192 CPU-minutes of user time. The tests' own build and run times add up to about 66 minutes on two cores and the mutants to about 24, so a two-core machine should need about 95 minutes against the limit of 120. It has not been measured on such a machine.
15. `szp_exec.sv` and `szp_order_table.sv` hold about 700 lines each, more than the 600-line split that the house style asks for.
