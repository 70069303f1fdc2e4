Suizhou-PTR verification
========================

The block is verified at two levels. Unit testbenches in ``dv/unit/`` drive
one unit against a model of its own interface, and the class-based top-level
testbench in ``dv/tb/`` drives ``szp_gate`` in both shipped builds against the
transaction-level reference model in ``dv/model/``. The model and the
top-level tests are written from the interface specification alone. Every
expected decision, reject reason, forwarded record, gate cancel, audit record,
counter and ledger value comes from the model, never from the design.

Testbench and reference model
-----------------------------

The top-level testbench has a client model per session, a venue model per
session that acknowledges, fills, cancels and refuses, a reference price
source, an AXI4-Lite driver and monitors on every output stream. The
reference model keeps the ledgers, the limits with their two versions and
epochs, the order table, the kill state and the slot rule, and it applies the
records of each slot in the serialization order that the specification
gives. The scoreboard checks every record on ``m_ord``, ``m_rsp`` and
``m_aud`` field by field and in order, and at the end of every test it reads
the ledgers and the per-account counters back through AXI4-Lite and compares
them with the model.

Monitors measure the latency of every decision (a test prints
``LATENCY min=.. max=..`` and the runner fails any figure other than 20 and
20), the backpressure on every input, the commit and kill boundaries and the
time of every gate cancel. The model flags every order of a killed target that
is still live at quiescence with no gate cancel sent.

Where the specification leaves an outcome free, the model computes every
allowed outcome and follows the one that the design took. The free outcomes
are a reference price or instrument command that meets an order in flight, an
instrument command between its ``INSTR_CMD`` write and the first status read
that is not busy, a ``CAPACITY_COID`` reject under the conditions of the Hash
tables section, and the slot of a gate cancel.

Test lists
----------

``dv/tests.list`` holds every test of ``make test`` and ``dv/tests_long.list``
the runs that are too long for CI (``make test-long``). Each line gives the
test's name, build, top module, file list, plusargs, time limit and status. A
test with the status ``known-issue`` is run and reported with its reason but
does not fail the target, and the README lists it. A test that passes must
end with the line ``TEST PASSED <name>`` and print no error or failed
assertion, and its latency figures must all be 20 and 20.

Every large-build test first waits about 65,500 cycles for the handle sweep
after reset, which takes about 12 CPU seconds. A large form therefore runs in
``make test-long`` when its small form in ``make test`` checks the same rule
and the large form uses no session beyond the first except to send faster.
Every line, branch and cover point that such a large form alone takes in the
large build must be taken in ``make test`` by its small form or by a unit test.
``dv/tests.list`` names each moved large form and its rule in a comment where
its line was, and ``dv/tests_long.list`` keeps its line unchanged, so it runs
with the same seed. The large forms that run more than one session, and the
tests that the large build alone can run, stay in ``make test``.
``order_rules_large`` stays too, because no other large-build test takes the
branch of the execution lane's release at ``szp_exec_release.sv`` line 103.

Tests that share a testbench and a file list share one binary. The runner
builds each binary once with assertions on and with Verilator's line, branch
and user coverage, splits its C++ so that the files compile side by side at
``-O1``, and starts a binary's tests as soon as it is linked, the longest time
limit first. The top-level testbench stays at ``-O1`` too. At ``-O2`` the
large build took 763 CPU seconds against 262 and the small build 450 against
285, while a large-build test ran only 7 to 14 % faster. The unit testbenches
that differ in their top module or file list differ in a structural parameter
(a table size, a FIFO depth or its storage, or the RAM view). A wrapper module
can hold every size of one testbench in one binary. Without a compiler cache,
the three sizes of the static testbench built in 56 CPU seconds that way and
in 109 as three binaries, about 25 of which went to compiling the simulator's
library twice more. Each size would then need a plusarg that keeps the clocks
and initial blocks of the other sizes still, and a mutant of the unit would
rebuild every size, so each size keeps a binary of its own. Each test writes
its coverage file into its run folder, and ``make coverage`` merges what the
last ``make test`` left, so one build and one run serve both targets. The
results of a run are in ``build/tests/results.tsv``.

The top-level testbench is built for one build at a time with ``JOBS`` compile
jobs, because one generated file of the kill sweep's match logic needs over
4 GB to compile. The unit testbenches are built beside it, ``JOBS``/2 at a time
with two jobs each, and on two cores two at a time with one job each. The unit
builds take about three quarters of the build CPU time (2,614 of 3,404 CPU
seconds on this tree), and built one at a time they would form a chain whose
verilating and linking steps run on one core.
``.ci/run`` caches the compiled objects with ccache, so a mutant that changes
one line recompiles only the files that the line touches.
Note that a mutant that changes a declaration changes the model's header, so
every file of that testbench is compiled again.

Coverage
--------

``make coverage`` reports the RTL's line and branch coverage per build and per
unit and fails below 90 % of the lines or of the branches in a build, on a
missing figure, and on a cover point of ``rtl/sva/szp_cover_*.sv`` that no
test hits. A cover point that no test hits yet can be listed by name with its
reason in ``dv/coverage_exclusions.txt``. It is then printed as a known miss
and does not fail the target, and the README lists it. A listed point that a
run hits is printed too, so that the list can shrink. Exclusions of RTL lines
are listed in the same file with their reasons.

Mutants
-------

``dv/mutants.tsv`` holds the one-line RTL faults, drawn once with ``shuf``
across the units by ``scripts/mutants.py draw``. Each row gives the unit, the
file and line, whether the line is control or data logic, the operator, the
old and new text and the test that must catch it. These are deliberate test
bugs: ``make mutants`` applies each to a copy of the tree, builds that test's
testbench with the flags of ``make test`` and runs the test. A run stops at
its first failing check, and only a failing check of the test counts as a
kill. A build error or a wall-clock time-out is no kill, and the testbench's
cycle watchdog is one. ``make mutants`` reports a row whose line no longer
holds its old text as "line gone" and fails. If the text has only moved, the
row's line number is changed by hand to the line that holds it, a row whose
text is gone leaves the table, and later draws only add rows. The survivors that are waived are listed with their reasons in
``dv/mutants_waived.tsv``, and ``make formal`` proves each of them equivalent.

Planted faults
--------------

A bound checker that no mutant reaches is shown to fire by running a test on a
copy of the tree with one planted fault. These are deliberate test bugs,
applied by hand to a copy and never to the product. Each test was built and
run on the copy with ``scripts/run_tests.py --only``, and then run again with a
higher ``+verilator+error+limit`` so that the assertions after the first one
are listed too. The times are simulation times of the 10-unit clock. The same
tests pass on the tree itself.

.. list-table::
   :header-rows: 1

   * - Checker
     - Planted fault
     - Test and result
   * - ``szp_gate_hold_chk``
     - ``szp_kill`` drives ``order_hold`` with ``waiting & ~found``, so the
       hold of ``s_ord`` comes a cycle after ``KILL_STATUS`` bit 8+\ *s* in
       each cycle in which the sweep puts a match into the buffer
     - ``kill_global`` in the small build (seed 829521) fails at simulation
       time 27,763, about 27 cycles after the kill write, on "s_ord[0] ready
       while KILL_STATUS bit 8 reads 1". Both hold assertions of
       ``szp_kill_chk`` fail in the same cycle. The runner stops at the first
       failed assertion, which is one of ``szp_kill_chk``, so all three were
       seen in a run of the same binary with ``+verilator+error+limit+20``
   * - ``szp_lookup_ai_chk``, ``szp_cuckoo_core_chk``
     - positions budget removed (``place_room`` and ``move_room`` tied high),
       queue of eight
     - ``lookup_park_small``: at 95,045 both "removal queue overflow" of
       ``szp_cuckoo_core`` and "parked removal queue overflow" of
       ``szp_lookup_ai``
   * - ``szp_lookup_ai_chk``, ``szp_cuckoo_core_chk``
     - positions budget removed and queue of four, the design before the
       budget
     - ``lookup_park_small``: the same two at 94,325
   * - ``szp_lookup_coid_chk``, ``szp_cuckoo_core_chk``
     - COID budget removed (``place_room`` and ``move_room`` tied high)
     - ``lookup_collide_small``: at 134,575 "removal budget of 9 exceeds the
       queue" of ``szp_lookup_coid``, then at 134,615 "removal queue overflow"
       of ``szp_cuckoo_core`` and "parked removal queue overflow" of
       ``szp_lookup_coid``
   * - Scoreboard check that ``s_exe`` takes no beat while four or more gate
       cancels after refused cancels wait
     - in the testbench's view, each cycle in which ``s_exe`` is stalled is
       logged as a beat; in a second run of the same copy, three waiting
       count as four
     - ``gate_cancel_exec_hold`` in the small build (seed 3907), on the tree
       before the ``s_exe`` hold fix: with the stalls logged as beats, all 520 are reported, the first at cycle
       10,967; with three counted as four, 103 of the 264 beats are reported,
       the first at cycle 10,954
   * - Check that an accepted order meets the limits of its stamped epoch
     - every limit in the check lowered by one
     - ``exposure_rejects`` in the small build (seed 789087) fails with 7
       errors, one for each order that the test has accepted exactly at a
       limit (open buy, open sell, net long, net short, gross, maximum long
       and maximum short), the first on the order that completes at cycle
       9,971
   * - Check that the decisions of a session leave each port in arrival
       order
     - the testbench holds three rejects on ``m_rsp`` back and hands each to
       the scoreboard behind the next one
     - ``framing_errors`` in the small build (seed 623394) fails with 3
       errors, the first on the record that completes at cycle 8,915,
       decided after the record that completes at cycle 8,925

