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

| Parameter | Large (`rtl/szp_large.f`) | Small (`rtl/szp_small.f`) |
|---|---|---|
| Sessions | 4 | 1 |
| Accounts | 4,096 | 256 |
| Instruments | 32,768 | 4,096 |
| Open orders | 65,536 | 8,192 |

The specification is `doc/interface.rst` and software uses `sw/szp_regs.h`.
The microarchitecture is in `doc/design.rst`, the review of the plan in
`doc/design_review.rst`, the protocol models in `doc/models.rst`, the proofs in
`doc/formal.rst`, and the testbench, the flow and the detail of every result
and known issue in `doc/verification.rst`.

## Features

- Framing per stream with one reject per malformed record and the 6-cycle completion spacing.
- Slot issue with a fixed 20-cycle decision latency on every session.
- Cuckoo hash tables for instruments, client order IDs and account-instrument pairs, with eviction engines, stashes, software instrument commands and bounded removal queues.
- Static checks: tick size, maximum quantity, exact 96-bit notional, price collar by cross-multiplication, restricted, halted, missing and stale reference price.
- Exposure per account and per account-instrument pair, with check and reserve at one stage and forwarding across all sessions.
- Order state with handles, generations, replace and cancel pending, late, over- and unattributed fills.
- Versioned limit tables with staged writes and an atomic commit on a record boundary that never waits for traffic.
- Token buckets per session and per account for messages and orders, exact across the tick wrap.
- Kill switch (global, per session, per account) and cancel on disconnect, with gate cancels paced into free windows of `m_ord`.
- Audit stream of one record per decision, gate cancel, flagged report and commit, and per-account counters.

## Running

`make lint elab formal test coverage mutants` is the test command. `.ci/run`
installs what it needs and runs it one target at a time. It needs Verilator
5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy, Yices, Bitwuzla, ccache
and Python 3. Before a release you also run `make test-long` and
`make formal-long`. `make synth-units-small`, `make synth-unit-large UNIT=<unit>`,
`make pnr`, `make gate-sim` and `make gate-test` need the OpenROAD flow with its
ASAP7 platform (`FLOW_HOME`), and `make model` needs Debian's `rumur`.

## Results

Measured on a shared 8-core machine, on this tree unless the row names an
earlier one. How each figure was taken, and what was not run, is in the
verification guide (Results of this tree). No release is named yet, because
the layouts and figures of known issues 2 to 6 are still open.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Decision latency | 20 and 20 cycles | 20 and 20 in every decision of the 127 top-level tests | `make test` |
| Backpressure, four sessions back to back | none over 200,000 orders | 0 cycles over 200,000 orders with 236 commits (`throughput_200k`), 0 over 20,000 in CI | `make test-long`, `make test` |
| First record governed by a commit | completes at Tc+8 | Tc+8, also for a commit in a record's fourth beat | `make test` |
| Mass cancel of 1,000 orders | within 6,000 cycles | Tk+1,675 over four sessions, Tk+6,061 and Tk+6,175 on one (known issue 1) | `make test` |
| Open orders, large build | 65,536 | 65,536 (`table_capacity`) | `make test` |
| Tests | every expect-pass test passes | 253 of 255, the other 2 known issue 1; long tests not rerun on this tree | `make test`, `make test-long` |
| Proofs | every proof passes | 15 of 15; whole forwarding window at a 16-bit ledger, epoch reads to 26 cycles (known issues 8, 9) | `make formal`, `make formal-long` |
| RTL coverage | 90 % of lines and branches, every cover point | 98.6 % and 98.6 % (large), 98.7 % and 98.6 % (small), no exclusion, 58 of 58 points | `make coverage` |
| Mutants | every row killed or waived | 38 of 40 killed, M020 and M027 waived, each proven equivalent by `make formal` | `make mutants` |
| Lint and elaboration, both builds | clean | clean | `make lint`, `make elab` |
| CI run | under 120 minutes, aim 30 | Passed in 1,420 s on eight cores on commit 18819b3; two cores known issue 19 | `bash .ci/run` |
| Clock, small build, whole block in one OpenSTA run | no negative slack at 2,560 ps | -18.7 ps, 2 failing endpoints inside `u_exec` (`u_order_table` -55.3 ps as a unit); paths between units +250.7 ps; hold +9.4 ps. Tree before the exposure read ahead (known issue 2) | `make synth-units-small` |
| Clock, large build, per unit | no negative slack at 2,560 ps | `szp_order_table` +141.8 ps (tree before the exposure read ahead), `szp_kill` +209.8 ps with 233,106 cells (was 1,154,219), `szp_config` +678.2 ps, `szp_lookup` +76.1 ps on earlier trees; `szp_exposure` not timed on this tree | `make synth-unit-large UNIT=<unit>` |
| Exposure ledger read address, small build | 570 ps at the tiles | 2,228.8 ps (enable), read a cycle ahead | `make synth-unit-small UNIT=szp_exposure` |
| Layout per unit | routed, no DRC, no negative slack at WC and BC | `szp_framer`, `szp_decision`, `szp_issue`, `szp_rate` and `szp_egress` pass (hold at BC +21.9, +16.9, +16.3, +27.1, +20.8 ps); others known issues 5, 6 | `make pnr` |
| Gate-level netlists | leave reset known, pass top-level tests | framer, decision, issue, rate, egress, configuration and kill sweep pass `accept_basic` and `kill_account`; configuration repeated on this tree | `make gate-sim`, `make gate-test` |

