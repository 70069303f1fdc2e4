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
- Cuckoo hash tables for instruments, client order IDs and account-instrument pairs, with eviction engines, stashes and software instrument commands. COID deletes match key, handle and generation, with a keyed retry for late and repeated deletes. A new COID goes into the bucket with more free positions, and a chain move that meets an insert holds its location update until the next cycle without one.
- Static checks: tick size by multiplicative inverse, maximum quantity, exact 96-bit notional, price collar by cross-multiplication, restricted, halted, missing and stale reference price.
- Exposure per account and per account-instrument pair with check and reserve at one stage, forwarding across all sessions and four-outcome precompute. The sums and limit checks are carry-save trees, so no stage chains carry-propagate adds.
- Order state with handles, generations, replace and cancel pending, fills, late, over- and unattributed fills. An execution report one to three slots behind a replace or cancel of its order carries both outcomes into the exposure checks, and L selects one. This holds for a gate cancel and a client replace or cancel of the same order in those slots, in either order.
- Versioned limit tables with staged writes and an atomic commit on a record boundary, and readback of the ledgers, the order state and the counters.
- Token buckets per session and per account for messages and orders, with settings in the versioned session and global limit entries, exact refill from a 256-cycle tick with no divider and a background refresh that keeps every account exact across the tick wrap.
- Kill switch (global, per session, per account) and cancel on disconnect, with `KILLED` rejects from the Tk+8 boundary. An ownership summary split by lane is swept in 16 banks, and gate cancels travel in free slots and leave on `m_ord` every `SESSION_CANCEL_GAP` cycles in windows that no decision needs. A kill can be written while a sweep runs. A session's `s_ord` is held from the sweep's first match on that session until its last waiting gate cancel has started.
- Audit stream: one 512-bit record for every decision, gate cancel, flagged execution report and commit, two records per 1,024-bit beat, with a high-water hold on `s_ord` and `s_exe` so that no record is lost.
- Per-account counters in an order-lane and an execution-lane table, read and cleared through the readback path.
- RAM macro view: writes to the tiled one-read one-write arrays are registered and applied one cycle later from register copies that each drive at most 32 macros, with forwarding to a read of the same row, and the read multiplexer is an AND-OR tree of a registered one-hot bank select.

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
| `make synth` | Yosys (one module per unit) and OpenSTA on ASAP7 at the slow corner with the RAM macros, timed as mapped and after OpenROAD's buffering before placement, outside CI |
| `make synth-unit-small UNIT=szp_exposure` | The same for one unit with the build's parameters, every port given 25% of the period |
| `make model` | The two Murphi models in `model/` with Debian's `rumur`, outside CI |

## Measured results

Figures from the runs made for this release on an 8-core machine, except where a row says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Decision latency, minimum and maximum over every decision of every top-level test | 20 and 20 cycles | 20 and 20 | `make test` |
| Backpressure with four sessions sending back-to-back orders and reports, commits throughout, 200,000 orders | none | 0 cycles with `tvalid` high and `tready` low, 200,000 orders and 198,836 reports in 300,762 cycles, latency 20 and 20 (`throughput_200k`), run on the previous release's tree and not rerun on this one | `make test-long` |
| The same, 20,000 orders | none | 0 cycles, latency 20 and 20 (`throughput_20k`) | `make test` |
| Commit boundary: the first record governed by a commit | completes at Tc+8 | Tc+8, also for a commit written in a record's fourth beat on each session (`commit_boundary`, `commit_fourth_beat`) | `make test` |
| Mass cancel of 1,000 orders spread over four sessions, after about 64,000 orders | all leave within 6,000 cycles | last gate cancel starts at Tk+1,670 (`mass_cancel_spread`) | `make test` |
| Mass cancel of 1,000 orders on one session | all leave within 6,000 cycles | last gate cancel starts at Tk+6,056 (small) and Tk+6,170 (large), see the known issues (`mass_cancel_single`, `mass_cancel_single_large`) | `make test` |
| Open orders before the first `CAPACITY_COID`, four sessions at full rate, large build | 65,536 | 65,536 live orders after 98,369 cycles with no `CAPACITY_COID` (`table_capacity`), and 65,536 COIDs in 98,329 cycles at unit level (`lookup_full_rate_large`) | `make test` |
| Open account-instrument pairs before the first `CAPACITY_POSITIONS` | 8,128 small, 65,472 large | 8,128 (`positions_capacity`), 65,472 orders and 64 fills at unit level (`lookup_capacity_pairs_large`) | `make test` |
| Audit records | every record as the model, in order, none lost | checked field by field in every top-level test, gate cancels and flagged reports included; under `m_aud` stalls with four sessions sending, 12,213 records and 1 commit in order, none lost (`audit_backpressure`) | `make test` |
| Per-account counters | as the model | read back and compared at the end of every top-level test; a clear at 26 offsets around records in flight splits them at one readback slot with none lost or counted twice (`counters_clear_race`, `counters_clear_race_large`) | `make test` |
| Gate cancels racing client replaces and cancels and execution reports, 0 to 3 slots apart in every order | every decision and ledger as the model | 216 trials (small) and 219 (large) as the model (`gate_cancel_replace_race`, `gate_cancel_replace_race_large`) | `make test` |
| Lint, Verilator `-Wall` and slang, both builds | clean | clean | `make lint` |
| Elaboration, both builds | no latch, loop, undriven or multiply driven net | clean, about 40 s a build | `make elab` |
| Clock on ASAP7, slow corner, before placement, small build, on the tree before this release's pipelining and RAM write staging | 390.625 MHz (2,560 ps), no negative slack | 1,074,382 cells, 1,435,615 um^2, 4,324 macros; worst slack -31,014 ps as mapped (135,211 failing endpoints) and -2,095 ps after OpenROAD's buffering before placement (10,447 failing endpoints) | `make synth-small` |
| Clock per unit, small build, slow corner, before placement, every port given 25% of the period, each measured with its own unit's changes of this release | 2,560 ps, no negative slack | `szp_exec` +54 ps as mapped (+31 ps after buffering); `szp_rate` +608 ps; `szp_config` -213 ps as mapped and +553 ps after buffering; `szp_static` -733 ps after buffering, at macro pins and a port feed-through; exposure checks +268 ps after buffering, with the unit at -9,099 ps on its ledger write port measured without the RAM write staging; `szp_ram_2r1w` of 8,192 x 449, macro write pins +2,113 ps (was -14,510 ps) and the unit -9,322 ps on its unbuffered read address | `make synth-unit-small UNIT=<module>` |
| Mutants, one-line RTL faults across the units | every row killed or waived | 38 of 40 killed (22 rows in control logic, 18 in data), 2 survived and waived as equivalent with reasons in `dv/mutants_waived.tsv` | `make mutants` |