The lookup faults were planted in the unit testbench, not in a whole-tree
build of the top-level testbench. The other faults were planted in the
testbench of a whole-tree copy and selected by plusargs that exist only in
that copy. Without a fault the copy of the ``s_exe`` faults reports the same
four beats as the tree, which are described under Gate cancels in the
testbench, and the tests of the last two rows pass on the tree.

Gate cancels in the testbench
-----------------------------

The specification leaves the slot of each gate cancel free. The testbench
places each gate cancel in the slot that its audit record names and accepts
that slot only if it belongs to the gate cancel's session, carries no order
record, comes after the sweep starts and after the session's previous gate
cancel, and has its L before the first beat on ``m_ord``. The first beat must
meet the bound of the Order and timing section of the specification, in which
gate cancels sent again after refused cancels are counted. While a gate
cancel's audit record is still outstanding, the testbench treats an empty
``m_aud`` as proof that no earlier gate cancel is to come only from 32 cycles
after the L in question, because the specification gives no cycle for the
audit FIFO write.

The hold of ``s_ord`` is checked against the section Waiting bits and the hold
of s_ord of the specification: per sweep, and for a gate cancel sent again
from the cycle after the refusing report's L. A gate cancel dropped at L shows
nothing at the ports, so the testbench works out from the section Sweep reads
which of them can exist. An order of block *b* that is ruled out after the
boundary by a record whose L is Tk+23+*b*-2 or earlier is passed over by the
sweep and never holds ``s_ord``. Any other such order may have had its gate
cancel take a slot, so a stall of ``s_ord`` that nothing else explains is kept
and judged once the session's gate cancels are known. It is legal from
Tk+26+*b*, the cycle after the earliest entry into the match buffer, up to the
L of that gate cancel. The L is bounded by the slot of the next gate cancel
of the same sweep on the session when one was sent. Otherwise the testbench
applies the offer rule: the gate cancel takes the first slot of its session
with no order record, no possible audit hold, no gate cancel sent again
waiting and a free credit, counted from the cycle by which its match is surely
in the buffer behind every match ahead of it. That cycle comes from the read
at S+*b* when no sweep match lies in a lower block and no other kill is in
progress, and from the bound on the last block otherwise, so in the latter
case the check uses a bound and not the exact cycle. An order that had a
cancel pending at the boundary counts only when the venue refused that cancel
at an L two or more cycles before the bound on the last block. In the kill
tests of this tree every ``s_ord`` stall was explained without a dropped
gate cancel, so none was judged against such a window.

A stall of ``s_exe`` is legal only in a cycle in which four or more gate
cancels sent again wait for a slot, counted as the Refused cancel row of the
specification counts them, from the cycle after the refusing report's L up to
and including the cycle of the slot. A gate cancel sent again that is dropped
at L shows no slot, so for this direction it counts as waiting from its report
on. The scoreboard checks the other direction in every top-level test: once a
kill has been written, no beat of ``s_exe`` may be taken in a cycle in which
four or more of them wait. There it counts only waits that are certain, so a
gate cancel sent again that is dropped at L waits up to the slot of the record
that ruled it out, and one never seen waits only in the cycle after its
report's L. ``gate_cancel_exec_hold`` has the venue refuse the client cancels
of 12 orders under an account kill, between fills on the same ``s_exe``, while
sweep gate cancels at a ``SESSION_CANCEL_GAP`` of 80 hold the session's
credits. In ``make test`` the small build has 657 cycles with four or more gate
cancels sent again waiting and the large build (``gate_cancel_exec_hold_large``)
672, and ``s_exe`` takes no beat in any of them. Before the hold was made to
rise in the cycle after the fourth refusing report's L, both tests failed this
check with one beat at the start of each of their four stretches.

Records open at a reset are not checked in ``reset_mid_traffic``,
``reset_mid_traffic_large`` and ``kill_reset_large`` (plusarg
``+audit_lost_at_reset``). The audit record of a commit is checked against the
looser rule that no record after a commit comes from a slot whose L is before
Tc.

The kill tests written before the model placed gate cancels in their slots
(``kill_global``, ``kill_account``, the mass cancel tests and others) hold the
venue back while gate cancels leave, and the mass cancel tests have the venue
refuse no cancels. The venue answers and refuses during kills in
``kill_live_venue``, ``kill_account_live``, ``random_kill_live``, their large
versions, ``kill_cancel_refused``, ``gate_cancel_replace_race``,
``gate_cancel_refused``, ``gate_cancel_exec_hold`` and ``random_kill_mix``.

Registers and s_ref in the testbench
------------------------------------

The model holds the register outcomes that the Corner cases list of the
specification fixes. The AXI4-Lite driver checks the data of every read that
is answered OKAY against them in every top-level test: a write-only register
reads 0, ``KILL_SESSION`` reads no bit at or above ``NUM_SESSIONS`` and
``STATUS`` reads bit 0 as 0. Every staging command that the environment
issues is compared with the error that the model gives, in which error 3 wins
over error 1 and error 1 over error 2, and error 2 applies to instrument
writes only.

``register_corner_cases`` drives each case of the list and checks the
response, the registers afterwards and the side effect that must not happen.
It runs in both builds, so the ignored ``KILL_SESSION`` bits are 1 to 31 in
the small build and 4 to 31 in the large build.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - What the test checks
   * - ``KILL_SESSION`` bits at and above ``NUM_SESSIONS``
     - A write of those bits alone is answered OKAY, reads back 0, starts no
       sweep and kills no session (an order on every session is accepted).
       With bit 0 added the write kills session 0 alone. While its sweep
       runs, the same value is accepted and a value that clears bit 0 is
       refused. The release with the upper bits set is accepted.
   * - Read of a write-only register
     - Each of the five reads is answered OKAY with 0. The epoch, every
       status register, ``READ_DATA`` and ``STAGE_DATA`` are unchanged, the
       account in ``KILL_ACCOUNT`` is not killed, the entry in ``STAGE_DATA``
       is not staged (an order above its maximum quantity is accepted after a
       commit) and the ID in ``INSTR_ID`` is not inserted.
   * - Global table at an index other than 0
     - ``STAGE_TABLE`` reads back the whole word. A write at index 1 and a
       read-back at index 5 end with error 1 and leave ``STAGE_DATA``
       unchanged, and the global entry reads back unchanged after a commit.
   * - Staging error order
     - Error 3 with an index out of range and with bad tick constants,
       error 1 with bad tick constants, error 1 for a read-back out of range,
       error 0 for a read-back with bad tick constants in ``STAGE_DATA``. The
       error field survives writes of the other staging registers and a
       refused ``STAGE_CMD``, and the next accepted ``STAGE_CMD`` clears it.
       No refused entry is written.
   * - Readback result held
     - The hit bit and ``READ_DATA`` of a hit, and the hit bit of a miss,
       survive writes of ``READ_TABLE``, ``READ_INDEX`` and ``READ_KEY``. While
       a readback runs, the hit bit of the previous one is read and a second
       ``READ_CMD`` is refused. ``READ_DATA`` is compared with the model.
   * - ``STATUS`` during initialization
     - A read offered from cycle 0 is taken in cycle ``INIT_CYCLES`` and
       answered OKAY with bit 0 clear.

Every stall of ``s_ref`` (a cycle with ``tvalid`` high and ``tready`` low
after the port was first ready) is judged by the s_ref hold rule of the
Reference prices section. A stall is legal under the holds of the Record
framing section, or in a cycle in which two updates may wait. A record that
is dropped is no update. Because the write cycle W is not seen at the ports,
each update is taken to wait up to its latest write, T_ref+10+9\ *k*, where
*k* counts the updates that may wait in its cycle T_ref. The check therefore
refuses every stall with fewer than two updates waiting, but it cannot show
that the design holds ``s_ref`` whenever two wait. Every test prints the
stall cycles that it judged, by cause.

