Design review
=============

The plan was reviewed before any RTL was written by reviewers who had no part
in it. They worked concrete cases through it and reported the faults below,
each with the case that fails. A second review of the revised plan added the
cases marked R, and a review of the changes to the kill, audit and lookup units
made after the first release added the cases marked K, and a review of the
tree with the kill, coverage, proof and layout work added the cases marked C. The table gives the fix, or the reason for none, and the test
or run that covers the case. Tests named here are in ``dv/tests.list`` and run
in ``make test``. Where a row says a test is not written, nothing covers the
case yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A valid record and a short malformed record completed one cycle apart fell in one slot, and their rejects overlapped on ``m_rsp``.
     - critical
     - The framer accepts a completing beat only 6 or more cycles after the stream's previous completion.
     - ``framer_length``, ``framing_errors``
   * - DR-2
     - The ownership summary was written without a read, so allocating one handle cleared the live bit of its neighbour and an account kill missed that order.
     - critical
     - Summary split into order-lane and execution-lane halves, read early and forwarded, with a sweep port.
     - ``kill_unit_summary`` (orders sharing summary rows with orders allocated and freed around them), ``kill_account``, ``kill_account_large``
   * - DR-3
     - COID deletes needed a bucket search in a free slot, and at full load the backlog grew until stale entries filled the table.
     - major
     - Each slot position is its own RAM and a location table gives every live key's place, so a delete is one read and one write.
     - ``coid_churn``, ``lookup_load_large``, ``throughput_20k`` (four sessions at full rate). ``coid_churn_50k``, ``coid_churn_200k`` and ``throughput_200k`` run in ``make test-long``.
   * - DR-4
     - A fill for an order cancelled long before arrived after its handle was reused and was dropped as unknown, so it never reached the position.
     - critical
     - A report must match handle, generation, COID, account, instrument and session. An unmatched fill still reaches the position of the pair it names and is flagged.
     - ``fill_after_cancel``, ``order_tiny``
   * - DR-5
     - An entry that moved between the way read and the compare of the in-transit register was found nowhere.
     - major
     - Stash, pending inserts and the entry in transit are sampled in the cycle of the RAM read.
     - ``instrument_eviction``, ``lookup_evict``, ``lookup_race``, ``lookup_race_mid``
   * - DR-6
     - A reallocated handle inherited the execution half of the previous order, so its first fill counted as late.
     - critical
     - Each half carries the generation, and a half whose generation differs reads as a fresh order. Two-lane states are pairs of toggles.
     - ``handle_reuse``, ``order_small_reuse``, ``order_large_reuse``
   * - DR-7
     - Counters, rate buckets and the order half of the order state needed two reads or writes in one slot.
     - critical
     - Both order-state halves are 2R1W. Counters split by lane and rate bucket rows are part of the rate unit.
     - ``order_four``, ``rate_four_sessions`` (one account in consecutive slots on four sessions), ``counters_readback_large``, ``throughput_20k``. No test yet puts an order and a report of different accounts in every slot while checking the counters.
   * - DR-8
     - A buy after a full fill of the same account in the same slot was rejected by the design and accepted by the model.
     - major
     - The same slot's execution report is folded into the order lane's precompute.
     - ``same_slot_fill_limits``, ``exposure_same_slot``
   * - DR-9
     - A fill and a late replace reject stranded 200 of reservation after the order was gone.
     - major
     - The reservation is R of the order's state, recomputed on every event, and the terminal transition releases what is left.
     - ``replace_fill_race``, ``replace_fill_same_slot``, ``replace_fill_same_slot_large``, ``model_replace_fill_undecided``, ``order_directed_small``
   * - DR-10
     - A kill's 1,000 cancels on one session need 6,000 cycles of ``m_ord`` and cannot all leave within the target.
     - critical
     - None for one session, which is arithmetic. Listed as a known issue.
     - ``mass_cancel_spread`` (last beat of the last gate cancel at Tk+1,675), ``mass_cancel_single`` and ``mass_cancel_single_large`` (Tk+6,061 and Tk+6,175, a known issue)
   * - DR-11
     - At full load a slot can produce up to ten audit records in six cycles against one per cycle.
     - major
     - The audit FIFO takes two records a cycle and ``m_aud`` carries two per beat.
     - ``audit_backpressure`` (four sessions, audit sink stalls, no record lost), ``audit_full_rate`` (unit). No top-level run yet combines a flood of unknown-handle reports with a kill under the audit check.
   * - DR-12
     - A Barrett tick check ended after L, and S+9 selected among nine values and settled a 96-bit compare in one stage.
     - major
     - Tick check by a multiplicative inverse, forwarding matches computed early, headroom compares over S+8 and S+9 for four outcomes.
     - ``static_random`` for the function. ``make synth-small SYNTH_FLAGS=--quick`` ran, but its worst paths are unbuffered macro-address fanout, so the ledger and static-check stages are not yet timed on their own.
   * - DR-13
     - The account-instrument table filled at about 45% load while every open order on a distinct pair is legal.
     - major
     - Cuckoo table with twice as many slots as open orders, with a free list of ledger rows.
     - ``positions_capacity`` (8,128 pairs, small build), ``lookup_capacity_pairs_large`` (65,472 pairs and 64 fills, unit level). The top-level large run ``table_capacity`` holds 65,536 live orders and 65,472 positions entries with no ``CAPACITY_COID``.
   * - DR-14
     - An entry untouched for 2^31 commits compared the wrong way against a 32-bit epoch tag.
     - minor
     - Epoch tags are 64 bits internally.
     - ``epoch_wrap``, ``config_random``. No formal proof yet.
   * - R-1
     - A late or unattributed fill found no account-instrument entry after the pair's entry had been freed, so the fill was lost.
     - major
     - A fill allocates an entry, and orders cannot take the last 64 free entries.
     - ``fill_after_cancel`` (cancel with no position, handle reused, then the late fill), ``exposure_realloc``
   * - R-2
     - A fill during a pending replace released the full old notional, leaving too little reserved once the replace took effect.
     - major
     - R is the larger of the remaining notionals under the old and the new terms, recomputed after every fill.
     - ``order_tiny``, ``replace_fill_race``
   * - R-3
     - An insert chose a free position at the lookup, and an eviction moved another key into it before the insert was written.
     - major
     - The carried occupancy of each record in flight follows every engine write.
     - ``lookup_race``, ``lookup_race_mid``
   * - R-4
     - Cancels went through the static checks, so a halt or a stale reference price trapped open orders.
     - major
     - A cancel skips every static and exposure check.
     - ``static_rejects`` (cancel of an order on a halted instrument), ``static_random``
   * - R-5
     - An order that reduced one instrument's position was exempt from every account limit and pushed the account's net past its limit.
     - major
     - The exemption applies limit by limit, and the net limits are never skipped.
     - ``exposure_net_reduce``, ``exposure_rejects``
   * - R-6
     - Fresh handles are issued in ascending order, so after long running the live orders sit in high summary rows and a one-row-per-cycle sweep adds about 2,000 cycles.
     - major
     - The summary is to be swept in 16 banks in parallel, 128 cycles for the large build.
     - ``kill_unit_sweep`` (65,536 handles, live orders on the highest), ``mass_cancel_spread`` (1,000 orders in high handles after about 64,000 orders, last gate cancel at Tk+1,670)
   * - K-1
     - An order had a client cancel pending when its gate cancel reached L, so it got none, and when the venue refused that cancel the order stayed open at the venue under the kill.
     - critical
     - A refused cancel or replace that leaves a live order with no cancel pending, under a kill in force that covers it, sends the order one further gate cancel, ahead of the session's sweep gate cancels that take a slot later.
     - ``kill_unit_recancel``, ``kill_cancel_refused``, ``kill_cancel_refused_large``, ``kill_fill_after_cancel``
   * - K-2
     - A risk desk blocking a list of accounts during a long sweep had every account kill after the first refused with SLVERR.
     - major
     - Eight account kills wait for sweeps, which run one after another in write order. A write is refused only while eight wait, and ``KILL_STATUS`` bits 19:16 give the count.
     - ``kill_unit_accounts``, ``kill_account_burst``, ``kill_account_burst_large``
   * - K-3
     - With ``m_aud`` stalled and the audit hold up, a ``COMMIT`` write waited, so a commit waited for the audit sink.
     - major
     - Up to 16 commit records wait in a queue of their own beside the audit banks, and the hold counts records of slots only. A ``COMMIT`` write while 16 wait is answered SLVERR and changes nothing.
     - ``audit_commit_queue``, ``commit_audit_stall``
   * - K-4
     - With four sessions far apart in the summary, every other read went to the highest row asked for, so a session in the middle waited and its gate cancels missed the Tk+320+n*gap bound.
     - major
     - Reads alternate between the lowest row asked for and the next session in turn.
     - ``kill_unit_spread``, ``random_kill_live_large``
   * - K-5
     - Keys chosen against the hash steered COID removals onto one slot RAM while inserts kept writing it, and the queue of parked removals could overflow.
     - major
     - A budget counts parked removals, inserts planned at S+10 to S+12 and the announced chain move. Inserts go to the stash, chain steps wait and, past the stash, a new COID is refused for capacity while the budget is full. The queue holds eight.
     - ``lookup_collide_small`` (its keys fill the budget, reach the stash and meet allowed ``CAPACITY_COID`` refusals), ``coid_collide``, ``lookup_random``, ``lookup_full_rate_large``
   * - C-1
     - ``.ci/run`` pinned to two cores took 119 minutes, because every testbench was built twice (once with coverage) as one C++ file, and every mutant rebuilt its whole testbench and ran its test to the end.
     - major
     - One build with assertions and coverage serves ``make test`` and ``make coverage``, Verilator's C++ is split into files that compile side by side and that ccache reuses, and a mutant run stops at its first failing check. Measured to the end on two pinned cores of a loaded machine, the tree before the kill sweep change took 7,404 s, of which the test stage took 5,738 s (100 CPU minutes of builds and 125 of test runs), so the aim is not met.
     - ``.ci/run`` (stage times in the verification guide)
   * - C-2
     - ``random_kill_live`` stopped sending the gate cancels of session kill #18 for 884 cycles. Its sweep found about 500 orders whose gate cancels of an earlier kill the venue had not answered, and each took a slot and a credit until L dropped it.
     - critical
     - The ownership summary tracks cancel pending, and the sweep passes over an order that has one. A refusal of that cancel under the kill sends a gate cancel after the refused cancel.
     - ``kill_unit_pending``, ``random_kill_live``, ``random_kill_live_large``
   * - C-3
     - In ``random_kill_live_large`` the testbench saw ``s_ord[1]`` take a beat at cycle 88512 while it counted gate cancels of an account kill as waiting. The RTL and its checker agreed that bit 8+s was low. The testbench held ``s_ord`` per kill, while a kill's gate cancels can come from two sweeps with the bit low between them, and the RTL did not count the cycle right after a refusing report's L.
     - major
     - The specification states to the cycle when bit 8+s reads 1 (Waiting bits and the hold of s_ord). The RTL counts a gate cancel after a refused cancel from the cycle after the report's L, and the testbench checks the hold per sweep.
     - ``random_kill_live_large``, ``kill_live_venue``, ``kill_global``, ``random_kill_mix``
   * - C-4
     - A venue that refuses a gate cancel, or the same order's cancel again and again, could keep a session sending gate cancels after refused cancels ahead of the sweep's.
     - major
     - Each refusal under a kill sends one gate cancel, and after eight gate cancels after refused cancels in a row a waiting sweep match takes the next slot. Both bounds count them.
     - ``kill_unit_refusals``, ``gate_cancel_refused``, ``gate_cancel_refused_many``, ``gate_cancel_refused_large``
   * - C-5
     - The large build ran out of memory in one Yosys process after 40 minutes, and no report said which units hold the small build's 990,267 cells and 4,324 macros.
     - major
     - ``make synth`` elaborates each build once and synthesizes and times each unit in its own process with a memory cap, printing cells, macros and area per unit, and ``make ram-tables`` lists every table with its tiles.
     - ``make synth`` (not every unit finished in this release), ``make ram-tables``
   * - C-6
     - ``make coverage`` was out of CI because three cover points were never hit.
     - major
     - A cover point that no test hits yet is listed by name with its reason and printed as a known miss. Any other miss fails.
     - ``make coverage``
   * - C-7
     - The exposure forwarding proof is bounded at 15 cycles and reaches one active slot ahead of L.
     - major
     - The proof is split into reservation, released notional and net notional tasks. The reservation is proven to 16 cycles in ``make formal``, which reaches the two active slots ahead in all four accept combinations, and the other two to 15 cycles there and to 16 in ``make formal-long``. A copy with the slot-two-ahead select taken from three ahead fails in cycle 15, which 15 cycles would miss. Forwarding from three to seven slots ahead needs 22 cycles and is checked in simulation only, and the induction still does not finish.
     - ``exposure_order``, ``exposure_release_15``, ``exposure_net_15``, ``exposure_release`` and ``exposure_net`` (``make formal-long``), ``szp_exposure_proof_chk`` in every top-level test
   * - C-8
     - The refused-cancel candidate passed from the execution lane to the kill unit on flat ports.
     - minor
     - It passes through ``szp_recancel_if`` with its modports.
     - ``order_tiny``, ``order_gate_tiny``, ``kill_cancel_refused``, ``make lint``
   * - C-9
     - ``eviction_lookup`` was taken out of the suite without a record of what it found.
     - minor
     - It passes on the current tree at four seeds and on the tree where it was added, and it is back in the suite. A new test chooses 13 instrument IDs against the hash that share both rows, fills the rows and the stash, and deletes and reinserts them while orders name all of them, so orders meet chain moves.
     - ``eviction_lookup``, ``eviction_chain_lookup`` (``c_lookup_during_eviction`` hit 17 times)
   * - C-10
     - The positions table queues up to four waiting removals with no budget, so pairs closed at full rate with keys chosen against the hash could overflow it and lose a removal. Found by reading the RTL.
     - major
     - The queue holds eight and a budget counts the parked removals and the cycles with a slot RAM write in the next three. New entries go to the stash while the budget is full, and the capacity rule gives the refusal this can bring, with its bound.
     - ``lookup_park_small`` and ``lookup_park_large`` (pairs pinned so that every insert and free meets one of two slot RAMs whatever the placement, at the four-session rate, queue up to eight, every freed pair looked up again), the overflow assertion of ``szp_lookup_ai_chk`` shown firing on copies without the budget, ``positions_churn``
   * - C-11
     - With positions entries sent to the stash, an order with no room could take the stash entry of the order one ahead while an accepted order further ahead already held it, so two keys shared one stash entry.
     - critical
     - The take-over is refused while a later stage or the stash holds the entry, in the positions and the COID tables.
     - ``lookup_park_small`` (the core checker caught the shared entry), ``coid_stash`` for the COID table, on the small build
   * - C-12
     - The large top-level testbench took 20 CPU minutes and over 7 GB to compile, nearly all in one generated function of the kill sweep's match of 512 handles for four sessions.
     - major
     - The match is a loop over the handles that runs only in cycles with a summary row arriving, so Verilator keeps it as a loop.
     - ``kill_unit_*``, the kill tests of both builds, ``.ci/run`` (build times in its log)
   * - C-13
     - The testbench allowed an ``s_exe`` stall up to two cycles after the count of waiting gate cancels sent again, and no test stalled ``s_exe`` at all.
     - minor
     - Each stall is checked against the count in its own cycle, and a directed test stalls ``s_exe`` behind gate cancels after refused cancels.
     - ``gate_cancel_exec_hold``, ``gate_cancel_exec_hold_large``
   * - C-14
     - The ``s_exe`` hold counted the queue of gate cancels sent again, which takes a refusal a cycle after ``KILL_STATUS`` bit 8+s counts it, so ``s_exe`` took one beat in the cycle after the fourth refusing report's L. Found by the scoreboard's new check that ``s_exe`` takes no beat while four or more wait.
     - major
     - The hold adds the refusal pushed in its own cycle, so both holds follow one count, and the specification says so.
     - ``kill_unit_refusals`` (the hold against the waiting count in every cycle), ``gate_cancel_exec_hold``, ``gate_cancel_exec_hold_large``
   * - C-15
     - The positions table started every new pair at way 0, position 0, so under keys chosen against the hash its budget for parked removals refused thousands of orders with ``CAPACITY_POSITIONS`` while the table was far from full.
     - major
     - A new pair goes to the bucket with more free positions, and a tie and the first position follow a counter that advances with each placement.
     - ``lookup_spread_small`` and ``lookup_spread_large`` (3,824 and 3,950 refused orders before, none after), ``positions_churn``
   * - C-16
     - The testbench's model did not allow the fill's anomaly bit 6 under the waiting-removals rule of the positions table, and ``positions_churn`` did not free pairs at its own target rate.
     - minor
     - The model allows exactly the three cases of the capacity rules as a free outcome, settled by the audit record, and the churn traffic brings pairs back to flat.
     - ``positions_churn``, ``positions_fill_stash``, ``coid_stash``
   * - C-17
     - The small build's units had been timed on different trees and the paths between units not since an old whole-block run, and the large kill, order table and lookup units never.
     - major
     - Every small unit is timed on one tree with the check between units, and the large kill unit is timed. The misses are listed with their paths.
     - ``make synth-units-small``, ``make synth-unit-large UNIT=szp_kill``
   * - C-18
     - In the large build the sweep's held row bits reached the summary's sweep read and the read address of its 192 tiles in one cycle, so ``szp_kill`` missed the clock by 63.8 ps with 749 failing endpoints after buffering, and its read address had -38.9 ps against the 350 ps that the wires across the tiles need.
     - major
     - The sweep chooses each row a cycle before it reads it and registers the row in one copy per bank, which drives only that bank's 12 tiles (14 in the small build). A start finds no read in flight, so the read of block 0 still comes at Tk+23 and every read keeps its cycle and the records it sees.
     - ``kill_unit_*`` (the sweep checker compares every copy with the first, checks that a start reads row 0 and that each session takes its rows in order), the kill tests of both builds, ``make synth-unit-small UNIT=szp_kill`` (+440.1 ps with no failing endpoint, read address +1,698.1 ps against 250 ps), ``make synth-unit-large UNIT=szp_kill`` on an earlier tree of the fix (+341.6 ps with no failing endpoint, read address +1,696.8 ps against 320 ps)
   * - C-19
     - The read address and read enable of a tiled RAM reached hundreds or thousands of macro pins from logic formed in the read cycle, so the buffer tree that placement must add did not fit. The large configuration unit had 1,150.4 ps on ``ce_in`` against the 1,650 ps its instrument table needs, the large exposure unit 1,210.2 ps against 1,610 ps and the small lookup 171.4 ps against 290 ps.
     - major
     - The wrappers can take a read a cycle ahead and drive every tile from a register copy that serves at most 32 tiles. The instrument limit table reads this way, with the lookup's instrument index of S+2, and has 2,255.9 ps. The lookup chooses its rows after the hash, which gives the small build 382.6 ps. The account limits keep their read at S with 1,167.4 ps against the 580 ps their tiles need. The exposure ledger, the order table and the large lookup are still open.
     - ``ram_behavioural`` and ``ram_macro`` (six shapes read ahead), ``config_*``, ``lookup_*``, ``make synth-unit-large UNIT=szp_config``, ``make synth-unit-small UNIT=szp_lookup``
   * - C-20
     - The order table, the execution lane and the exposure unit exchanged rows settled by the accepts of the same cycle across two unit boundaries. ``make synth-units-small`` found 344 failing port bits between them, worst -607.9 ps: ``order_write`` into ``szp_exec`` (-607.9 ps), ``exec_fwd`` (-502.5 ps) and ``exec_write`` (-207.5 ps) back into ``szp_order_table``, and the releases of ``exec_delta`` (-249.8 ps and -155.8 ps), selected by such an accept just before the port. Inside ``szp_order_table`` the accept at L ran into the negation of the stage-9 price, and the forwarded report into the stage-7 change (-101.2 ps) and the partial products of the fill (-53.6 ps), for -197.3 ps on 189 endpoints.
     - major
     - The execution lane takes the accept at L from the decision and settles each report as it registers it, so ``exec_fwd`` and ``exec_delta`` leave registers. The order lane takes the same-slot report's write bit and term from the lane's stage-9 registers instead of the execution write, and the order write on the link leaves the accept for the lane to apply. The order table multiplies the same slot's fill beside the fill taken a stage earlier, forms the new notional less the filled notional at stage 6, subtracts and compares side by side at stage 7, and signs both price variants at stage 9.
     - ``make synth-units-small`` (no failing port bit between the three units, worst 448.0 ps, and each of them meets the clock after buffering), the order unit tests, ``replace_fill_same_slot``, ``replace_fill_race``, ``same_slot_fill_limits``, ``fill_after_cancel`` and their large forms, ``model_replace_fill_undecided``, ``gate_cancel_replace_race``, the same-slot check of ``szp_order_table_chk``, the formal tasks ``exposure_order``, ``exposure_release_15``, ``exposure_net_15`` and the M027 miter
   * - C-21
     - The exposure ledger of the large build still formed its row read at S+4 and drove the 4,096 tiles behind one position address straight from it, with 1,210.2 ps on ``ren_in`` against the 1,610 ps those tiles need (see C-19).
     - major
     - The ledger's account and positions tables are built with ``READ_AHEAD``. ``szp_exposure`` presents each read at S+3 from the stage-3 registers, with the position index that stage 4 would hold, so every tile reads from a register copy at S+4 and each row arrives in the same cycle as before. The tag tables keep their read at L.
     - The exposure unit tests, ``exposure_rejects``, ``lowered_limits``, ``same_slot_fill_limits``, ``random_mix``, ``accept_basic``, ``random_mix_four_sessions``, the formal tasks ``exposure_order``, ``exposure_release_15`` and ``exposure_net_15``, ``make synth-unit-small UNIT=szp_exposure`` (+114.5 ps with no failing endpoint, ledger tiles at 2,293.2 ps on the read address and 2,228.8 ps on the read enable against 570 ps). ``make synth-unit-large UNIT=szp_exposure`` has not finished.
   * - C-22
     - The lookup still formed its slot RAM reads at S from the slot's keys through the hash, so the 1,024 tiles behind one way of a COID or positions lane of the large build were driven from logic of the read cycle, against the 810 ps their wires need (see C-19).
     - major
     - The slot RAMs are built with ``READ_AHEAD``. ``szp_issue`` shows the keys of the next slot on ``szp_slot_if`` from the records it holds and from framers that wait for a last beat, and each lane hashes them at S-1, so every tile reads from a register copy at S and the rows arrive at S+1 as before. Retries, commands and positions readbacks ask for a port a cycle ahead, a chain step picks its entry a cycle before its read, and gate cancels no longer look up. A positions readback takes only a slot that the preview showed free, because in any other slot its port went to an order that the framer may not complete, and the readback would read that order's rows.
     - The lookup unit tests (``lookup_phantom``, ``lookup_race_phantom`` and ``lookup_churn_phantom`` show records that do not come), ``positions_readback_bubbles`` and its large form on four sessions (both fail at ``szp_cuckoo_ahead_chk`` without the readback rule), ``positions_capacity``, ``positions_churn``, ``positions_full_fill``, ``positions_fill_stash``, ``coid_churn``, ``coid_capacity``, ``coid_collide``, ``coid_stash``, ``duplicate_coid`` and its small form, ``instrument_eviction``, ``eviction_lookup``, ``eviction_chain_lookup``, ``accept_basic``, ``throughput_20k``, the framer and issue unit tests, ``kill_account``, ``kill_global``, ``gate_cancel_refused``, ``gate_cancel_replace_race``, ``random_kill_mix``, ``register_corner_cases``, ``counters_readback``, ``make synth-unit-small UNIT=szp_lookup`` (+106.7 ps with no failing endpoint, read address 1,730.6 ps and read enable 1,635.5 ps against 290 ps). ``make synth-unit-large UNIT=szp_lookup`` has not finished.