## Known issues

The list holds every missed target, failing test and weakness found.

1. Mass cancel on one session misses its target: 1,000 gate cancels on one `m_ord` need 6,000 cycles by themselves, and the first cannot start before the sweep reaches the target's handles (Tk+62 in the small build, Tk+176 in the large build). Measured: the last gate cancel starts at Tk+6,056 and Tk+6,170. The target cannot be met at one gate cancel per `SESSION_CANCEL_GAP` on one session.
2. `random_kill_mix_large` fails and is a known-issue test in `make test`. Gate cancels of a global kill miss the Tk+320+n*gap bound on a session whose blocks are held by another session's full match buffer, because one shared sweep holds each block until every session's matches are buffered (23 misses in one global kill, for example the 61st gate cancel of session 0 at Tk+726). The decisions, gate cancels and audit records themselves match the model. The specification does not yet say which kill an order found by the sweeps of two kills belongs to, nor whether a kill whose sweep has ended but whose gate cancels still wait counts as in progress for that bound.
3. The clock is not met. `make synth-small` (one module per unit, single-pass ABC mapping, slow corner, before placement) on the tree before this release's pipelining gives a worst slack of -31,014 ps as mapped, all of it on unbuffered nets to macro address pins with fanouts of 128 to 1,024, and -2,095 ps with 10,447 failing endpoints after OpenROAD's buffering before placement. After buffering the worst paths run from the positions table's free stage to the decision's ledger reason (-2,095 ps), from the exposure ledger's data bank into the execution view (-1,099 ps), from the rate write-back to the decision (-1,088 ps), and from the order table's and execution lane's forwarding registers into the exposure order math (-993 and -940 ps). This release pipelines the exposure math and the execution lane and stages the macro writes, and the units were timed one by one (see the measured results), but the whole block has not been synthesized again on this tree. The large build has not been synthesized with the hierarchical flow, because its run did not fit in the time available.
4. In the macro view the read address of a tiled RAM reaches every tile in the cycle it is presented, because registering it would add a cycle of read latency. Unbuffered it gives -6,326 ps at the macro pins of the 8,192 x 449 array, and placement must build its buffer tree. Writes of the one-port (`szp_ram_1rw`) tiled RAMs are not staged, so the large build's instrument limit table drives 240 tiles per version from its reader.
5. The staged write registers of the macro wrappers are not reset, because the wrappers have no reset port. The write enable that feeds them is low during reset, so at most one row is written with undefined data at the first clock edge, and no table relies on RAM contents after reset. This departs from the house rule that control state is reset.
6. The COID table's queue of parked removals holds four. Its depth was measured (one at most in `lookup_load_large`, two in `lookup_load_mid`), not proven, because keys chosen against the hash can steer writes onto one slot RAM.
7. A `COMMIT` write waits while the audit hold is up or the previous commit's audit record has not been placed, so a stalled `m_aud` delays a commit.
8. Only accepted gate cancels are audited. A gate cancel dropped at L (its order ended or had a cancel pending first) leaves no audit record.
9. While a sweep is pending or running, kill releases are refused with SLVERR, and only one account kill can wait for a sweep, so a second account kill is refused until the first sweep starts.
10. The execution-lane audit record carries the epoch in force at its ledger stage, because the slot carries no epoch for execution reports.
11. The testbench checks the slot and timestamp of a gate cancel's audit record for consistency only (a slot of its session, slot order, L before its first beat on `m_ord`), because the specification leaves that slot free. Records open at a reset are not checked in `reset_mid_traffic`, `reset_mid_traffic_large` and `kill_reset_large` (`+audit_lost_at_reset`). The placement of a commit's audit record is checked against the looser rule that no record after a commit comes from a slot whose L is before Tc.
12. The reference model applies a gate cancel at its first beat on `m_ord`, not in its slot, so the kill tests other than `gate_cancel_replace_race` and `random_kill_mix` hold the venue back while gate cancels leave.
13. `coid_churn_200k` (200,000 orders) stays a known issue in `make test-long` until it passes in a full run.
14. No formal proof and no coverage measurement have been run.
15. The `no X written` assertions of the RAM checkers cannot fire in Verilator, which is two-state.
16. `.ci/run` on a fresh clone took 2,913 s on an 8-core machine that was also running a synthesis, with 3,634 s of testbench builds and 7,007 s of test runs summed over `make test`. The previous release's tree, run pinned to two cores while the rest of the machine ran at a load of 12 to 22, took 154 minutes, over the 120-minute limit. That figure is an upper bound, because the two cores were shared, but `make test` and `make mutants` have not been shown to fit the limit on a two-core machine.