``reference_stalls`` sends bursts of 2 to 8 updates back to back while every
active session sends back-to-back orders on instruments that need a
reference price, one session in the small build and four in
``reference_stalls_large``. In the runs of this tree it judged 3,616 stall
cycles in the small build and 1,451 in the large build. Every one of them was
a framing hold. ``reference_hold_large`` sends reference updates against
orders in eight slots of twelve on four sessions, so that orders show two
updates waiting, and it checks that ``s_ref`` is held in each such cycle. In
its run of the list seed, orders showed two waiting updates 8 times and
``s_ref`` was held in all of them.
On a copy of the testbench whose framing hold for ``s_ref`` was one cycle
short, ``reference_stalls`` (seed of the list) failed with 3 stalls against
the rule, the first at cycle 10,424, and 912 of the 915 cycles taken from the
hold were explained by two updates that may wait, which shows how loose the
latest write is as a bound.

The epoch limit check tests the instrument limits under every index that the
order may have seen while an instrument command was in flight. It fails only
when the accepted order breaks them under each of those indices.

Hash-table tests
----------------

The Hash tables section of the specification gives the hash functions, so
tests can choose keys against them. ``coid_capacity`` fills the two buckets of
one COID key to reach a ``CAPACITY_COID`` reject, ``coid_collide`` churns COIDs
that meet on one slot RAM of the COID table, and ``positions_full_fill`` takes
the entries that orders leave free with unattributed fills and then sends
fills that find the positions table full. ``positions_full_fill`` avoids pairs
whose row is shared by eight other entries, so that only the count of entries
decides which fills find the table full. Under busy traffic the condition under
which ``CAPACITY_COID`` is allowed is often true, so the check of that reject is
weak there.

A fill that needs a new entry can find the positions table full while removals
wait, while eight entries in use share a row with its pair, or while every
entry is in use, and the specification leaves the choice to the design in
those cases. The scoreboard holds such a report until the audit stream shows
whether its record carries anomaly bit 6, and the model then takes the same
branch. As for gate cancels, an empty ``m_aud`` counts as proof that no
flagged record is to come only from 32 cycles after the report's L. Twelve
keys that share both rows of a new COID or pair fill its two buckets and the
stash, so there the model requires ``CAPACITY_COID``, ``CAPACITY_POSITIONS``
or anomaly bit 6.

``coid_stash`` finds 16 COIDs that share both rows of the COID table. In each
of 24 rounds it has 8 to 11 of them accepted one at a time, sends five more
in consecutive slots and then cancels them all. From the ninth round on, a
quarter of the burst orders name an unknown instrument, so that an order ahead
is rejected and its stash place is free for the next one. New COIDs are thus
placed in the stash in consecutive slots, and the orders behind them find the
last stash place taken by an accepted order further ahead. The small build has
one session, so its consecutive slots are six cycles apart. The test counts 26
pairs of COIDs accepted into the stash in consecutive slots and 26 refusals of
an order whose order one ahead was refused and whose last stash place an order
further ahead took, with 43 burst orders refused with ``CAPACITY_COID``. The
test has no large form, because COIDs that share both rows of the large
build's table take about 2^28 hashes each to find. ``positions_fill_stash`` opens twelve pairs that share both
rows of the positions table with unattributed fills, checks that a fill on a
thirteenth pair finds the table full, closes one pair so that the thirteenth
takes its place, and checks that a fill and an order on a fourteenth pair are
refused.

``positions_churn`` opens and closes pairs of 8 accounts and 16 instruments at
the full rate of one session, with new orders, late fills, cancels, rejects and
fills. The instruments are chosen so that every pair has a way-0 row of its
own. Half of the new orders go to a pair that holds a position, and every new
order takes the side that brings its pair back to flat, so fills close
positions about as often as they open them. It frees 1,711 pairs in 6,000
records, against its target of one free in ten records, and opens 1,609 of
them again. The positions table's rotating start spreads those entries over
the slot RAMs. ``lookup_park_small`` pins its pairs instead, at the full rate
of four sessions. They share one full way-1 bucket, and each live pair has a
way-0 bucket of its own whose other three positions hold fillers, so every
insert and every free meets position 0 (order lane) or position 1 (execution
lane) of way 0 whatever the table's choice. It allows a
``CAPACITY_POSITIONS`` verdict or a full report beyond the count rule under
the waiting-removals rule of the specification, which is true for most of that
run, so the check of those outcomes is weak there, and when eight or more
entries in use share a row with the pair, counting an entry as in use up to
three cycles after its free. Its main checks are
the lookups: every pair freed during the run is looked up again, some of them
within a few slots, and every freed and held pair is looked up after the run.
``lookup_spread_small`` runs the same traffic with the earlier keys, one way-0
row per pair, and prints the refusals so that the placement can be compared.

``eviction_lookup`` names every instrument while it is inserted into a loaded
table. ``eviction_chain_lookup`` looks up instruments while eviction chains
move them. It finds 13 instrument IDs that share both rows of the small
build's instrument table, inserts 12 of them so that the two rows and the
stash are full, and checks that the 13th is refused as full. Each of the 12 is
then deleted and inserted again in turn for 48 rounds, so that every insert
starts a chain through the other 11, while orders name the 12 back to back.
The model expects every order on an instrument that the table holds to find
it. The test hits ``c_lookup_during_eviction`` 17 times.

Specification audit
-------------------

Each feature of the interface specification is listed below with the
top-level tests that exercise and check it, named as in ``dv/tests.list``.
``table_capacity``, ``throughput_20k``, ``random_mix_four_sessions``,
``rate_four_sessions`` and ``mass_cancel_spread`` run in the large build and the others in the small
build, most of them also with a large form that has the suffix ``_large``.
These checks run in every top-level test and are not repeated in the table:
the latency of every decision, the fields of every decision and audit record
against the model, the ledger, order state and counter readback at the end,
the judgement of every ``s_ref`` stall, the read data that the register map
fixes, and the three invariants below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature
     - Tests
   * - Reset and the initialization sweep: no transfer, valid or ``irq`` in
       reset, no transfer before ``INIT_CYCLES``, a transfer offered in
       cycle 0 taken in cycle ``INIT_CYCLES`` on every port
     - every test (no transfer and no valid, from the second edge of reset),
       ``reset_registers`` (ready signals at every edge of reset, the first
       transfer on every port, a reset alone, in mid-traffic, during the
       initialization sweep and for one cycle), ``reset_first_edge`` (the
       same with the outputs also checked at the first edge of reset),
       ``reset_mid_traffic``, ``kill_reset``
   * - Reset values of every register, reads after writes of every
       read-write register, a read and a write accepted together
     - ``reset_registers``, ``register_access``, ``register_refusals``
   * - Refused accesses (strobe, undefined address, read-only register, busy
       engine, unlisted command, epoch write after the first record,
       ``COMMIT`` with 16 commit records waiting, kill account out of range,
       release while busy, ninth waiting account kill)
     - ``register_access``, ``register_refusals``, ``epoch_wrap``,
       ``kill_release``, ``kill_account_burst``
   * - Framing checks and reasons 1 to 6, the spacing and short-record holds,
       sequence numbers
     - ``framing_errors``, ``order_rules``
   * - Slot rule, serialization order and the latency of 20 cycles
     - every test, ``throughput_20k``, ``random_mix_four_sessions``,
       ``same_slot_fill_limits``
   * - Reasons 7 and 11 to 17
     - ``order_rules``, ``duplicate_coid`` (large build),
       ``duplicate_coid_small``
   * - Reasons 8, 9, 26 and 27, token arithmetic, a change of setting, burst 0
     - ``rate_limits``, ``rate_four_sessions``, ``rate_commit_gate``
   * - Token-bucket refill across the tick wrap
     - ``rate_refill_wrap``
   * - Reason 10 and the kill boundary
     - ``kill_boundary``, ``kill_commit``, ``kill_global``, ``kill_account``
   * - Reasons 18 to 25, the tick by its inverse, the collar, the 96-bit
       notional, stale and missing reference prices
     - ``static_rejects``, ``reference_prices``
   * - Reasons 28 to 34, risk-reducing orders, lowered limits
     - ``exposure_rejects``, ``lowered_limits``, ``same_slot_fill_limits``
   * - Sums at their ends, and the exposure compares over their whole
       range: NET beyond 2^102 toward the order's side, AB and AS above
       2^103, G near its end with frees in the slot one ahead and in the
       order's own slot, the open notional's running totals past 2^104
     - ``net_notional_ends``, ``entry_gross_ends``, ``entry_end_freed``,
       ``net_limit_far_toward``, ``net_limit_far_toward_sell``,
       ``gross_near_end_frees_large``, ``open_totals_wrap``
   * - Reason 35
     - ``table_capacity``, ``table_capacity_small``, ``fill_after_cancel``
   * - Reason 36
     - ``coid_capacity``, ``coid_collide``, ``coid_stash``
   * - Reason 37 and the fill's anomaly bit 6
     - ``positions_full_fill``, ``positions_fill_stash``, ``positions_capacity``
   * - Reservations R and Q, replace and cancel pending, fills, terminal
       orders
     - ``exec_reports``, ``replace_fill_race``, the ``model_`` tests,
       ``random_mix``
   * - A raising replace in the slot of a fill of the same order
     - ``replace_fill_same_slot``
   * - A fill after a cancel of the same order
     - ``fill_after_cancel``, ``kill_fill_after_cancel``,
       ``model_fill_after_cancel``
   * - Handles, generations and reuse after three cycles
     - ``handle_reuse``, ``model_generation_alias``, ``model_fill_after_reuse``
   * - Report matching, anomaly bits 0 to 5, the 8-slot rule, the anomaly
       interrupt
     - ``exec_reports``, ``model_answer_after_venue_cancel``,
       ``model_answer_after_reuse``
   * - Exposure ledgers, entry allocation and free, the 64 entries kept for
       fills
     - ``exposure_rejects``, ``positions_capacity``, ``positions_churn``,
       ``positions_full_fill``
   * - Epochs, the boundary at Tc+8, a commit in a record's fourth beat, the
       staging hold to Tc+40, staging read-back, the epoch wrap
     - ``commit_boundary``, ``commit_fourth_beat`` (large build),
       ``commit_fourth_beat_small``,
       ``model_stage_before_boundary``, ``model_hold_after_boundary``,
       ``register_access``, ``epoch_wrap``
   * - Staging errors 1 to 3
     - ``static_rejects`` (error 2), ``register_refusals`` (errors 1 and 3),
       ``register_corner_cases`` (the order of the errors)
   * - Register corner cases: ``KILL_SESSION`` bits at and above
       ``NUM_SESSIONS``, reads of write-only registers, the global table at
       an index other than 0, the staging error order and its clearing, the
       readback result held, ``STATUS`` read during initialization
     - ``register_corner_cases``
   * - Reference price updates and the s_ref hold rule
     - every test (stalls of ``s_ref``), ``reference_prices``,
       ``reference_stalls``
   * - Instrument commands and their results
     - ``instrument_eviction``, ``register_access``, ``eviction_chain_lookup``
   * - Hash functions
     - the model's check against the specification's values, in every test
   * - A lookup while an eviction chain moves the instrument
     - ``eviction_lookup``, ``eviction_chain_lookup``
   * - Gate cancels: content, order, gap, bounds, sweep reads, overlap of
       kills, releases
     - ``kill_global``, ``kill_account``, ``kill_release``,
       ``kill_account_burst``, ``mass_cancel_spread``, ``kill_live_venue``,
       ``kill_account_live``, ``random_kill_live``, ``random_kill_mix``,
       ``gate_cancel_replace_race``
   * - Gate cancels after refused cancels and the hold of ``s_exe``
     - ``kill_cancel_refused``, ``gate_cancel_refused``,
       ``gate_cancel_refused_many``, ``gate_cancel_exec_hold``
   * - Waiting bits and the hold of ``s_ord``, ``KILL_STATUS`` and the kill
       interrupt
     - every kill test, ``kill_release``
   * - Cancel on disconnect
     - ``kill_disconnect``
   * - Audit stream: one record per decision, gate cancel, flagged report and
       commit, two records a beat, the audit hold, commits under a stalled
       ``m_aud``
     - every test, ``audit_stream``, ``audit_backpressure``,
       ``commit_audit_stall``, ``register_refusals``
   * - Backpressure of a stalled ``m_ord`` or ``m_rsp``
     - ``egress_backpressure``
   * - Per-account counters, read and clear
     - every test, ``counters_readback``, ``counters_clear_race``