## Known issues

1. `mass_cancel_single` and its large form miss 6,000 cycles, because 1,000 six-beat gate cancels on one `m_ord` need 6,000 cycles by themselves.
2. Small-build block timing misses by 18.7 ps in `u_exec` and 55.3 ps in `u_order_table`, because the unit paths found by the new block run are not yet fixed.
3. Read address margins of the large lookup and order table are missed, and the large exposure ledger is not timed since its read ahead, because those runs were not finished.
4. The large build has no whole-block OpenSTA run, because `make synth-large` takes many hours.
5. The configuration layout failed detailed placement on 6 cells, and the kill sweep maps to 40,167 cells, over the 40,000-cell layout limit.
6. Audit and static layouts were not run, and the execution lane maps to 100,595 cells even at 512 handles, over the layout limit.
7. The kill sweep's gate-level runs predate its last RTL change, because each gate-level build takes 11 to 24 minutes.
8. Exposure forwarding is proven over the whole window only with a 16-bit ledger, because full width does not finish. The 104-bit case is argued.
9. Epoch reads are proven to 26 cycles, short of the 36 that a read after a second commit needs, because deeper runs did not finish.
10. The bounds behind the `CAPACITY_POSITIONS` and `CAPACITY_COID` free outcomes are argued and not proven, so their checks are weak under busy traffic.
11. The order lane's write at L assumes that both lanes' copies of the order agree, which assertions check in simulation but no proof covers.
12. The kill sweep's bound on each block read is argued after its added stage and not proven. The checker's tighter bound held in every test.
13. `coid_stash` has no large form, because keys that share both rows of the large COID table take about 2^28 hashes each.
14. After a gate cancel dropped at L, `s_ord` stalls are checked to a bound, because the specification gives that block read only by its bound.
15. The `s_exe` hold check counts a gate cancel dropped at L only up to its ruling record's slot, because such a gate cancel shows no slot.
16. The scoreboard's idle `m_aud` window and its handling of stalls pending at a reset are testbench margins, not figures of the specification.
17. `s_ref` stalls are judged, but no test reached two waiting reference updates, so the hold of `s_ref` itself is untested.
18. The reset and register refusal tests have no large-build form, because each large test spends about 21 CPU seconds clearing handles.
19. Two-core CI was last measured at 5,533 s on an earlier tree, over the 30-minute aim, because the large-build tests simulate slowly.
20. A venue that refuses forever gets one gate cancel per refusal, because a limit would leave a live order under a kill without a cancel.
21. A `COMMIT` write while 16 commit records wait is answered SLVERR, because the commit queue holds 16.
22. Only accepted gate cancels are audited, because a gate cancel dropped at L leaves no output.
23. Kill releases are refused while a sweep is pending or running, so that a release never lets a new order into a sweep.
24. An execution-lane audit record carries the epoch in force at its L, because the slot carries no epoch for reports.
25. A RAM wrapper's staged write can land once at the first edge of reset, because its enable resets from that edge. Tables are cleared afterwards.
