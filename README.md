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
- Cuckoo hash tables for instruments, client order IDs and account-instrument pairs, with eviction engines, stashes and software instrument commands. COID deletes match key, handle and generation, with a keyed retry for late and repeated deletes. A new COID goes into the bucket with more free positions, and a chain move that meets an insert holds its location update until the next cycle without one. A budget of parked COID removals and planned inserts keeps the eight-entry removal queue from overflowing, whatever the keys.
- Static checks: tick size by multiplicative inverse, maximum quantity, exact 96-bit notional, price collar by cross-multiplication, restricted, halted, missing and stale reference price.
- Exposure per account and per account-instrument pair with check and reserve at one stage, forwarding across all sessions and four-outcome precompute. The sums and limit checks are carry-save trees, so no stage chains carry-propagate adds.
- Order state with handles, generations, replace and cancel pending, fills, late, over- and unattributed fills. An execution report one to three slots behind a replace or cancel of its order carries both outcomes into the exposure checks, and L selects one. This holds for a gate cancel and a client replace or cancel of the same order in those slots, in either order.
- Versioned limit tables with staged writes and an atomic commit on a record boundary, and readback of the ledgers, the order state and the counters.
- Token buckets per session and per account for messages and orders, with settings in the versioned session and global limit entries, exact refill from a 256-cycle tick with no divider and a background refresh that keeps every account exact across the tick wrap.
- Kill switch (global, per session, per account) and cancel on disconnect, with `KILLED` rejects from the Tk+8 boundary. An ownership summary split by lane is swept in 16 banks, and gate cancels travel in free slots and leave on `m_ord` every `SESSION_CANCEL_GAP` cycles in windows that no decision needs. A kill can be written while a sweep runs, and up to eight account kills wait for their sweeps, which run one after another. Each session walks the summary on its own, and the sessions share its 512-handle read, taking turns between the lowest row asked for and the next session in turn. When the venue refuses a cancel or a replace of an order that a kill in force covers, the gate sends the order a further gate cancel. A session's `s_ord` is held exactly while its `KILL_STATUS` bit 8+s reads 1.
- Decision: the verdicts of S+9 are merged into a set of reject-code bits and a refusal bit for each accept combination, so each verdict port meets only a decode and an OR before its register, and L selects the set.
- Audit stream: one 512-bit record for every decision, gate cancel, flagged execution report and commit, two records per 1,024-bit beat, with a high-water hold on `s_ord` and `s_exe` so that no record is lost. Up to 16 commit records wait in their own queue beside the audit banks, so a `COMMIT` write never waits for `m_aud`.
- Per-account counters in an order-lane and an execution-lane table, read and cleared through the readback path.
- Formal proofs with SymbiYosys (`doc/formal.rst`): the FIFO in its flop and RAM forms, the order handle free list and the lookup free list unbounded, the epoch stamp and staging hold unbounded, the limit-version reads bounded to 20 cycles, exposure forwarding bounded to 15 cycles, and the two waived mutants proven equivalent. The exposure and epoch properties are also concurrent assertions in checkers bound into every top-level test.
- RAM macro view: writes to the tiled one-read one-write arrays are registered and applied one cycle later from register copies that each drive at most 32 macros, with forwarding to a read of the same row, and the read multiplexer is an AND-OR tree of a registered one-hot bank select.

## Running