The three invariants are checked by the model and the scoreboard in every
top-level test. Reserved exposure is recomputed from the live orders and
position from the fills every 64 records and at the end of the test, and the
ledgers are then read back from the design. Every accepted new order or
replace that raised its R or Q is checked, once applied, against the limits
of the epoch stamped on it: the account is enabled, the net limits hold, the
other exposure limits hold unless the order reduces risk, and the
instrument's flags, maximum quantity, maximum notional and position limits
hold under at least one index that the order may have seen. Every order record must have exactly one decision by
the end of the test, a second decision matches no record, and the decisions
of a session leave each of ``m_ord`` and ``m_rsp`` in the order in which their
records completed.

Synthesis and layout
--------------------

``make synth`` elaborates each build once in Yosys, writes every top-level
unit to its own file and synthesizes and times each unit in its own process,
at full size with the RAM macro view and the ASAP7 slow corner. Each unit is
timed at 2,560 ps with every port given a quarter of the period as its
maximum delay, as mapped and after OpenROAD's buffering before placement
(``buffer_ports`` and ``repair_design -pre_placement``) and hold repair at
the fast corner (``repair_timing -hold``, ``syn/szp_repair.tcl``). It prints
cells, macros and area per unit, the worst setup slack and failing
endpoints, the worst hold slack, and the worst slack of each kind of macro
pin. ``make synth`` runs both builds, each with ``SYNTH_PARALLEL`` units at a
time (two by default).

A registered output reaches its port about 60 ps after the clock at the fast
corner, and the minimum output delay asks for 100 ps, so every unit output
needs hold buffers before the block can meet hold. The hold repair of each
unit run inserts them against the unit's own port budget, which has the
minimum port delays of the block, and aims at 10 ps of slack. It may not
give up setup slack for them, and it may add as many buffers as the unit has
its instances in each of up to two passes, because an output bit takes three to five. The repair sees no wire,
as nothing is placed yet. A unit fails when its setup or hold slack after
repair is negative. ``make ram-tables`` lists every table with its depth, width, ports,
macro and tile count (the RAMs section of the design description).

The same elaboration maps the top-level glue of ``szp_gate`` with every unit
kept as a black box under its instance module name (for example
``szp_framer__g_session_0_u_order_framer``), and each unit run writes its
buffered netlist under that name. OpenSTA then reads every buffered unit
netlist with the glue netlist, links them at ``szp_gate`` and times the whole
block against ``syn/szp_gate.sdc``. The block's ports, like each unit's
ports in its own run, have the minimum delays of the layout constraints
(100 ps on inputs, -100 ps on outputs). Setup is checked with the slow-corner
cell libraries and hold with the fast-corner ones, and the macros have a
single Liberty view that serves both corners. A path between units is timed from
register to register through the glue, so the unit runs' port budgets play no
part in it. The glue is timed as mapped, because buffering and hold repair
run only inside the unit runs, and no wire is modeled anywhere before
placement.

The block run reports six sets of paths, each with its worst slack, its
failing endpoints and its worst paths.

.. list-table::
   :header-rows: 1

   * - Set
     - Paths
     - Checks
   * - Block
     - every timed path of ``szp_gate``
     - setup and hold
   * - Through a unit boundary
     - paths through a data pin of a unit instance (every pin except ``clk``
       and ``rst``)
     - setup and hold
   * - Between units
     - paths that leave a unit through an output pin and end at a register
       or macro pin inside a unit
     - setup
   * - From the input ports
     - paths that start at a data input of ``szp_gate``
     - hold
   * - To the output ports
     - paths that end at an output of ``szp_gate``
     - hold
   * - Between registers
     - paths that start and end at a register or macro
     - hold

The set between units is selected by its endpoints. A wire from one unit
straight into another is a single timing arc across both boundary pins, and
OpenSTA never matches two ``-through`` lists on the same arc. A selection
through an output pin and then an input pin would keep only the paths that
pass a glue cell, such as the readback merge, and miss every direct
connection. Block figures between units from runs before this selection
(+250.7 ps on the tree before the exposure read ahead) cover the glue paths
alone.

The target fails when a unit or the block has negative slack, when a unit
netlist is missing, when the link leaves a module undefined, or when a report
holds no figure or no path. The block's reports and logs are in the ``block``
folder of the run. ``SYNTH_FLAGS=--keep-done`` keeps the elaboration and the
units that an earlier run of the same tree finished, and
``SYNTH_FLAGS=--block-only`` times the block again from an earlier run's
netlists without Yosys.

``make synth-large`` runs the large build the same way, with the four
sessions' framers and egress units synthesized one instance each (28 units).
It synthesizes ``SYNTH_PARALLEL`` units at a time (two by default), each in its
own process with its log beside the unit's folder, and then times the block.
You should start it with ``nohup`` because it takes many hours, and it is not
part of CI.

