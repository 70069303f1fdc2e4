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
- Ledger sums fed by fills saturate at the ends of their range, and a sum at an end fails the limits that read it.
- Order state with handles, generations, replace and cancel pending, late, over- and unattributed fills.
- Versioned limit tables with staged writes and an atomic commit on a record boundary that never waits for traffic.
- Token buckets per session and per account for messages and orders, exact across the tick wrap.
- Kill switch (global, per session, per account) and cancel on disconnect, with gate cancels paced into free windows of `m_ord`.
- Readbacks and instrument commands end within 128 cycles, whatever the clients do.
- Audit stream of one record per decision, gate cancel, flagged report and commit, and per-account counters.

## Running

`make lint elab formal test coverage mutants` is the test command. `.ci/run`
installs what it needs and runs it one target at a time. It needs Verilator
5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy, Yices, Bitwuzla, ccache
and Python 3. Before a release you also run `make test-long`,
`make formal-long`, `make synth` for both builds' timing and `make pnr` for
the layouts. `make synth`, `make synth-large`, `make synth-units-small`,
`make synth-unit-large UNIT=<unit>`,
`make pnr`, `make gate-sim` and `make gate-test` need the OpenROAD flow with its
ASAP7 platform (`FLOW_HOME`), and `make model` needs Debian's `rumur`.

## Results

Release 1.0 is not named yet, because `make synth` has not passed on the
large build and several layouts have not passed (known issues 2, 4 to 6).

`make pnr` lays out the block unit by unit. Every top-level unit has a run
of its own, at the small build's sizes or at reduced sizes that keep its
structure, and the five units over 40,000 cells at any such size (kill,
lookup, order table, execution lane, exposure) are also laid out by their
submodules. `syn/config.mk` gives each run's sizes.

Measured on a shared 8-core machine. The verification guide (Results of this
tree) says how each figure was taken and which runs used an earlier tree.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Decision latency | 20 cycles | 20 in every decision of every top-level test | `make test` |
| Backpressure, four sessions back to back | none over 200,000 orders | none over 20,000 orders; 200,000 last run on an earlier tree | `make test`, `make test-long` |
| First record governed by a commit | completes at Tc+8 | Tc+8 | `make test` |
| Mass cancel of 1,000 orders | within 6,000 cycles | Tk+1,675 over four sessions, over on one (known issue 1) | `make test` |
| Open orders, large build | 65,536 | 65,536 | `make test` |
| Tests | every expect-pass test passes | 294 of 295, the other known issue 1 | `make test` |
| Proofs | every proof passes | 23 of 23 (known issues 7, 8) | `make formal` |
| RTL coverage | 90 % of lines and branches, every cover point | 98.7 % and 98.8 % in each build, no exclusion, 58 of 58 points | `make coverage` |
| Mutants | every row killed or waived | 39 of 41 killed, M020 and M027 waived, each proven equivalent by `make formal` | `make mutants` |
| Lint and elaboration | clean in both builds | clean | `make lint elab` |
| CI run | under 120 min, aim 30 | passed in 1,767 s on eight cores shared with synthesis and layout, on commit 0e41735; two cores not measured on this tree (known issue 17) | `bash .ci/run` |
| Clock, large build, whole block | no negative slack at 2,560 ps | not timed with hold repair (known issue 2); before it, setup +128.1 ps, between units +199.6 ps, hold -38.9 ps at 1,603 output bits | `make synth` |
| Clock, large build, per unit | no negative slack at 2,560 ps | 27 of 28 units met setup and hold after hold repair (worst setup `u_exposure` +108.2 ps, hold +10.0 ps); `u_order_table` hold repair not finished | `make synth` |
| Clock, small build, whole block | no negative slack at 2,560 ps | +35.0 ps, between units +232.0 ps, hold +10.6 ps, 16 of 16 units met setup and hold after hold repair | `make synth-units-small` |
| Read address margin, large build | wire delay across the tiles | lookup met (1,549.2 ps against 810 ps); order table and exposure short (known issue 3) | `make synth-large` |
| Layout per unit | routed, no DRC, no negative slack at WC and BC | framer, decision, issue, rate, egress and gate cancel queue pass, and the kill verdict, instrument table, order notional and exposure readback submodules (hold at BC +14.9 ps or more); the rest known issues 4 to 6 | `make pnr` |
| Gate-level netlists | leave reset known, pass top-level tests | framer, issue, decision, rate, egress, configuration, kill sweep and kill verdict pass `accept_basic` and `kill_account`; the lookup tables fail (known issue 32) | `make gate-sim`, `make gate-test` |