`make lint elab formal test mutants` is the test command, and `.ci/run` installs what
it needs and runs it. Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy and Yices,
OpenSTA (`sta`) and the ASAP7 platform of the OpenROAD flow for `make synth`,
ccache, Python 3.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint/waivers.vlt` and the Makefile |
| `make elab` | Yosys on both builds: no latch, combinational loop, undriven or multiply driven net |
| `make test` | Every test in `dv/tests.list`: unit tests and top-level tests on both builds |
| `make mutants` | The one-line RTL faults of `dv/mutants.tsv` (deliberate test bugs, each applied to a copy of the tree), each against its test |
| `make test-long` | The tests of `dv/tests_long.list` (200,000-order runs and `coid_churn_50k`), outside CI and before each release |
| `make formal` | The SymbiYosys proofs and the equivalence checks of `formal/` |
| `make synth` | Yosys (one module per unit) and OpenSTA on ASAP7 at the slow corner with the RAM macros, timed as mapped and after OpenROAD's buffering before placement, outside CI |
| `make synth-unit-small UNIT=szp_exposure` | The same for one unit with the build's parameters, every port given 25% of the period |
| `make model` | The two Murphi models in `model/` with Debian's `rumur`, outside CI |
| `make coverage` | Every test of `dv/tests.list` built with Verilator's line, branch and user coverage in a build folder of its own, then `scripts/coverage.py`: RTL line and branch figures per build and per unit, failing below 90 % in a build, on a cover point of `rtl/sva/szp_cover_*.sv` that no test hits, or on a missing figure. Exclusions and their reasons are in `dv/coverage_exclusions.txt` |
| `make pnr UNIT=<module>` | The stock OpenROAD flow on one unit at the WC and BC corners with `syn/config.mk` and `syn/szp_pnr.sdc`, then `scripts/pnr_check.py`, which fails on an unrouted net, a router DRC violation, negative setup or hold slack, or a missing figure. Without `UNIT` it runs the units of `PNR_UNITS` in turn. Outside CI |
| `make gate-sim UNIT=<module>` | Icarus Verilog on the unit's synthesized netlist with the ASAP7 cell models, from unknown values through reset, checking that every valid, ready and flag output is known for 32 cycles after reset. The netlist then runs beside the unit's RTL as elaborated by Yosys before mapping, on the same random inputs for `GATE_CYCLES` cycles (4,000 by default) with a reset halfway, and every output bit that the RTL knows must match in every cycle. Outside CI |

The layout flow runs unit by unit, because the whole block maps to about
975,000 cells in the small build. One run is held to about 20,000 cells, to stay
within two cores and 7 GB of the shared machine, so a unit runs at the small
build's sizes where it fits and at reduced sizes where it does not. Every
unit runs from `syn/config.mk` and `syn/szp_pnr.sdc`, and `PNR_UNITS` lists the
units that have a size.

| Unit | Parameters of the layout run | Cells as synthesized by the flow | Reason |
|---|---|---|---|
| `szp_framer` | as instantiated | 2,067 | no table |
| `szp_decision` | as instantiated | 5,137 | no table |
| `szp_issue` | one session | 5,579 | the small build's session count |
| `szp_egress` | as instantiated | 28,680 | it has no size parameter, so it stays above 20,000 cells and is listed but not run on this machine |
| `szp_kill_sweep` | one session, 16 accounts, 1,024 handles | not synthesized in this release | the small build's sizes give about 56,000 cells, and these keep the 16 banks of 32 handles and shorten the walk to two rows |
| `szp_rate` | one session, 256 accounts | 19,176 | the small build's sizes fit |
| `szp_audit` | none | 52,135 at 256 accounts and 60,470 at 16 | the audit FIFO, commit queue and carry memory do not scale with the account count, and at 16 accounts some of its RAMs fall below the macro size and become flops |
| `szp_static` | none | 46,655 at 4,096 instruments | the exact 96-bit notional product and the collar products do not scale with the instrument count |

The lookup, order table, exposure engine, configuration unit and execution lane
have no layout size yet, because their cell counts at reduced sizes were not
measured.

The SDC measures every port delay from the clock at one of the unit's own
registers (`-reference_pin`), because a neighbouring unit's registers hang on
the same clock tree and see the same latency, not the ideal edge. Each input
and output gets a quarter of the period as maximum delay. The minimum input
delay is 100 ps and the minimum output delay is -100 ps, so an input changes no
earlier than 100 ps after that clock and an output must hold until 100 ps after
it. Note that one register is the reference, so the spread of the unit's own
clock tree falls on its port paths. Hold repair after clock tree synthesis and
global route may add buffers up to 40% of the instances
(`syn/szp_pnr_hold.tcl`), because the decision's wide registered outputs take
about 1,700 hold buffers, past the flow's 20% limit.

`make test` runs up to `JOBS` builds side by side with one compile job each,
because one or two large C++ files of the testbench itself (its classes, or the
coroutine of its initial block) take most of every build. The tests of a
testbench start as soon as its binary is linked, the longest time limit first.
`make mutants` runs `JOBS` mutant rows side by side. `.ci/run` caches the
compiled objects with ccache and prints the cache statistics at the end. Note
that a mutant that changes a declaration changes the model's header, so every
large file of that testbench is compiled again.

## Measured results

Figures from the runs made for this release on a shared 8-core machine, except where a row says otherwise. The test figures are from a run of `make lint elab formal test` on a fresh clone of this release's tree before its last testbench fixes, and the tests changed after it (`config_*`, `gate_cancel_replace_race` and its large version) were run again on their own.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Decision latency, minimum and maximum over every decision of every top-level test | 20 and 20 cycles | 20 and 20 | `make test` |
| Backpressure with four sessions sending back-to-back orders and reports, commits throughout, 200,000 orders | none | 0 cycles with `tvalid` high and `tready` low, 200,000 orders and 198,836 reports in 300,762 cycles, latency 20 and 20 (`throughput_200k`), run on an earlier release's tree and not rerun on this one | `make test-long` |
| The same, 20,000 orders | none | 0 cycles, 20,000 orders and 19,984 reports in 30,932 cycles with 24 commits, latency 20 and 20 (`throughput_20k`) | `make test` |
| Commit boundary: the first record governed by a commit | completes at Tc+8 | Tc+8, also for a commit written in a record's fourth beat on each session (`commit_boundary`, `commit_fourth_beat`) | `make test` |
| Commits while `m_aud` stalls | every commit at Tc+8, no audit record lost | 112 commits, 76 of them written while the audit hold was up, each governing from Tc+8, and 2,340 audit records and 113 commit records in order once `m_aud` resumed (`commit_audit_stall`, large build) | `make test` |
| Mass cancel of 1,000 orders spread over four sessions, after about 64,000 orders | all leave within 6,000 cycles | last beat of the last gate cancel at Tk+1,675 (`mass_cancel_spread`) | `make test` |
| Mass cancel of 1,000 orders on one session | all leave within 6,000 cycles | last beat at Tk+6,061 (small) and Tk+6,175 (large), see the known issues (`mass_cancel_single`, `mass_cancel_single_large`) | `make test` |
| Orders of a killed target whose cancel or replace the venue refuses | every order of the target closed | 11 gate cancels sent again in the small build and 40 in the large build, no order of the target left live (`kill_cancel_refused`, `kill_cancel_refused_large`) | `make test` |
| Account kills written back to back during a 2,000-order account sweep | at least 8 wait, SLVERR only past that | 8 accepted and waiting (`KILL_STATUS` 19:16 reads 8), the other 8 answered SLVERR with no effect, later orders of those accounts accepted, every accepted and retried account's orders given gate cancels, latency 20 and 20 (`kill_account_burst`, `kill_account_burst_large`) | `make test` |
| Open orders before the first `CAPACITY_COID`, four sessions at full rate, large build | 65,536 | 65,536 live orders after 98,369 cycles with no `CAPACITY_COID` (`table_capacity`), and 65,536 COIDs at unit level (`lookup_full_rate_large`) | `make test` |
| Open account-instrument pairs before the first `CAPACITY_POSITIONS` | 8,128 small, 65,472 large | 8,128 (`positions_capacity`), 65,472 orders and 64 fills at unit level (`lookup_capacity_pairs_large`) | `make test` |
| Audit records | every record as the model, in order, none lost | checked field by field in every top-level test, gate cancels and flagged reports included, and under `m_aud` stalls with four sessions sending (`audit_backpressure`) | `make test` |
| Per-account counters | as the model | read back and compared at the end of every top-level test, and split at one readback slot by a clear at 26 offsets around records in flight (`counters_clear_race`, `counters_clear_race_large`) | `make test` |
| Kills with the venue answering and refusing the targeted orders and clients cancelling and replacing them | every decision, gate cancel, audit record and ledger as the model | `kill_live_venue`, `kill_account_live` and their large versions pass; `random_kill_live` and `random_kill_live_large` fail (known issues 2 and 3) | `make test` |
| Formal proofs | every proof passes | 11 of 12: the FIFO (flop and RAM, two depths each), the order free list, the lookup free list and the epoch stamp unbounded, the epoch reads bounded to 20 cycles, exposure forwarding bounded to 15 cycles, M020 and M027 equivalent; the egress queue proof does not converge in 300 s (known issue); 562 s in all with two proofs side by side | `make formal` |
| RTL coverage, per build, top-level and unit tests | 90 % of lines and of branches, every cover point hit | large build 98.9 % of lines and 98.7 % of branches (top-level tests alone 96.0 % and 94.0 %), small build 98.9 % and 98.8 % (96.5 % and 94.5 %), no exclusion; 55 of 58 cover points hit, so `make coverage` fails (known issue 16) | `make coverage` |
| Lint, Verilator `-Wall` and slang, both builds | clean | clean | `make lint` |
| Elaboration, both builds | no latch, loop, undriven or multiply driven net | clean | `make elab` |
| Clock on ASAP7, slow corner, before placement, small build, whole block | 390.625 MHz (2,560 ps), no negative slack | On the tree at the start of this release, before its RTL changes: 990,267 cells, 1,448,486 um^2 and 4,324 macros as mapped; worst slack -20,318 ps with 26,962 failing endpoints as mapped, on the unbuffered read address of the order table's execution half, and -206.4 ps with 391 failing endpoints after OpenROAD's buffering before placement, which inserted 268,342 buffers (the previous release's tree gave -877 ps and 1,859). This release's RTL changes have not been synthesized as a whole | `make synth-small` |
| Clock per unit, small build, slow corner, before placement, every port given 25% of the period, after buffering | 2,560 ps, no negative slack | `szp_rate` +565.6 ps and `szp_decision` +1,171.8 ps after this release's rate change; `szp_exec` -70.2 ps with 4 failing endpoints after this release's change (was +16 ps); `szp_order_table` -381.9 ps with 405 failing endpoints before this release's change, not timed after it; `szp_lookup` -255.6 ps with 32 failing endpoints before the removal budget, not timed after it | `make synth-unit-small UNIT=<module>` |
| Mutants, one-line RTL faults across the units | every row killed or waived | 38 of 40 killed (21 rows in control logic, 19 in data), 2 survived and waived as equivalent with reasons in `dv/mutants_waived.tsv`, both proven equivalent by `make formal`; eleven rows whose lines moved were relocated to the same text | `make mutants` |
| `.ci/run` on a fresh clone | under 120 minutes | not run whole on this tree: the rehearsal on a fresh clone ran lint, elaboration, the proofs and every test in 44 minutes with `JOBS=8` on the shared 8-core machine (197 minutes of CPU time) and stopped on five tests since fixed and rerun, and `make mutants` then took about 20 minutes with `JOBS=6` beside other runs | `bash .ci/run` |
| Layout of single units | every net routed, no DRC violation, no negative slack at WC and BC | `szp_framer` passed with the previous SDC, which measured the port delays from the ideal clock edge: 2,888 cells, 388.6 um^2, no macro, 2,740 nets routed with none unrouted and no router DRC violation, worst setup and hold slack +1,017.7 ps and +8.0 ps at WC and +1,152.0 ps and +34.4 ps at BC, 69.1 minutes on one core beside other runs. It was not run again with the current SDC. `szp_decision` with the previous SDC stopped in clock tree synthesis, where hold repair reached the flow's buffer limit at -96.7 ps after 1,529 buffers, most of them on input paths. With the current SDC and hold budget it passed clock tree synthesis with 1,610 hold buffers and global route with 9,354 cells, 2,198.8 um^2 and 9 macros, worst setup slack +1,207.6 ps and worst hold slack -0.4 ps (BC, a staged write into the carry RAM, whose hold time is 50 ps), and its detailed route was stopped unfinished after 38 minutes on the loaded machine, 60% through its first pass with 814 violations still open. `szp_issue`, `szp_egress`, `szp_kill_sweep` and `szp_rate` were not run | `make pnr UNIT=<module>` |
| Gate-level netlist per unit, from unknown values through reset, then beside its RTL on random inputs | every valid, ready and flag output known after reset, and every output bit that the RTL knows equal in every cycle | `szp_framer`, `szp_decision`, `szp_issue` and `szp_egress` pass over 4,000 random cycles with a reset halfway (seed 1), with 98.8% to 100% of the output bits known in the RTL and compared, and `szp_rate` at one session and 256 accounts passes with every output bit compared (`dv/gate/gate_sim.py` run on the flow's synthesis with the parameters of `syn/config.mk`). The netlist of `szp_egress` was synthesized before the flow kept unmarked arrays as flops, and `szp_kill_sweep` was not run. A copy of the decision netlist with three AND2 cells turned into OR2 cells failed with 239 mismatches in 400 cycles | `make gate-sim UNIT=<module>` |

## Known issues

The list holds every missed target, failing test and weakness found.

1. Mass cancel on one session misses its target: 1,000 gate cancels on one `m_ord` need 6,000 cycles by themselves, and the first cannot start before the sweep reaches the target's handles. Measured to the last beat of the last gate cancel: Tk+6,061 in the small build (`mass_cancel_single`) and Tk+6,175 in the large build (`mass_cancel_single_large`), both known-issue tests. The target cannot be met at one gate cancel per `SESSION_CANCEL_GAP` on one session.
2. `random_kill_live` (small build) passed on the previous release and fails on this one, after the gate cancels sent again after refused cancels came in: gate cancels of session kills miss the Tk+320+n*gap bound (101 misses; the 8th gate cancel of session kill #18 at Tk=31519 starts at Tk+1,485 after a pause of 884 cycles in which the kill sent none). The cause was not found. The test is listed as a known issue.
3. `random_kill_live_large` still fails: gate cancels of global kills miss the Tk+320+n*gap bound by a few cycles (47 misses, for example the 153rd of session 3 in global kill #2 at Tk=73231 starts at Tk+2,622 against Tk+2,615 at a gap of 15), and the testbench saw `s_ord[1]` take a beat at cycle 88512 while it counted gate cancels of account kill #10 as waiting. The gate's own checker of that rule (`szp_gate_hold_chk`, `KILL_STATUS` bit 8+s against `s_ord_tready`) did not fire, so the gate's status bit was low there, and whether the testbench or the gate is wrong was not settled. The sweep's read choice was changed to take turns between the lowest row asked for and the next session in turn, which removed the larger misses of the previous release but not these.
4. The clock is not met. `make synth-small` on the tree at the start of this release, before its RTL changes, gives -206.4 ps with 391 failing endpoints after OpenROAD's buffering before placement (-20,318 ps as mapped). The failing paths run from the positions table's registered removal target into the exposure order math (-206.4 ps, 367 endpoints), from the execution lane into the configuration unit (-153.5 ps, 7 endpoints), from the positions table into the decision (-107.4 ps, 15 endpoints) and from the execution lane into the lookup (-3.1 ps, 11 endpoints). No macro read-address pin is among the failing endpoints after buffering, but the margin left for placement was not extracted. The large build has not been synthesized: its first run was stopped after 40 minutes because the shared machine ran out of memory. This release's timing changes were measured at unit level only: `szp_exec` -70.2 ps with 4 failing endpoints after buffering (was +16 ps with none; the order lane's write at L now reaches the execution lane's new stage-9 quantity compares), `szp_order_table` -381.9 ps with 405 failing endpoints before its change and not timed after it, `szp_lookup` -255.6 ps with 32 failing endpoints before the removal budget (COID location data to `lookup.ord_reason`) and not timed after it (a trial with an eight-deep queue gave -493.6 ps), `szp_rate` +565.6 ps and `szp_decision` +1,171.8 ps after the rate change. The exposure ledger row register, the execution lane into the configuration unit's anomaly counter and the kill sweep with four sessions have not been timed.
5. In the macro view the read address of a tiled RAM reaches every tile in the cycle it is presented, because registering it would add a cycle of read latency. Unbuffered it gives -6,326 ps at the macro pins of the 8,192 x 449 array, and placement must build its buffer tree. Writes of the one-port (`szp_ram_1rw`) tiled RAMs are not staged, so the large build's instrument limit table drives 240 tiles per version from its reader.
6. The staged write registers of the macro wrappers are not reset, because the wrappers have no reset port. The write enable that feeds them is low during reset, so at most one row is written with undefined data at the first clock edge, and no table relies on RAM contents after reset. This departs from the house rule that control state is reset.
7. The COID table's removal queue is now safe by construction (a budget of parked removals and planned inserts, eight entries, and a checker that the queue never overflows), but `lookup_collide_small`, whose keys collide on one slot RAM, never fills the budget (the queue peaks at 4), so the stash and refusal paths of the budget are not exercised, and it is a known-issue test. Under keys chosen against the hash a new COID can be refused with `CAPACITY_COID`, which the reference model never produces. No top-level test of COID churn with colliding keys has been run.
8. A `COMMIT` write while 16 commit records wait to be placed is answered SLVERR and changes nothing. Only a stall of `m_aud` through 16 commits reaches this.
9. Only accepted gate cancels are audited. A gate cancel dropped at L (its order ended or had a cancel pending first) leaves no audit record.
10. While a sweep is pending or running, kill releases are refused with SLVERR.
11. The execution-lane audit record carries the epoch in force at its ledger stage, because the slot carries no epoch for execution reports.
12. The testbench places each gate cancel in the slot that its audit record names, because the specification leaves that slot free, and accepts that slot only if it belongs to the gate cancel's session, carries no order record, comes after the sweep starts and after the session's previous gate cancel, and has its L before the first beat on `m_ord`, and only if that first beat meets the Tk+320+n*gap bound where the bound applies. While a gate cancel's audit record is still outstanding, the testbench treats an empty `m_aud` as proof that no earlier gate cancel is to come only from 32 cycles after the L in question, because the specification gives no cycle for the audit FIFO write. Records open at a reset are not checked in `reset_mid_traffic`, `reset_mid_traffic_large` and `kill_reset_large` (`+audit_lost_at_reset`). The placement of a commit's audit record is checked against the looser rule that no record after a commit comes from a slot whose L is before Tc. Two allowances of the testbench are its own, because the specification gives no cycle for a gate cancel dropped at L: after a dropped gate cancel `s_ord` may stay held for `SESSION_CANCEL_GAP`+40 cycles, and the `s_exe` hold allowance counts gate cancels sent again until they are applied rather than until they take a slot.
13. The kill tests written before the model placed gate cancels in their slots (`kill_global`, `kill_account`, the mass cancel tests and others) still hold the venue back while gate cancels leave, and the mass cancel tests have the venue refuse no cancels. The venue answers and refuses during kills in `kill_live_venue`, `kill_account_live`, `random_kill_live`, their large versions, `kill_cancel_refused`, `gate_cancel_replace_race` and `random_kill_mix`. The model flags every order of a killed target that is still live at quiescence with no cancel pending.
14. `make test-long` was not run on this tree. `throughput_200k` last passed on an earlier release's tree, and `coid_churn_200k` stays a known issue until it passes in a full run.
15. The exposure forwarding proof is bounded to 15 cycles, so it reaches records at L with one active slot ahead: the four accept combinations of the two slots ahead and the forwarding from three to ten slots ahead are checked in simulation only, by `szp_exposure_proof_chk`, and the gross, the positions ledger and the verdicts are not proven. The epoch reads are bounded to 20 cycles, which does not reach a staging write that lands after its hold. The egress queue proof does not converge (a known-issue proof in `make formal`), and the audit FIFO under the high-water rule and the commit reserve has no finished proof (`abc pdr` did not converge within 900 s).
16. `make coverage` fails, because three cover points are never hit: an anomaly for a full positions table (`c_anomaly_position_full`), a `CAPACITY_COID` reject (`c_reject_capacity_coid`) and a lookup of an instrument while an eviction chain moves it (`c_lookup_during_eviction`, one of the corner cases of the requirements). It is therefore not part of `.ci/run`. The line and branch figures are above the target in both builds.
17. `.ci/run` has not been timed on a two-core machine, and no full `.ci/run` passed on this tree before it was handed over: the last rehearsal on a fresh clone ran lint, elaboration, the proofs and every test in 44 minutes on the shared 8-core machine and stopped on five tests since fixed, and the mutants were run on their own afterwards. The sum of its CPU time (197 minutes for lint, elaboration, proofs and tests) puts a two-core run near 100 minutes with the mutants, over the 30-minute aim.
18. The release's layout check has not passed. No unit has passed `make pnr` with the current SDC: `szp_decision` reached global route with -0.4 ps of hold slack and its detailed route was stopped unfinished, `szp_framer` passed only with the previous SDC, and `szp_issue`, `szp_kill_sweep` and `szp_rate` were not run. `szp_egress` maps to 28,680 cells and has no size parameter, so it exceeds the 20,000 cells that one run may take on the shared machine. `szp_audit` (52,135 cells at 256 accounts, 60,470 at 16, where some of its RAMs fall below the macro size) and `szp_static` (46,655 cells at 4,096 instruments) have no reduced size under 20,000 cells, and the lookup, order table, exposure engine, configuration unit and execution lane have no layout size. The whole block has no gate-level test, because it has not been synthesized as one netlist by the flow (the small build maps to about 975,000 cells).
19. The execution lane gives the refused-cancel candidate to the top level as flat ports of `szp_exec`, which `szp_gate` connects to the kill unit's `szp_recancel_if`, so that the order unit's own testbench builds without the interface. This departs from the house rule of interfaces between units.
20. The new hold assertion and the sweep checker were shown to fire on planted faults in copies of the tree (`kill_unit_*` tests with a session's gate cancels in flight left out of its hold, and with a held match kept after a re-read): the messages were "session 1 has gate cancels owed but its s_ord is not held" and "found handle 4362 after handle 4362". The last-block bound assertion and `szp_gate_hold_chk` have not been shown to fire.