The layout flow runs unit by unit, because the whole block maps to about
975,000 cells in the small build. A layout run here may take up to 40,000
cells as synthesized (``PNR_CELL_LIMIT``). ``make pnr UNIT=<module>``
synthesizes the unit with the flow, prints its cell and macro count, and
stops with a failure when the count is over the limit. A unit runs at the
small build's sizes where it fits and at reduced sizes that keep its
structure where that helps. The sizes are set in ``syn/config.mk``.
``PNR_UNITS`` holds a run for every top-level unit. A unit that maps to more
than 40,000 cells at every size that keeps its structure keeps its own run,
which fails at the count, and is also laid out by its submodules, each at
the parameters that the unit gives it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Runs of ``make pnr``
     - Parameters
     - Cells as synthesized by the flow
   * - ``szp_framer``
     - whole
     - as instantiated for an order stream
     - 2,094
   * - ``szp_decision``
     - whole
     - no size parameter
     - 5,464 with 9 macros
   * - ``szp_issue``
     - whole
     - one session
     - 5,778
   * - ``szp_rate``
     - whole
     - one session, 256 accounts
     - 19,681 with 6 macros
   * - ``szp_egress``
     - whole
     - no size parameter
     - 28,128
   * - ``szp_egress_cancel``
     - whole
     - no size parameter
     - 8,168
   * - ``szp_config``
     - whole
     - one session, 256 accounts, 4,096 instruments, 8,192 handles
     - 39,574 with 66 macros
   * - ``szp_audit``
     - whole, over the limit
     - 256 accounts
     - 51,840 with 47 macros
   * - ``szp_static``
     - whole, over the limit
     - 4,096 instruments
     - 46,366 with 96 macros
   * - ``szp_kill``
     - whole, over the limit
     - one session, 16 accounts, 1,024 handles
     - 191,975 (hierarchical count), of which the ownership summary about
       147,000
   * - ``szp_kill``
     - ``szp_kill_verdict``
     - one session, 256 accounts
     - 835 with 4 macros
   * - ``szp_kill``
     - ``szp_kill_sweep``
     - one session, 8 accounts, 1,024 handles
     - 37,993
   * - ``szp_lookup``
     - whole, over the limit
     - 512 instruments, 512 handles
     - over 40,000
   * - ``szp_lookup``
     - ``szp_lookup_instr``, ``szp_lookup_coid``, ``szp_lookup_ai``
     - 512 instruments; 512 handles; 512 handles
     - 12,779 with 8 macros; 33,787 with 24 macros; 39,510 with 34 macros
   * - ``szp_order_table``
     - whole, over the limit
     - 512 handles
     - 101,777 with 92 macros
   * - ``szp_order_table``
     - ``szp_order_store``, ``szp_order_free_list``, ``szp_order_notional``
     - 512 handles; 512 handles; none
     - about 8,000, 1,000 and 13,000 (hierarchical counts)
   * - ``szp_exec``
     - whole, over the limit
     - 512 handles
     - 100,595
   * - ``szp_exposure``
     - whole, over the limit
     - 256 accounts, 512 handles
     - over 40,000
   * - ``szp_exposure``
     - ``szp_exposure_ledger``, ``_view``, ``_net``, ``_fill``, ``_readback``
     - 256 accounts and 512 handles for the ledger, none for the others
     - about 14,000, 29,000, 21,000, 14,000 and 6,600 (hierarchical counts)

The kill sweep at 16 accounts mapped to 40,167 cells. At 8 accounts it
keeps the 16 banks of 32 handles that one step compares and the walk of
two rows, and its gate-level tests take a netlist of the small build's sizes
(54,908 cells). The ownership summary keeps 16 banks of 32 handles at any
size and maps to 53,785 cells even at 2 accounts and 512 handles, so it is
laid out only within the kill unit's own run. The lookup's tables map to
macros from 512 instruments and 512 handles; at 256 instruments the
instrument table's eight slot RAMs have 64 rows and map to flops, which
made most of the 225,020 cells of the lookup's earlier layout size. The
exposure unit's order and execution arithmetic (``szp_exposure_order_math``
and ``szp_exposure_exec_math``) map to about 128,000 and 77,000 cells, and the
execution lane's release logic is combinational, so those run only within
their unit's own run. Reduced sizes do not bring the audit and static units
under the limit, because the audit FIFO, commit queue and carry memory and
the 96-bit notional and collar products do not scale with the account or
instrument count (the static unit at 512 instruments still maps to 44,837
cells and the audit unit at 64 accounts to 57,638).

The floorplan is sized at 40 % utilization of the synthesized area. The die
edge holds about 10 pins per um on M4 and M5, so a unit with many port bits
for its area needs a larger die. The issue unit (2,348 port bits) runs at
25 %. The decision runs at 35 %, because the slot interface's read-ahead
ports brought it to 3,072 pins, and pin placement at 40 % found only 3,004
positions on its edge. The kill sweep's 8,776 port bits take pins on M6 and
M7 as well as M4 and M5, which gives 10,924 positions at 25 %. On M4 and M5
alone it needed 9 %, and the detailed route of that die passed 20 GB. The
order store and exposure ledger run at 30 % and the exposure view at 15 %
for their pins, and the kill verdict at 15 %, because its four macros take
most of a die at 40 %. Two kill verdict runs with its macros in rows in the
middle of the core failed detailed route (DRT-0255, no path to some macro
pins), and the run that passed leaves them to the flow's macro placer. The audit unit keeps 30 %, because at 40 % clock tree
synthesis left 262 of its hold buffers unplaced.