## Known issues

1. `mass_cancel_single` and its large form miss 6,000 cycles, because 1,000 six-beat gate cancels on one `m_ord` need 6,000 cycles by themselves.
2. `make synth` fails on the large build after two attempts, because the order table's hold repair before placement (4,127 output bits in 1.1 million instances) ran out of memory at 12.7 GB once and repaired 660 bits in 20 minutes the second time, so the large block was not timed with hold buffers.
3. Large read-enable margins miss after two attempts: order table 1,492.0 ps of 1,890 ps, exposure 1,258.2 ps of 1,610 ps, because some reads still form their enable late.
4. The configuration layout now passes placement, clock tree synthesis and global route with its macros in rows in the middle of the core, but its only run was stopped by the machine running out of memory before detailed route.
5. The audit and static units map to 51,840 and 46,366 cells, over the 40,000 that a layout run takes, at every size that keeps their logic, so their runs stop at the count.
6. The kill, lookup, order table, execution lane and exposure units are over 40,000 cells at every size that keeps their structure. Of their submodule runs the kill verdict, instrument table, order notional and exposure readback pass, the kill sweep did not get the memory for its detailed route, the COID and account-instrument tables were stopped for memory, and the rest were not run. The ownership summary, the order table and execution lane pipelines and the exposure arithmetic are in no passing run.
7. Exposure forwarding is proven over the whole window only with a 16-bit ledger, because full width does not finish. The 104-bit case is argued.
8. Epoch reads are proven to 26 cycles, short of the 36 that a read after a second commit needs, because deeper runs did not finish.
9. The bounds behind the `CAPACITY_POSITIONS` and `CAPACITY_COID` free outcomes are argued and not proven, so their checks are weak under busy traffic.
10. The order lane's write at L assumes that both lanes' copies of the order agree, which assertions check in simulation but no proof covers.
11. The kill sweep's bound on each block read is argued after its added stage and not proven. The checker's tighter bound held in every test.
12. `coid_stash` has no large form, because keys that share both rows of the large COID table take about 2^28 hashes each.
13. After a gate cancel dropped at L, `s_ord` stalls are checked to a bound, because the specification gives that block read only by its bound.
14. The `s_exe` hold check counts a gate cancel dropped at L only up to its ruling record's slot, because such a gate cancel shows no slot.
15. The scoreboard's idle `m_aud` window and its handling of stalls pending at a reset are testbench margins, not figures of the specification.
16. The reset and register refusal tests have no large-build form, because each large test spends about 12 CPU seconds clearing handles.
17. Two-core CI took 2,740 s on an earlier tree against the 30-minute aim after two attempts, and was not measured on this tree, because large-build tests simulate slowly and builds take half the CPU.
18. A venue that refuses forever gets one gate cancel per refusal, because a limit would leave a live order under a kill without a cancel.
19. A `COMMIT` write while 16 commit records wait is answered SLVERR, because the commit queue holds 16.
20. Only accepted gate cancels are audited, because a gate cancel dropped at L leaves no output.
21. Kill releases are refused while a sweep is pending or running, so that a release never lets a new order into a sweep.
22. An execution-lane audit record carries the epoch in force at its L, because the slot carries no epoch for reports.
23. A RAM wrapper's staged write can land once at the first edge of reset, because its enable resets from that edge. Tables are cleared afterwards.
24. A report whose slot comes before its order's ledger stage matches nothing, because forwarding the new order would double every stage; no venue answers that fast.
25. `config_busy` reaches every framer's `s_tready` through an OR in `u_config`, a path across two units in one cycle, because it was not yet registered.
26. The two-waiting-updates hold of `s_ref` is tested in the large build only, because one session cannot make two reference updates wait.
27. The large units' five largest submodules are not reported, because each unit netlist is flattened apart from its RAM register copies.
28. P reaches an end only in the exposure unit tests, because the top level needs 2^31 fills to take it there.
29. The testbench accepts a last-beat hold from 32 cycles after a command until the poll that shows it ended, because the ports do not show when the command takes its slot.
30. The testbench's rule for the L of a dropped gate cancel ignores a slot taken by a held readback, because no test makes the two meet.
31. A reference price stays with its index across an instrument delete and insert, so software clears it when it reuses an index.
32. The lookup's table netlists fail `make gate-sim` and `make gate-test`, because random inputs never clear their macro rows and the platform's flop models race the RAM model's address sampling in a zero-delay simulation; they are not in `GATE_UNITS`.
