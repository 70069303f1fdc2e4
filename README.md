# Suizhou-PTR

Suizhou-PTR is an inline pre-trade risk gate for up to four 25GbE order-entry
sessions, written in SystemVerilog for ASAP7 at 390.625 MHz, the 25GBASE-R
64-bit stream clock. It decides every client order record against
per-account, per-instrument and per-account-instrument limits, token buckets
and kill switches, and forwards it to the venue or rejects it back to the
client exactly 20 cycles after its last beat. Execution reports from the venue
keep the gate's ledgers current, you can rewrite the limit tables through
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

The specification is `doc/interface.rst`. The microarchitecture is in
`doc/design.rst`, the review of the plan in `doc/design_review.rst`, the
protocol models in `doc/models.rst`, the proofs in `doc/formal.rst` and the
testbench, coverage, mutant and flow details in `doc/verification.rst`.
Software uses `sw/szp_regs.h`.

| Parameter | Large (`rtl/szp_large.f`) | Small (`rtl/szp_small.f`) |
|---|---|---|
| Sessions | 4 | 1 |
| Accounts | 4,096 | 256 |
| Instruments | 32,768 | 4,096 |
| Open orders | 65,536 | 8,192 |

## Features

- Framing per stream with one reject per malformed record and the 6-cycle completion spacing.
- Slot issue with a fixed 20-cycle decision latency on every session.
- Cuckoo hash tables for instruments, client order IDs and account-instrument pairs, with eviction engines, stashes, software instrument commands and removal budgets that keep the COID and positions removal queues from overflowing whatever the keys. The hash functions are specified.
- Static checks: tick size by multiplicative inverse, maximum quantity, exact 96-bit notional, price collar by cross-multiplication, restricted, halted, missing and stale reference price.
- Exposure per account and per account-instrument pair, with check and reserve at one stage, forwarding across all sessions and a precompute for the four accept outcomes of the two slots ahead.
- Order state with handles, generations, replace and cancel pending, late, over- and unattributed fills.
- Versioned limit tables with staged writes, an atomic commit on a record boundary that never waits for `m_aud`, and readback of the ledgers, the order state and the counters.
- Token buckets per session and per account for messages and orders, exact across the tick wrap.
- Kill switch (global, per session, per account) and cancel on disconnect, with a 16-bank ownership summary sweep that skips orders with a cancel pending, up to eight waiting account kills, gate cancels paced into free windows of `m_ord`, and a further gate cancel when the venue refuses a cancel or replace of an order under a kill.
- Audit stream of one record per decision, gate cancel, flagged report and commit, two records per beat, with no record lost.
- Per-account counters split by lane.
- RAM wrappers with a tiled ASAP7 macro view whose staged write enables are reset.
- SymbiYosys proofs of the FIFO, the free lists, the egress queue, the audit FIFO, the epoch stamp and reads, exposure forwarding in three bounded tasks and the two waived mutants. The exposure, epoch, egress queue and audit FIFO properties are also concurrent assertions in checkers bound into every top-level test.

## Running

`make lint elab formal test coverage mutants` is the test command, and `.ci/run`
installs what it needs and runs it one target at a time, timing each. It needs
Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy, Yices,
Bitwuzla, ccache and Python 3. `make synth`, `make pnr` and `make gate-sim`
need the OpenROAD flow with its ASAP7 platform (`FLOW_HOME`), and `make model`
needs Debian's `rumur`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint/waivers.vlt` and the Makefile |
| `make elab` | Yosys on both builds: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | The SymbiYosys proofs and equivalence checks of `formal/` |
| `make formal-long` | The two exposure proofs at 16 cycles that take too long for CI, before each release |
| `make test` | Every test of `dv/tests.list`, built once per testbench with assertions and coverage |
| `make coverage` | Line, branch and cover-point figures of the last `make test`, per build and per unit |
| `make mutants` | The deliberate test bugs of `dv/mutants.tsv`, each applied to a copy and run against its test |
| `make test-long` | The tests of `dv/tests_long.list`, before each release |
| `make synth` | Each unit of each build synthesized and timed on ASAP7 in its own Yosys process |
| `make pnr` | The OpenROAD flow on the units of `PNR_UNITS`, with `syn/config.mk` and `syn/szp_pnr.sdc` |
| `make gate-sim UNIT=<module>` | A unit's netlist from unknown values through reset, then beside its RTL |
| `make gate-test UNIT=<module>` | Top-level tests of the small build with the unit's netlist in place of its RTL |
| `make model` | The two Murphi models of `model/` |