The configuration unit runs at 30 % with its 66 macros placed in rows
10 um by 12 um apart in the middle of the core (``syn/szp_pnr_macro_rows.tcl``,
through the flow's ``MACRO_PLACEMENT_TCL``). The flow's macro placer put its
tall 2048-row macros against the die edge 4 um apart, pin placement then put
3,874 of the 4,068 pins within 6 um of a macro, and detailed placement could
not move some of their port buffers past the macros to a free row. That left
6 cells unplaced at 40 % and one input buffer at 30 %. With the macros in
the middle, no pin lies within 6 um of one and detailed placement places
every cell.

The SDC measures every port delay from the clock at one of the unit's own
registers (``-reference_pin``), because a neighbouring unit's registers hang on
the same clock tree and see the same latency, not the ideal edge. Each input
and output gets a quarter of the period as maximum delay. The minimum input
delay is 100 ps and the minimum output delay is -100 ps, so the driving unit
carries the hold budget of a connection and the two ends of a connection
meet. The skew between the clock trees of two units is not covered by this
budget. Note that one register is the reference, so the spread of the unit's
own clock tree falls on its port paths.

A registered output gets about 65 ps of its 100 ps from its flop and wire at
the fast corner, so every output bit takes three or four hold buffers. Hold
repair after clock tree synthesis and global route may therefore add as many
buffers as the unit has instances (``syn/szp_pnr_hold.tcl``), where the flow
allows 20 %. Repair aims at 25 ps of hold slack (``HOLD_SLACK_MARGIN``),
because nothing repairs hold after detailed route and the extracted wires of
the framer and decision took up to 5 ps more than the estimates of global
route. The port hold budget of the SDC is the same at either margin.

``scripts/pnr_check.py`` times the routed design at both corners with the
extracted wires, counts the nets without a wire and reads the router's DRC
count, and it fails the target on any unrouted net, any DRC violation, any
negative slack or any missing figure. The run time is the sum of the flow's
stage times, on a machine shared with other jobs (a load of 4 to 30 on 8
cores). The table gives the runs with ``make pnr UNIT=<module> PNR_CORES=2``,
with slack in ps and area in um^2. The framer and issue runs are of commit
28565c8, and the decision, rate and egress runs are of commit 3cc2e84, whose
RTL of those units is this tree's. They were not run again with this tree's
flow settings, which change no setting of theirs. The instrument table,
order notional, exposure readback, gate cancel queue and kill verdict runs
are of this tree's RTL, with its settings for those units.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Macros
     - Setup WC / BC
     - Hold WC / BC
     - Unrouted nets
     - DRC
     - Run time
     - Result
   * - ``szp_framer``
     - 5,380
     - 568.2
     - 0
     - +1,010.8 / +1,152.0
     - +104.4 / +25.7
     - 0 of 5,235
     - 0
     - 23 min
     - passed
   * - ``szp_decision``
     - 12,344
     - 2,444.1
     - 9
     - +1,159.4 / +1,456.3
     - +54.6 / +19.3
     - 0 of 12,925
     - 0
     - 53 min
     - passed
   * - ``szp_issue``
     - 9,305
     - 1,000.2
     - 0
     - +651.1 / +925.9
     - +34.8 / +14.9
     - 0 of 9,677
     - 0
     - 17 min
     - passed
   * - ``szp_rate``
     - 21,712
     - 4,950.6
     - 6
     - +435.5 / +1,131.1
     - +51.7 / +21.3
     - 0 of 20,615
     - 0
     - 73 min
     - passed
   * - ``szp_egress``
     - 29,043
     - 3,915.1
     - 0
     - +692.8 / +1,091.8
     - +104.0 / +20.8
     - 0 of 28,354
     - 0
     - 65 min
     - passed

   * - ``szp_lookup_instr``
     - 16,512
     - 4,438.7
     - 8
     - +828.5 / +1,219.1
     - +58.3 / +18.8
     - 0 of 15,766
     - 0
     - 83 min
     - passed
   * - ``szp_order_notional``
     - 14,250
     - 1,690.4
     - 0
     - +307.6 / +1,119.3
     - +68.0 / +18.3
     - 0 of 13,618
     - 0
     - 38 min
     - passed
   * - ``szp_exposure_readback``
     - 11,153
     - 1,618.7
     - 0
     - +1,550.9 / +1,754.4
     - +56.4 / +17.5
     - 0 of 11,484
     - 0
     - 31 min
     - passed
   * - ``szp_egress_cancel``
     - 10,788
     - 1,334.5
     - 0
     - +688.8 / +995.0
     - +79.1 / +19.5
     - 0 of 10,528
     - 0
     - 47 min
     - passed
   * - ``szp_kill_verdict``
     - 2,535
     - 1,336.1
     - 4
     - +1,471.1 / +1,707.2
     - +73.1 / +23.0
     - 0 of 1,557
     - 0
     - 10 min
     - passed

The runs that did not pass stopped in the flow, so they have no routed
figures. The decision's run at 40 % on commit 3cc2e84 stopped in pin placement
after 1 min (PPL-0024, 3,072 pins for 3,004 positions), and the run in the
table is its second attempt at 35 %.

.. list-table::
   :header-rows: 1

   * - Unit
     - Run
     - Where it stopped
   * - ``szp_config``
     - 40 %, earlier session
     - detailed placement, 6 cells not placed
   * - ``szp_config``
     - 30 %, 52 min
     - detailed placement, one input buffer (``input2355``) not placed
   * - ``szp_audit``
     - 40 %, alone with synthesis beside it, 56 min
     - detailed placement inside clock tree synthesis, 262 hold buffers not
       placed
   * - ``szp_audit``
     - 30 %
     - started at the end of this tree's runs and not finished
   * - ``szp_static``
     - 40 %, 107 min
     - global route, congestion left after 30 iterations (GRT-0116)
   * - ``szp_kill_sweep``
     - 9 %
     - global route passed; detailed route was stopped in its first iteration at 20.9 GB, because it took the memory that the CI run beside it needed
   * - ``szp_config``
     - 30 %, macros in rows, this tree, 2.5 h
     - the repair after global route, stopped by the machine running out of
       memory; placement, clock tree synthesis and global route had passed
   * - ``szp_lookup_coid``
     - 40 %, this tree
     - detailed route, stopped by the machine running out of memory at
       11.6 GB in its first iteration (setup +190.2 ps and hold +19.2 ps
       after global route)
   * - ``szp_lookup_ai``
     - 40 %, this tree
     - global route, stopped for time (setup +367.9 ps and hold +25.0 ps
       after clock tree synthesis)
   * - ``szp_kill_verdict``
     - 15 %, macros in rows, this tree, twice
     - detailed route, no path to some macro pins (DRT-0255)

The earlier configuration, audit, static and kill sweep runs were made on
the RTL of this tree's read ahead before the static unit's reference queue moved its
hold into the reference framer, which changes neither the configuration,
audit nor kill sweep sources.

Hold repair placed 2,470 buffers in the framer during clock tree synthesis and
none after global route, and the routed framer keeps 25.7 ps at BC. The
decision took 4,198 and 127 hold buffers and keeps 19.3 ps at BC, the issue
unit 1,480 and 70 and keeps 14.9 ps, the rate unit 632 and 383 and keeps
21.3 ps, and the egress unit 562 and 7 and keeps 20.8 ps. The runs peaked at
5.9 GB (framer), 4.2 GB (decision), 3.6 GB (issue), 7.8 GB (rate) and 9.2 GB
(egress). The framer and issue ran one after the other beside the large
synthesis and other jobs. The decision and rate ran side by side and the
egress beside the end of the rate run. Large and small synthesis runs, their
block timing and proofs shared the machine at a load of 4 to 16, and while the
egress routed, the block timing held 16.6 GB and the memory was full, with up
to 9 GB in swap.

``make gate-sim UNIT=<module>`` runs the unit's synthesized netlist in Icarus
Verilog with the platform's cell models, from unknown values through reset,
and checks that every valid, ready and flag output is known for 32 cycles
after reset. The netlist then runs beside the unit's RTL as Yosys elaborates
it before mapping, on the same random inputs for ``GATE_CYCLES`` cycles (4,000
by default) with a reset halfway, and every output bit that the RTL knows must
match in every cycle. A copy of the decision's netlist with three AND2 cells
turned into OR2 cells failed this check with 239 mismatches in 400 cycles.

``make gate-test UNIT=<module>`` runs top-level tests of the small build in
Verilator with the unit's synthesized netlist and the platform's unmodified
RVT cell models in place of its RTL (``dv/gate/gate_test.py``). The netlist
takes the instances whose parameters match those of the netlist, and every
other instance keeps the RTL under a new name, with its checker bound to it.
Each test is built and judged as in ``make test``, without coverage, and the
target fails unless at least one instance took the netlist. ``GATE_TESTS``
names the tests (``accept_basic`` and ``kill_account`` by default). The
netlist's instances carry no checker, so only the scoreboard watches them. A
unit whose layout runs at reduced sizes is synthesized again by the flow at
the small build's sizes for this target (``GATE_PARAMS_<unit>`` in
``syn/config.mk``), so the kill sweep's gate-level tests use a netlist of
54,908 cells. A copy of the framer's netlist with its first three
AND2 cells turned into OR2 cells failed ``accept_basic``, where the scoreboard
found a reject that matched no record.

Without ``UNIT``, ``make pnr`` runs every layout of ``PNR_UNITS``,
``PNR_JOBS`` at a time (two by default, each on ``PNR_CORES`` cores), goes on
past a failed layout and fails if any layout failed. ``make gate-sim`` and
``make gate-test`` run every unit of ``GATE_UNITS`` in turn. Each of the gate
targets uses the flow's synthesized netlist (``1_2_yosys.v``), so it can run
as soon as the synthesis step of a unit's layout run is done.

.. list-table::
   :header-rows: 1

   * - Unit
     - ``make gate-sim``
     - ``make gate-test``, ``accept_basic`` and ``kill_account``
     - Tree
   * - ``szp_framer``
     - passed
     - passed
     - commit 28565c8
   * - ``szp_issue``
     - passed
     - passed
     - commit 28565c8
   * - ``szp_decision``
     - passed
     - passed
     - commit 3cc2e84
   * - ``szp_rate``
     - passed
     - passed
     - commit 3cc2e84
   * - ``szp_egress``
     - passed
     - passed
     - commit 3cc2e84
   * - ``szp_config``
     - passed
     - passed
     - this tree (``gate-test`` with a netlist of 39,508 cells)
   * - ``szp_kill_sweep``
     - passed
     - passed
     - this tree, at 8 accounts and 1,024 handles (``gate-test`` at the
       small build's sizes, 55,671 cells)
   * - ``szp_kill_verdict``
     - passed
     - passed
     - this tree
   * - ``szp_exposure_readback``, ``szp_order_free_list``
     - passed
     - not run
     - this tree
   * - ``szp_lookup_instr``, ``szp_lookup_ai``
     - failed (Layout and gate level in Known issues)
     - ``szp_lookup_instr`` failed, ``szp_lookup_ai`` not run
     - this tree

The kill sweep's ``make gate-sim`` ran its layout netlist at 8 accounts and
1,024 handles, and compared 248,904 output bits over 4,000 cycles with no
mismatch, and the kill verdict's compared 266,112 of 266,112. Its ``make gate-test`` takes the netlist at the small
build's sizes. The framer's ``make gate-sim`` compared 2,019,240 of 2,036,160
output bits and the issue unit's 4,705,344 of 4,717,440, with no mismatch.
The decision's compared 3,249,768 of 3,249,792, the rate unit's (one session,
256 accounts) 1,052,352 of 1,052,352 and the egress unit's 605,760 of
612,864, with no mismatch. The RTL changed the egress outputs 1,881 times in
those 4,000 cycles. The RTL of the configuration unit changed its
outputs only 3 times in the 4,000 random cycles of ``make gate-sim``, so that
compare shows little beyond reset. The epoch checker bound to ``szp_gate``
probes inside ``u_config``, so ``make gate-test UNIT=szp_config`` leaves it
out of the build, and ``make gate-test UNIT=szp_framer`` leaves out the
reference checker, which probes inside the framers. Only the order framer's
parameters match the framer netlist, so it is the one instance that takes
the netlist.

Results of this tree
--------------------

The README gives one line per figure. This section says how each was taken
and what was not run, on a shared 8-core machine.

``.ci/run`` ran on a fresh clone of commit 0e41735, whose RTL, testbench,
proofs and scripts are this tree's (later commits change only layout
settings and documents), with an empty ``HOME`` and eight cores shared with
synthesis and layout runs. It passed in 1,767 s: lint 17 s, elab 44 s,
formal 327 s, test 1,172 s, coverage 17 s and mutants 190 s. ``make formal``
passed its 23 proofs. ``make test`` passed 294 of its 295 tests, the other
being the known issue of the mass cancel on one session, and every
top-level test measured a latency of 20 and 20. ``make coverage`` found 98.7 %
of lines and 98.8 % of branches in each build, with no exclusion, and all 58
cover points hit, and ``make mutants`` killed 39 of its 41 rows, the two waived rows (M020
and M027) surviving as expected. The two-core time was not measured on this
tree. Its last measure, 2,740 s on commit ac8567d with ``JOBS=2`` on two
pinned cores, is from before this tree's added tests.

