# Suizhou-PTR

Suizhou-PTR is an inline pre-trade risk gate for up to four 25GbE order-entry
sessions, written in SystemVerilog for ASAP7 at 390.625 MHz, the 25GBASE-R
64-bit stream clock. It decides every client order record against per-account,
per-instrument and per-account-instrument limits and forwards it to the venue
or rejects it back to the client exactly 20 cycles after its last beat.
Execution reports from the venue keep the gate's ledgers current, and you can
rewrite the limit tables through AXI4-Lite while orders flow.

```
 client TCP engine                                            venue TCP engine
  s_ord[s] --> framer --+                                 +--> m_ord[s]  accepted orders
  m_rsp[s] <------------+-------------- egress[s] <-------+
                        |                                 |
  s_exe[s] --> framer --+  slot      lookup      static   |   ledger stage L
                        +-> issue --> COID, ---> checks --+-- exposure, order table,
  s_ref    --> framer --+  (TDM)      instrument,         |   execution ingest,
                                      positions           |   decision
  s_axil   --> config: registers, versioned limit tables, epochs, readback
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

## Features in this release

- Framing per stream: beat count, `tkeep`, type, session and sequence checks, field checks, one reject per malformed record, and the 6-cycle completion spacing.
- Slot issue with a fixed 20-cycle decision latency on every session.
- Cuckoo hash tables for instruments, client order IDs and account-instrument pairs, with eviction engines, stashes and software instrument commands.
- Static checks: tick size by multiplicative inverse, maximum quantity, exact 96-bit notional, price collar by cross-multiplication, restricted, halted, missing and stale reference price.
- Exposure per account and per account-instrument pair with check and reserve at one stage, forwarding across all sessions and four-outcome precompute.
- Order state with handles, generations, replace and cancel pending, fills, late, over- and unattributed fills.
- Versioned limit tables with staged writes and an atomic commit on a record boundary, and readback of the ledgers and the order state.

Not in this release: the kill switch and mass cancel, rate buckets, the audit
stream (`m_aud_tvalid` stays low) and the per-account counters. Their ports and
registers exist, `link_up` and `m_aud_tready` are ignored, and the kill
registers only store their values.

## Running

`make lint elab test mutants` is the test command, and `.ci/run` installs what
it needs and runs it. Tools: Verilator 5.052, slang, Yosys with `read_slang`,
Python 3.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint/waivers.vlt` and the Makefile |
| `make elab` | Yosys on the small build: no latch, combinational loop, undriven or multiply driven net. `make elab-large` does the same for the large build |
| `make test` | Every test in `dv/tests.list`: unit tests and top-level tests on both builds |
| `make mutants` | The one-line RTL faults of `dv/mutants.tsv`, each against its test |
| `make model` | The two Murphi models in `model/` with Debian's `rumur`, outside CI (about 1 minute on 8 cores) |

## Measured results

Figures from the runs made for this release on an 8-core machine. Nothing
has been synthesized, timed or laid out, so no clock or area figure is
claimed.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Decision latency, minimum and maximum over every decision of every top-level test | 20 and 20 cycles | 20 and 20 | `make test` |
| Commit boundary: the first record governed by a commit completes at Tc+8 | Tc+8 | Tc+8 (`commit_boundary`, `commit_boundary_large`) | `make test` |
| Top-level tests passing (large and small builds) | all | 36 of 41 in the last full run, the other 5 are known issues | `make test` |
| Lint, Verilator `-Wall` and slang, both builds | clean | clean | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net | clean on both builds (about 12 min small, 17 min large) | `make elab`, `make elab-large` |
| Mutants, one-line RTL faults across ten units | every row killed or waived | 29 of 31 killed (17 rows in control logic), 2 waived as equivalent (`dv/mutants_waived.tsv`) | `make mutants` |
| Throughput with all sessions at full rate over 200,000 orders | no backpressure | not measured | none |
| Mass cancel of 1,000 orders | 6,000 cycles | not built | none |
| Clock on ASAP7 | 390.625 MHz | not run | none |

## Known issues

The list holds every missed target, failing test and feature not yet built.

1. Mass cancel on one session cannot meet its target: 1,000 cancels on one `m_ord` need 6,000 cycles by themselves, and the first cannot leave before about 50 cycles after the kill. This is arithmetic and conflicts with the requirement. It will show in a single-session kill once the kill unit exists.
2. The kill switch, cancel on disconnect and mass cancel, the rate buckets and their rejects, the audit stream and the per-account counters are not built. `m_aud_tvalid` stays low, `link_up` and `m_aud_tready` are ignored and the kill and session cancel registers only store their values.
3. With fewer than four sessions (the small build), a replace that is followed within three slots by an execution report for the same order is rejected with `REPLACE_PENDING`, although the report comes later in the serialization order. The order table cannot know the replace's outcome when it computes the report's release. Tests `replace_fill_same_slot`, `random_mix_gaps` and `reference_prices` fail on it and are listed as known issues.
4. In the small build, `CAPACITY_POSITIONS` rejects start at about 7,430 open account-instrument pairs instead of 8,128 (test `positions_capacity`, a known issue). The large build's capacity run is not written.
5. The specification keeps 64 account-instrument entries for fills, so 65,536 open orders on distinct pairs meet 64 capacity rejects, which does not meet the design review's capacity case in full.
6. Nothing has been synthesized or timed (`make synth` and `make pnr` are not set up). The designers flagged these paths as timing risks: the exposure unit's stage 8 sums, the execution lane's 96-bit subtracts in stages 6 and 7, the configuration unit's tag compares and 484-bit version select, and the 512-to-1 read multiplexers that the macro view of the 65,536-deep tables needs.
7. The 200,000-order run `coid_churn_200k` met capacity rejects in an earlier run, when the venue model's backlog used up the handles. The venue model now paces itself, but the test has not yet passed in a full run of the suite, so it stays a known issue.
8. The Murphi models found rules that the RTL does not yet follow in full: the execution lane's release depends on undecided accepts of its own session in builds with fewer than four sessions (the cause of issue 3 above), and a staging write made between a commit and its boundary must wait for the boundary's hold. Their counterexamples are not yet top-level tests.
9. No formal proof, no coverage measurement and no test of the throughput target have been run.
10. The `no X written` assertions of the RAM checkers cannot fire in Verilator, which is two-state.
11. Elaboration is slow, nearly all of it in the Yosys `check` pass, so the per-landing CI elaborates only the small build. The large build was elaborated clean for this release with `make elab-large`.