## Measured results

Figures from runs on this tree on a shared 8-core machine, unless a row says
otherwise. How each was measured is in `doc/verification.rst`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Decision latency over every decision of every top-level test | 20 and 20 cycles | 20 and 20 over the 123 top-level tests | `make test` |
| Backpressure, four sessions back to back, 20,000 orders with commits | none | 0 cycles, 20,000 orders and 19,984 reports in 30,932 cycles (`throughput_20k`) | `make test` |
| The same over 200,000 orders | none | 0 cycles, 200,000 orders and 199,889 reports in 300,066 cycles with 221 commits, latency 20 and 20 (`throughput_200k`); on three sessions 199,998 orders and 199,597 reports in 400,717 cycles, also 0 cycles; all 21 tests of the list pass | `make test-long` |
| First record governed by a commit | completes at Tc+8 | Tc+8, also for a commit in a record's fourth beat (`commit_boundary`, `commit_fourth_beat`) | `make test` |
| Commits while `m_aud` stalls | Tc+8, no audit record lost | 112 commits, 76 under the audit hold, each at Tc+8, every record in order (`commit_audit_stall`) | `make test` |
| Mass cancel of 1,000 orders over four sessions | within 6,000 cycles | Tk+1,675 to the last beat (`mass_cancel_spread`) | `make test` |
| Mass cancel of 1,000 orders on one session | within 6,000 cycles | Tk+6,061 (small), Tk+6,175 (large), known issue 1 | `make test` |
| Kills with the venue answering, refusing and refusing again | every order of the target closed, bounds met | `random_kill_live` and `random_kill_live_large` pass (522 and 571 gate cancels, 23 and 15 of them after refused cancels; their full-length forms in `make test-long` send 1,383 and 4,376, 54 and 374 of them after refused cancels), the venue's six refusals of one order's cancel in `gate_cancel_refused` are answered by six gate cancels, and `gate_cancel_exec_hold` has no `s_exe` beat in the 657 cycles (672 in the large build) with four or more gate cancels after refused cancels waiting | `make test` |
| Open orders before the first `CAPACITY_COID`, four sessions at full rate | 65,536 | 65,536 (`table_capacity`) | `make test` |
| Top-level and unit tests | every expect-pass test passes | 241 of 243 pass, the other 2 are known issue 1 | `make test` |
| Formal proofs | every proof passes | 15 of 15 in 418 s (exposure forwarding and epoch reads bounded, known issue 8) | `make formal` |
| RTL coverage per build | 90 % of lines and of branches, every cover point | 99.0 % of lines and 98.9 % of branches in each build, no exclusion; 58 of 58 cover points | `make coverage` |
| Mutants | every row killed or waived | 38 of 40 killed (21 rows in control logic, 19 in data), M020 and M027 survive and are waived, each proven equivalent by `make formal`; M030 and M031 were moved to the lines their text moved to | `make mutants` |
| Lint, both builds | clean | clean | `make lint` |
| Elaboration, both builds | no latch, loop, undriven or multiply driven net | clean | `make elab` |
| `.ci/run` | under 120 minutes on two cores, aim 30 | 2,312 s on six pinned cores with `JOBS=6` (lint 40 s, elab 99 s, formal 418 s, test 1,497 s, coverage 13 s, mutants 245 s); 5,318 s on two pinned cores with `JOBS=2` on the loaded machine (lint 57 s, elab 132 s, formal 547 s, test 3,878 s, coverage 13 s, mutants 691 s) for this tree before its last lookup, kill and testbench merges, with `order_small_reuse` then too short to pass (known issue 13) | `bash .ci/run` |
| Clock per unit after buffering, slow corner, small build | no negative slack at 2,560 ps, and none between units | All 16 unit instances timed on this tree before its last lookup and kill changes: `szp_order_table` -197.3 ps with 189 failing endpoints (known issue 2), `szp_lookup` +76.6 ps (111,962 cells, 992 macros; +102.7 ps with this tree's lookup RTL in `make synth-unit-small UNIT=szp_lookup`), `szp_exposure` +105.7 ps (301,707 cells, 1,188 macros), `szp_exec` +111.9 ps, `szp_kill` +373.0 ps (231,843 cells, 448 macros; its new `s_exe` hold not timed), `szp_egress_cancel` +512.5 ps, `szp_rate` +577.9 ps, `szp_config` +668.9 ps, `szp_static` +697.0 ps, `szp_audit` +702.1 ps and the decision, issue, three framers and egress at least +889.4 ps. Between the units 793,641 port-bit connections, 344 failing, worst -607.9 ps (known issues 3 and 5). | `make synth-units-small` |
| Clock per unit after buffering, slow corner, large build | no negative slack at 2,560 ps | `szp_kill` -63.8 ps with 749 failing endpoints (1,153,319 cells, 384 macros, 6.1 GB, 2 h 4 min) before the last `s_exe` hold change, `szp_exposure` +163.7 ps (593,043 cells, 9,792 macros), `szp_audit` +846.0 ps (58,068 cells, 377 macros) and `szp_config` +685.9 ps (49,457 cells, 540 macros) with this tree's RTL, 10 other unit instances met on an earlier tree (`szp_exec` +94.1 ps), the order table and lookup not timed (known issue 4) | `make synth-unit-large UNIT=<unit>` |
| Layout of single units | routed, no DRC, no negative slack at WC and BC | `szp_framer`: 4,582 cells, 512.1 um^2, every net routed, 0 DRC, setup +991.2 / +1,140.4 ps and hold +96.3 / -0.3 ps at WC / BC, 79 min (known issue 14) | `make pnr` |
| Gate-level netlist against its RTL, 4,000 random cycles with a reset | every known output bit equal | `szp_framer`, `szp_decision`, `szp_issue`, `szp_egress` and `szp_rate` pass, each also leaving reset with every control output known | `make gate-sim` |
| A top-level test with a unit's netlist | passes | `accept_basic` passes with the order framer's netlist | `make gate-test` |

## Known issues

1. `mass_cancel_single` and `mass_cancel_single_large` miss 6,000 cycles, because 1,000 gate cancels on one `m_ord` need 6,000 cycles by themselves.
2. The clock is not met in `szp_order_table`, -197.3 ps with 189 failing endpoints after buffering (`make synth-units-small`), because the accept at L reaches the negation of the stage-9 signed price through the follow of the order write (18 endpoints), and the execution lane's forwarded report still reaches the stage-8 reservation registers through the stage-7 change (168 endpoints, -101.2 ps) and the partial products of the fill (3 endpoints, -53.6 ps).
3. The check between units fails the 16 bits of `slot.ord_reason` from `szp_issue` into `szp_lookup` at -130.7 ps, because it charges the issue a full input budget although its slot outputs are combinational from the framers' registers. Added through all three units, the path from a framer register to the lookup's register has about +371 ps.
4. The large build's `szp_kill` misses the clock, -63.8 ps with 749 failing endpoints after buffering, because the sweep's held row bits reach the summary read and its tiles' read address in one cycle, and the large order table (its Yosys pass alone took 8,046 s, and its timing had not finished when this list was written) and lookup have not been timed, because each takes hours in one Yosys process on the shared machine.
5. Besides those of known issue 3, the check between units fails 328 port bits: `link.order_write` into `szp_exec` (-607.9 ps) and `link.exec_fwd` and `link.exec_write` back into `szp_order_table` (-502.5 and -207.5 ps), because both lanes trade rows settled by the accepts within one cycle, `exec_delta.release_notional` and `release_qty` into `szp_exposure` (-249.8 and -155.8 ps), because the second release is subtracted at S+7 right before the port, and `lookup.exe_position_full` into `szp_exposure` (-34.3 ps), because the lookup forms it behind the count of parked removals. Top-level glue and wires are not timed, because no whole-block run was made.
6. A tiled RAM's read address misses its margin for the wires across its tiles in the large configuration unit (1,150.4 ps on the read enable against 1,650 ps), the large exposure unit (1,210.2 ps against 1,610 ps), the large kill unit (-38.9 ps against 350 ps) and the small lookup on an earlier tree (171.4 ps against 290 ps), because it reaches the tiles in the cycle it is presented and most readers form it in that cycle; the large order table (1,890 ps required) and large lookup (810 ps) are unchecked.
7. `CAPACITY_POSITIONS` and the fill's anomaly bit 6 are also allowed while five or more positions removals wait, a bound argued and not proven, and no test makes the design report such a fill full where the model would also let it take an entry, so that branch of the model is not exercised.
8. The exposure forwarding proof is bounded (the reservation at 16 cycles, the released and net notional at 15 in `make formal`, 16 in `make formal-long`), leaving forwarding from three to seven slots ahead to simulation, and the epoch reads proof is bounded at 20 cycles, which does not reach a staging write between a commit and its boundary (from Tc+40), because their induction steps do not finish (the epoch induction with invariants on the issue stage, the staging engine and the read pipeline ran 30 minutes without an answer).
9. `coid_stash` has no large form, because keys that share both rows of the large COID table take about 2^28 hashes each, and its ports do not show whether a refusal came from an order further ahead or from the stash itself.
10. `lookup_park_small` and `lookup_park_large` allow a positions refusal only under the waiting-removals rule, although the specification also allows one when eight entries share the way-1 row, so a refusal that the specification permits could fail them.
11. After a gate cancel dropped at L, the testbench holds a stall of `s_ord` to a bound rather than the exact cycle when a sweep match lies in a lower block or another kill is in progress, because the specification then gives the session's read of a block only by the bound on the last block, and no run so far had a stall that only such a gate cancel explains.
12. The scoreboard's check that `s_exe` takes no beat while four or more gate cancels after refused cancels wait counts one that is dropped at L only up to the slot of the record that ruled it out, because such a gate cancel shows no slot.
13. `.ci/run` on two cores is over its 30-minute aim at 5,318 s, because the test stage takes about 3,500 CPU seconds of builds and 3,900 of runs, and each large-build test spends about 21 CPU seconds clearing 65,536 handles after reset at about 3,500 cycles a second.
14. No unit has passed `make pnr`: `szp_framer` is routed with no DRC violation at -0.3 ps hold at BC after two attempts, and `szp_decision` reached global route at -0.4 ps hold at BC after two attempts, because the 100 ps output hold budget and the reference register's clock spread leave no margin after extraction.
15. A venue that refuses forever gets one gate cancel per refusal with no limit per order, bounded only by the pacing and the rule of eight, because a limit would leave a live order under a kill with no cancel.
16. `CAPACITY_COID` is a free outcome after four orders ended in the last 256 cycles, a bound argued and not proven, so its check is weak under busy traffic.
17. A `COMMIT` write while 16 commit records wait is answered SLVERR, because the commit queue holds 16.
18. Only accepted gate cancels are audited, because a gate cancel dropped at L leaves no output.
19. Kill releases are refused with SLVERR while a sweep is pending or running, so that a release never lets a new order into a sweep.
20. The execution-lane audit record carries the epoch in force at its L, because the slot carries no epoch for reports.
21. The scoreboard takes an idle `m_aud` from 32 cycles after a report's L as proof that no flagged record follows, and drops the `s_ord` and `s_exe` stalls still waiting for judgement at a reset, because both are the testbench's own margins, not figures of the specification.
22. A RAM wrapper's staged write can land once at the first clock edge of reset from power-up register values, because the staged enable is reset only from that edge; the tables are cleared after reset, so no row survives it.