``make test-long`` was not run on this tree. Of its forms added on this tree,
``open_totals_wrap_large`` passed on its own on the design of commit 8ce01b1,
whose RTL is this tree's. Its last full run, on an earlier
tree, passed all of its tests, and ``throughput_200k`` sent 200,000 orders
and 199,326 reports on four sessions in 300,250 cycles with 236 commits, with
no cycle of ``tvalid`` high and ``tready`` low on any input. Of the forms
added to it on this tree, ``readback_held_order_long`` and
``commands_held_records_large_long`` passed on their own, and
``collar_reference_present_large`` and ``fill_other_side_large`` passed on a
merge of the collar and side-matching fixes before this tree, and were not
rerun on it.
``make formal-long`` was not run on this tree.

Beyond the list, on an earlier tree, the small build's eight broadest random
tests ran with 40 seeds each and six large-build random tests with 5 to 8
seeds each, and every run passed. They were not repeated on this tree. The reference framer's count was checked by
planting three faults in copies of it (an index compare off by one, a table
write pulse dropped and a hold level of 3), each of which a test or an
assertion caught.

``make synth`` ran on this tree's sources with the hold repair of each unit
run, on a clone of the tree before the hold repair's second pass was added.
That pass changes nothing where the first one ends, and the one unit that
needed it, ``g_session[3].u_execution_framer``, was timed again with it. The
large elaboration took 470 s, and the units ran two at a time beside the
layout runs and CI. Every large unit but the order table met setup and hold
after repair, the worst setup slack being the exposure unit's +108.2 ps and
every hold slack at least +10.0 ps. The order table's first repair was
stopped by the machine running out of memory at 12.7 GB, and its second
had repaired 660 of its 4,127 failing output bits after 20 minutes when it
was stopped, because at that rate it would have run past this tree's
session. So the large block was not timed again, and ``make synth`` does not
pass on this tree. The large block figures below are from the run before
the hold repair, with the same RTL, in which no unit output had hold
buffers.

.. list-table::
   :header-rows: 1

   * - Set, large build
     - Worst slack
     - Failing endpoints
     - Worst path
   * - Block setup, slow corner
     - +128.1 ps
     - 0
     - inside ``u_exec`` (``ex`` to ``link.exec_fwd``)
   * - Setup between units
     - +199.6 ps
     - 0
     - ``u_lookup`` to ``u_exposure``
   * - Block hold, fast corner
     - -38.9 ps
     - 1,603
     - ``u_audit`` to ``m_aud_tdata``
   * - Hold from the input ports
     - +68.8 ps
     - 0
     - ``s_axil_awvalid`` to ``s_axil_awready``
   * - Hold to the output ports
     - -38.9 ps
     - 1,603
     - ``u_audit`` to ``m_aud_tdata``
   * - Hold between registers
     - +9.4 ps
     - 0
     - inside ``u_audit`` and ``u_decision`` (carry RAM write address)

Every failing hold endpoint is an output port. The table gives the worst
slack of each output that misses.

.. list-table::
   :header-rows: 1

   * - Output
     - Failing bits
     - Worst hold slack
   * - ``m_aud_tdata``
     - 1,024 of 1,024
     - -38.9 ps
   * - ``m_aud_tkeep``
     - 9 of 64
     - -11.7 ps
   * - ``m_aud_tvalid``
     - 1
     - -22.0 ps
   * - ``m_ord_tdata``
     - 256 of 256
     - -38.8 ps
   * - ``m_ord_tlast``, ``m_rsp_tlast``
     - 4 and 4
     - -38.7 ps
   * - ``m_ord_tvalid``
     - 4
     - -10.4 ps
   * - ``m_rsp_tdata``
     - 256 of 256
     - -38.8 ps
   * - ``m_rsp_tvalid``
     - 4
     - -24.5 ps
   * - ``s_axil_rdata``
     - 32 of 32
     - -38.8 ps
   * - ``s_axil_bresp``, ``s_axil_rresp``
     - 1 and 1
     - -38.7 and -38.3 ps
   * - ``s_axil_bvalid``, ``s_axil_rvalid``
     - 1 and 1
     - -26.3 and -26.1 ps
   * - ``irq``
     - 1
     - -12.5 ps
   * - ``s_ref_tready``
     - 1
     - -17.4 ps
   * - ``s_exe_tready``, ``s_ord_tready``
     - 2 and 1
     - -1.9 and -2.3 ps

``make synth-units-small`` ran on this tree's sources with the hold repair,
and passed. Its units other than ``u_exec`` ran with the second hold pass,
and ``u_exec`` needed none. The units ran one at a time until the
execution lane and then five at a time from the same elaboration, and the
block was timed with ``SYNTH_FLAGS=--keep-done`` (setup 310 s, hold
351 s). Every unit meets setup and hold after repair, the worst setup being
``u_lookup`` with +22.7 ps and every hold slack at least +10.0 ps.

.. list-table::
   :header-rows: 1

   * - Set, small build
     - Worst slack
     - Failing endpoints
     - Worst path
   * - Block setup, slow corner
     - +35.0 ps
     - 0
     - inside ``u_order_table`` (notional product)
   * - Setup between units
     - +232.0 ps
     - 0
     - ``u_lookup`` to ``u_exposure``
   * - Block hold, fast corner
     - +10.6 ps
     - 0
     - ``u_egress`` to ``m_rsp_tvalid``
   * - Hold from the input ports
     - +57.8 ps
     - 0
     - ``s_axil_awvalid`` to ``s_axil_awready``
   * - Hold to the output ports
     - +10.6 ps
     - 0
     - ``u_egress`` to ``m_rsp_tvalid``
   * - Hold between registers
     - +11.4 ps
     - 0
     - inside ``u_audit`` (carry and FIFO RAM write data)

.. list-table::
   :header-rows: 1

   * - Large unit
     - Cells
     - Macros
     - Area (um^2)
     - Worst slack after buffering, own port budget
     - Read address / read enable slack
   * - ``szp_order_table``
     - 537,857
     - 11,776
     - 3,334,448
     - +78.7 ps
     - 1,642.8 / 1,492.0 ps, needs 1,890 ps
   * - ``szp_exposure``
     - 614,613
     - 9,792
     - 2,798,523
     - +108.2 ps
     - 1,684.8 / 1,258.2 ps, needs 1,610 ps
   * - ``szp_lookup``
     - 309,403
     - 7,936
     - 2,237,287
     - +122.5 ps
     - 1,631.3 / 1,549.2 ps, needs 810 ps
   * - ``szp_kill``
     - 233,519
     - 512
     - 187,467
     - +378.5 ps
     - 1,568.6 / 1,186.7 ps
   * - ``szp_exec``
     - 95,880
     - 0
     - 13,256
     - +128.1 ps
     - no macro
   * - ``szp_static``
     - 66,380
     - 768
     - 221,432
     - +719.4 ps
     -
   * - ``szp_audit``
     - 58,221
     - 377
     - 111,622
     - +888.2 ps
     -
   * - ``szp_config``
     - 50,619
     - 540
     - 1,819,363
     - +754.5 ps
     -
   * - ``szp_rate``
     - 23,463
     - 96
     - 30,207
     - +503.7 ps
     -
   * - ``szp_egress``, each of 4
     - 22,708 to 22,864
     - 0
     - 3,405 to 3,424
     - +910.3 ps
     -
   * - ``szp_issue``
     - 19,925
     - 0
     - 2,870
     - +759.0 ps
     -
   * - ``szp_egress_cancel``, each of 4
     - 7,302 to 7,389
     - 0
     - 1,071 to 1,077
     - +433.9 ps
     -
   * - ``szp_decision``
     - 5,023
     - 9
     - 1,867
     - +947.0 ps
     -
   * - ``szp_framer``, each of 9
     - 843 to 1,758
     - 0
     - 136 to 305
     - +825.5 ps
     -

Every unit meets the clock against its own port budget, with no failing
endpoint.

The read slacks are the worst of each pin kind over every tile of the unit,
as ``make synth`` prints them, so a unit's figure may come from a smaller
table than the one whose need is given. The per-unit netlists are flattened apart from the RAM register
copies, so no unit's largest submodules are reported. The large order
table's Yosys pass took 4,499 s and the exposure unit's 3,043 s.

Known issues
------------

The README lists each known issue in one line. This is the detail.

Targets and timing
~~~~~~~~~~~~~~~~~~

* ``mass_cancel_single`` and ``mass_cancel_single_large`` end at Tk+6,061 and
  Tk+6,175 against Tk+6,000. A gate cancel is six beats, so 1,000 gate cancels
  on one ``m_ord`` need 6,000 cycles by themselves. Spread over four sessions
  the same kill ends at Tk+1,675 (``mass_cancel_spread``).
* ``make synth`` fails on the large build. Each unit run now places hold
  buffers before layout, and 27 of the 28 large units meet hold with them.
  The order table has 4,127 output bits that miss hold as mapped, in a
  netlist of about 1.1 million instances after buffering. Its first hold
  repair was stopped by the machine running out of memory at 12.7 GB while
  layouts ran beside it, and its second had repaired 660 bits after 20
  minutes, at a rate that would have taken over two hours, and was stopped.
  The large block was therefore not timed with hold buffers. Before hold
  repair it missed hold at 1,603 output bits by up to 38.9 ps, all at
  registered block outputs such as ``m_aud_tdata``.
* A tiled RAM's read address and read enable must keep a slack after
  buffering of at least the wire delay across its tiles (Read address timing
  in the design description). The large lookup meets its 810 ps with
  1,549.2 ps, but the order table has 1,492.0 ps against 1,890 ps and the
  exposure unit 1,258.2 ps against 1,610 ps. In the last run traced per
  table, the exposure figure was the read enable of the order tag table,
  which follows the port ``lookup.exe_ai_write_valid`` in the same cycle, and
  this tree's run was not traced. The order table figure is the worst read
  enable of the whole unit, which includes tables still read
  with an address formed at S or L, such as the execution lane's read. No
  per-table figure was taken for the order table.
* ``.ci/run`` takes 2,740 s on two cores against the 30-minute aim. An
  earlier tree took 5,533 s. The large forms whose small form checks the same
  rule now run in ``make test-long``, and unit testbenches build two at a
  time. About half of the test stage's CPU time goes to building the
  testbenches, three quarters of that to the unit testbenches, and each
  large-build test first spends about 12 CPU seconds on the handle sweep
  after reset.

Layout and gate level
~~~~~~~~~~~~~~~~~~~~~

* ``make pnr`` fails. The framer, decision, issue, rate, egress and gate
  cancel queue units pass, and so do the kill verdict, instrument table,
  order notional and exposure readback among the submodule runs.
* The configuration unit's run with its macros in rows reached the repair
  after global route (global route passed with no overflow after 19 extra
  iterations, setup +52.2 ps at WC after clock tree synthesis) and was then
  stopped by the machine running out of memory, 2.5 hours in. Its detailed
  route has not run.
* The audit and static units stop at the cell count (51,840 and 46,366). An
  earlier static run at 40 % failed global route with congestion, and an
  earlier audit run at 40 % left 262 hold buffers unplaced.
* The kill sweep at 8 accounts (37,993 cells) with pins on M4 to M7 passed
  pin placement at 25 % and has not run further, because its detailed route
  needs more memory than was free. The ownership summary maps to 53,785
  cells even at 2 accounts and 512 handles, so no run lays it out alone.
* The lookup's COID table (33,787 cells) was stopped for memory in its first
  detailed route iteration at 11.6 GB, and its account-instrument table
  (39,510 cells) was stopped in global route for time. The order store and
  free list and the exposure ledger, view, net and fill have not run.
* No passing run covers the order table's and execution lane's own pipelines
  (about 79,000 and 61,000 cells), the execution lane's combinational
  release logic, the order table's reserve, verdict and commit logic, or the
  exposure unit's order and execution arithmetic (about 128,000 and 77,000
  cells). Covering them needs clocked submodules of under 40,000 cells each.
* The lookup's table netlists fail ``make gate-sim``, because the random
  inputs drive the initialization ports and never clear the macro rows, so
  the netlist reads unknown values where the RTL reads known ones. The
  instrument table's netlist fails ``make gate-test`` (every lookup misses),
  while it passes a directed insert and lookup in Icarus and in Verilator
  with a plain nonblocking flop model, which points to an ordering race
  between the platform's flop models and the RAM model's address sampling in
  a zero-delay simulation. ``make gate-sim`` refuses the order notional,
  which has no reset port.

Proofs
~~~~~~

* The exposure forwarding proof covers the whole window only with a 16-bit
  notional ledger. That it holds at 104 bits rests on the linearity argument
  in the Formal proofs guide, which is not itself proven.
* The epoch reads are proven to 26 cycles in ``make formal-long`` and 20 in
  ``make formal``. A read of the new version after a second commit that
  follows a staging write needs about 36 cycles, and runs to that depth and
  an ``abc pdr`` run did not finish, so that case is checked in simulation by
  ``szp_epoch_proof_chk`` only.
* ``CAPACITY_POSITIONS``, the fill's anomaly bit 6 while five or more
  positions removals wait, and ``CAPACITY_COID`` after four orders ended in
  the last 256 cycles are free outcomes whose bounds are argued and not
  proven, so their checks are weak under busy traffic, and no test makes the
  design report a fill full where the model would let it take an entry.
* The order lane's write at L assumes that the execution lane's copy of the
  order agrees with its own (generation and reservation toggle). Assertions of
  ``szp_order_table_chk`` check this in every simulation, and it is not
  proven.
* The kill sweep's bound on the read of a block, after the row was chosen a
  cycle ahead, is argued within the specification's terms. The sweep checker
  holds a tighter bound in every test, and neither is proven.

Testbench
~~~~~~~~~

* ``coid_stash`` has no large form, because keys that share both rows of the
  large COID table take about 2^28 hashes each, and its ports do not show
  whether a refusal came from an order further ahead or from the stash.
* After a gate cancel dropped at L, the testbench holds an ``s_ord`` stall to
  a bound rather than the exact cycle when a sweep match lies in a lower block
  or another kill is in progress, because the specification gives the read
  of a block only by that bound.
* The check that ``s_exe`` takes no beat while four or more gate cancels after
  refused cancels wait counts one dropped at L only up to the slot of the
  record that ruled it out, because such a gate cancel shows no slot.
* The scoreboard takes an idle ``m_aud`` from 32 cycles after a report's L as
  proof that no flagged record follows, and drops the stalls still waiting for
  judgement at a reset. Both are the testbench's margins, not figures of the
  specification.
* The reset tests ``reset_registers``, ``register_refusals`` and
  ``reset_first_edge`` have no large-build form.
* The hold of ``s_ref`` with two reference updates waiting is reached by
  ``reference_hold_large`` only. With one session the reference table is read
  at most one cycle in six, so every update is written before the next can
  complete, and a planted hold level of 3 passes ``reference_stalls``.
* A beat held by the last-beat hold is accepted from 32 cycles after the
  command's write until the poll that first shows the command ended. The hold
  rises at the 33rd cycle at the earliest and ends when the command takes its
  slot, which the ports do not show, so a hold that stayed up a few cycles too
  long would pass.
* The rule that gives the L of a gate cancel dropped at L does not yet skip
  a slot that a readback takes under the last-beat hold, so a test in which
  both meet would report a stall that the specification allows. No test makes
  them meet.
* In ``read_ahead`` the model accepts ``CAPACITY_COID`` for nearly every
  reused COID, because four or more orders end within 256 cycles, so a design
  that refused some of them that way would pass. The test counts its aimed
  cases from outcomes, and the cycle at which an instrument command takes
  effect is not seen at the ports.

Ledger sums
~~~~~~~~~~~

* P reaches an end of its range only after 2^31 fills, so no top-level test
  takes it there. The exposure unit tests start from a ledger row near an end
  (``exposure_saturate``), and the reference model keeps the rule.

Specification and design choices
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A venue that refuses forever gets one gate cancel per refusal, bounded only
  by the pacing and the rule of eight, because a limit would leave a live
  order under a kill with no cancel.
* A ``COMMIT`` write while 16 commit records wait is answered SLVERR, because
  the commit queue holds 16.
* Only accepted gate cancels are audited, because a gate cancel dropped at L
  leaves no output.
* Kill releases are refused with SLVERR while a sweep is pending or running,
  so that a release never lets a new order into a sweep.
* The execution-lane audit record carries the epoch in force at its L,
  because the slot carries no epoch for reports.
* A RAM wrapper's staged write can land once at the first clock edge of reset
  from power-up register values, because the staged enable is reset only from
  that edge. The tables are cleared after reset, so no row survives it.
* A report matches an order only when the order's new order reached its
  ledger stage before the report's slot (Execution reports in the
  specification). A report up to 10 cycles behind its new order matches
  nothing, because the order lane's state is written at L and forwarding it
  into the execution lane would double the outcome at every stage. A venue
  learns the handle from the forwarded order at T+20, so it cannot answer
  that fast. ``handle_next_slot`` checks both sides of the boundary.
* ``config_busy`` is the OR in ``u_config`` of the units' registered
  initialization flags, and it reaches every framer's ``s_tready`` in the same
  cycle, so that path crosses two unit boundaries. It has not been registered
  yet, because one more cycle of hold at the end of initialization would
  move the first cycle that each port takes a beat.

