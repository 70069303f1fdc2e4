Formal proofs
=============

The formal harnesses in ``formal/`` prove properties of single units with
SymbiYosys and show that two surviving mutants are equivalent to the tree. A
harness drives the unit's inputs freely, constrained only by what the
interface specification guarantees, keeps shadow state (an occupancy counter,
a reference queue, a serial ledger or one tracked entry) and states its
properties as immediate assertions, because Yosys does not take implications
or sequences. The epoch, egress queue and audit FIFO harnesses also assert the
invariants that their k-induction needs, and these are proven with the
properties.
The properties of the exposure, epoch, egress queue and audit FIFO proofs are
also written as concurrent assertions in bound checkers, which are on in every
top-level simulation.

Running the proofs
------------------

``make formal`` runs ``formal/run_formal.py`` on two cores, starting with the
proofs that have a longer limit. Each proof has its own time limit (300 s
unless the table in ``run_formal.py`` gives more), and the target fails on a
failed, undecided or timed-out proof and on a tool that cannot be run. The
reservation task has 1200 s and the epoch reads 900 s, because their bounded
runs spend minutes in each of their last cycles. The released and net notional
at 16 cycles took 1616 s and 710 s on a loaded machine, too long for CI, so
``make formal`` proves them to 15 cycles (``exposure_release_15`` and
``exposure_net_15``) and ``make formal-long`` proves them to 16 before each
release, with limits of 2400 s and 1800 s in ``LONG_PROOFS`` of
``run_formal.py``. Note that 15 cycles leave out the second active slot ahead
of L for these two tasks (see Exposure forwarding below), while the
reservation task keeps 16 in CI. ``make formal-long`` also runs the proofs
that reach the whole forwarding window and the staging writes after a commit:
the three exposure tasks with a 16-bit notional ledger to 22 cycles and the
epoch reads with a free staging hold to 26 cycles (see Narrow ledger and
Staging writes after a commit below). It also runs ``compare_net_ends`` (see
Exposure limit compares below). A proof listed in ``KNOWN_ISSUES`` of
``run_formal.py`` would be run and reported with its reason without failing the target, and none is listed. You
can run single proofs with ``--only``, for example
``python3 formal/run_formal.py --build-dir build/formal --only epoch_stamp``.
The summary gives each proof's outcome, its
engine and whether it is unbounded or bounded to a depth. CI runs the target
after lint and elaboration.

Proofs
------

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and parameters
     - Engine and bound
     - Time
   * - ``fifo_flop_4``, ``fifo_flop_5``
     - ``szp_fifo`` with flop storage, ``DEPTH`` 4 and 5, ``WIDTH`` 4
     - ``abc pdr``, unbounded
     - 4 s and 10 s
   * - ``fifo_ram_4``, ``fifo_ram_5``
     - ``szp_fifo`` with the RAM and the two-entry output stage, ``DEPTH`` 4
       and 5, ``WIDTH`` 4
     - ``abc pdr``, unbounded
     - 5 s and 8 s
   * - ``order_free_list_4``
     - ``szp_order_free_list`` with ``NUM_HANDLES`` 4
     - ``abc pdr``, unbounded
     - 64 s
   * - ``M020_equivalent``
     - ``szp_config_regs`` with the mutant against the tree, small build
     - eqy, ``smtbmc`` with yices, k-induction of depth 2
     - 164 s
   * - ``M027_equivalent``
     - ``szp_exec_view`` with the mutant against the tree, and two copies of
       ``szp_exec_release``
     - ``abc pdr`` on a combinational miter, unbounded
     - 128 s
   * - ``exposure_order``, ``exposure_release``, ``exposure_net``
     - ``szp_exposure`` with ``NUM_ACCOUNTS`` 2 and ``NUM_HANDLES`` 2, full
       ledger widths
     - ``smtbmc`` with bitwuzla, bounded to 16 cycles (the last two in
       ``make formal-long``)
     - 451 s, 1616 s and 710 s
   * - ``exposure_release_15``, ``exposure_net_15``
     - the same
     - ``smtbmc`` with bitwuzla, bounded to 15 cycles
     - 136 s and 130 s
   * - ``exposure_order_narrow``, ``exposure_release_narrow``,
       ``exposure_net_narrow``
     - the same with a 16-bit notional ledger
     - ``smtbmc`` with bitwuzla, bounded to 22 cycles (``make formal-long``)
     - 1253 s, 2276 s and 996 s
   * - ``epoch_stamp``
     - ``szp_config``, two ``szp_framer`` and ``szp_issue`` with
       ``NUM_SESSIONS`` 2, ``NUM_ACCOUNTS`` 2, ``NUM_INSTRUMENTS`` 2
     - ``smtbmc`` with yices, k-induction of depth 8, unbounded
     - 24 s
   * - ``epoch_reads``
     - the same, with the limit reads
     - ``smtbmc`` with bitwuzla, bounded to 20 cycles
     - 403 s
   * - ``epoch_reads_hold``
     - ``szp_config`` alone, with the free staging hold
     - ``smtbmc`` with bitwuzla, bounded to 26 cycles (``make formal-long``)
     - 1563 s
   * - ``egress_queue_3``
     - ``szp_egress_queue`` with ``DEPTH`` 3
     - ``smtbmc`` with yices, k-induction of depth 12, unbounded
     - 116 s
   * - ``audit_fifo``
     - ``szp_audit_fifo`` with the banks, commit queue and high-water level
       of ``szp_audit``, 16-bit records
     - ``smtbmc`` with yices, k-induction of depth 3, unbounded
     - 7 s
   * - ``lookup_freelist_4``
     - ``szp_lookup_freelist`` with ``NUM_HANDLES`` 4
     - ``abc pdr``, unbounded
     - 21 s
   * - ``compare_open``, ``compare_net``, ``compare_gross``,
       ``compare_wrap``, ``compare_step``, ``compare_reduce``,
       ``compare_sign``
     - the limit compare functions of ``szp_exposure_pkg`` at full width
     - ``smtbmc`` with bitwuzla, unbounded
     - 1 s to 15 s each
   * - ``compare_wrap_edge``
     - the same
     - ``smtbmc`` with bitwuzla, a cover of depth 1
     - 1 s
   * - ``compare_net_ends``
     - the same
     - ``smtbmc`` with bitwuzla, unbounded (``make formal-long``)
     - 245 s

The times are from one run of ``make formal`` on cores 0 to 5 of a shared
8-core machine at a load average of about 20, with two proofs side by side.
Solver processes were seen at 15 to 30 percent of a core at that load, so the
times are several times those of an idle machine, and they vary with it. That run passed all 15
proofs in 1881 s, of which the released notional took 1616 s of its 1800 s
limit. The target has not been timed on an idle two-core machine.
The times of the narrow exposure proofs and of the epoch reads with the free
staging hold are from single runs with ``sby``, three side by side at a load
average of about 30. After the ends of NET were added, single runs of
``exposure_order``, ``exposure_release_15``, ``exposure_net_15`` and
``exposure_net_narrow`` passed in 103 s, 40 s, 43 s and 433 s at a load
average of about 14. The other exposure tasks have not been run since.
The compare tasks were timed in a later run of ``make formal``, at a load
average of about 3, that passed all 23 proofs in 233 s (``exposure_order``
115 s, ``exposure_release_15`` 52 s and ``exposure_net_15`` 45 s).
``compare_net_ends`` passed in 245 s in a single run with ``--long --only``.

FIFO
~~~~

The FIFO harness starts in reset, after which reset, push, pop, the pushed
data and the ``almost_full`` level are free. A push counts when ``full`` is low
and a pop when ``empty`` is low. The proof states that:

* ``count`` equals the number of pushes less the number of pops and never
  exceeds ``DEPTH``,
* ``full`` is high exactly when ``count`` is ``DEPTH``, and ``almost_full``
  exactly when ``count`` is at least the level,
* ``empty`` is high whenever ``count`` is zero, and with the RAM it stays
  high for at most one cycle while ``count`` is nonzero (the flop FIFO shows
  every entry at once),
* an entry picked freely among the pushes reaches the head after exactly the
  entries pushed before it and is shown there with its pushed data, so no
  entry is lost, duplicated or reordered,
* ``count`` is zero, ``empty`` high and ``full`` low in the cycle after reset.

Two depths are proven for each storage, a power of two and one that is not,
because the pointers wrap differently.

Handle free list
~~~~~~~~~~~~~~~~

The free list harness keeps the set of handles given out. After reset a
handle can be freed only while it is given out, and a handle can be taken only
while ``head_valid`` is high. The proof states that:

* ``available`` plus the number of handles given out is always
  ``NUM_HANDLES``, so no handle is lost,
* ``head_valid`` is high exactly when ``available`` is nonzero, even while a
  freed handle is read back from the RAM,
* the head is always a handle below ``NUM_HANDLES`` that is not given out, so
  no handle is given out twice,
* a freed handle comes back with the generation it was freed with.

The task ``handles_5`` of ``formal/szp_order_free_list.sby`` proves the same
with 5 handles, where the pointers wrap at a count that is not a power of two.
It passes in about 100 s and is left out of ``make formal`` to keep the target
short. You can run it with ``sby -f szp_order_free_list.sby handles_5`` in
``formal/``.

Exposure forwarding
~~~~~~~~~~~~~~~~~~~

The exposure harness builds ``szp_exposure`` with two accounts and two
positions entries and drives every input freely: the slot (an order and an
execution report in every slot, which includes every interleaving of two
sessions), the lookup results, the limits, the order table's reservation
change and the execution lane's release at stage 8, and the accept at L. The
fill multiplier is replaced by ``formal/szp_exposure_fill_free.sv``, which
places price and quantity side by side with the multiplier's latency, so that
any fill notional can reach the ledger without a product in the solver. The
harness assumes the fill notional below 2^95, as every product of a price and
a quantity is. These tasks keep the ledger widths of ``szp_exposure_pkg``.

The harness keeps its own copy of each account's ledger, changed one record at
a time in slot order, the execution report before the order of its slot. At L
it takes the record's deltas as the lanes gave them at stage 8, the release
variant chosen by the accepts of the one or two slots ahead, and states that:

* the account reservation row is written exactly when the order is accepted
  with a risk check and a known account, and the execution row exactly when
  an active report has a known account,
* the written reserved buy and sell notional equal the serial ledger plus this
  order's reservation,
* the written released buy and sell notional and the net notional equal the
  serial ledger plus this report's release and fill, where the serial net
  stops at -2^103 or 2^103 - 1 and stays there once it has reached either.

Because the serial ledger applies each accepted delta once, a forwarding path
that loses, repeats or misplaces a delta of a record ahead gives a different
value. The gross, the positions ledger and the verdicts are not part of the
proof.

The reservation row (``exposure_order``, the first two points), the released
notional with the execution row's write (``exposure_release``) and the net
notional (``exposure_net``) are separate tasks of ``formal/szp_exposure.sby``,
so that they run side by side and each solver holds only its own cone. All
three are bounded to 16 cycles with ``bitwuzla``. Their model script lists the
steps of ``prep`` without its ``check`` pass, which took most of the time of
building the model and only reports problems. The ledger's sweep of two rows
ends in the third cycle, so the first active slot enters in cycle 3 and
reaches L in cycle 13.
In cycle 15, the last of the bound, the record at L therefore has two active
slots directly ahead of it, and the solver can choose every accept of those
two slots, so the bound covers:

* the report of the same slot and the orders and reports of the two slots
  ahead on either account, in every order of the two sessions,
* the four accept combinations of the two slots ahead and the one-cycle
  accept selection at L,
* the variant sums at stage 9 for the slot one ahead and the write at L of the
  slot two ahead taken at stage 8,
* a release variant chosen by either accept.

It does not cover the whole forwarding window. A record at L in cycle T reads
its rows at stage 4 in cycle T-6, takes the writes made at L from cycle T-7 to
T-1 from the forwarding registers and sees the write made at L in cycle T-8
through the write-back register and the RAM. A full window of active records
ahead of it therefore needs T = 21, a bound of 22 cycles. At the full ledger
width that bound is out of reach. Runs of the three tasks to 22 cycles with
``bitwuzla``, side by side, were stopped after 24 minutes, when the
reservation task had passed cycle 17 and was in cycle 18, the released
notional had passed cycle 16 and the net notional cycle 17. Cycle 17 of the
reservation task took 18 minutes against 3 minutes for cycle 16, so each
cycle took several times the one before. The whole window is proven instead
with a narrow ledger (see Narrow ledger below).

The task ``order_half`` is a k-induction of depth 2 for the reservations
alone, and it is not part of ``make formal`` because its induction step does
not finish. Its invariants tie every pipeline register that the reserved
notional passes to the serial ledger:

* the harness records agree with the unit's slots (active bit, account, the
  order's delta from stage 9) and with the two accept registers,
* each active order's match bit against a slot ahead is set exactly when that
  slot holds an active order of the same account,
* the account RAM, with the write-back register ahead of it, equals the
  serial ledger, and the initialization sweep has cleared the rows below its
  pointer,
* the order lane's read of the account RAM, presented a cycle ahead, holds
  the enable and the account of stage 4 in the RAM's read registers,
* the lane's view equals the serial ledger at every stage from 4 to L, taken
  from the captured write where one is known and otherwise from the RAM read
  data at stage 5 and the registered row at stage 6, and a row still in the
  write-back register at stage 4 is known,
* at stage 9 both sums for the accept of the slot one ahead equal the serial
  ledger plus that slot's reservation, where accepted, and this order's.

Its base case passes, but the induction step ran for 16 minutes with
``bitwuzla`` without finishing, and a single-step induction on the same model
did not finish within 10 minutes either. With ``yices`` instead, the base case
passes in 8 s, but the induction step had not answered its first query when it
was stopped after 14 minutes on a loaded machine. The same invariants were
also tried as lemmas in the bounded run of the reservation task, where each
cycle is checked with the invariants of the cycles before it. That was no
faster (22 s in cycle 13 and over a minute in cycle 14), and it was dropped.
The induction is therefore no result.

Narrow ledger
~~~~~~~~~~~~~

The tasks ``order_16``, ``release_16`` and ``net_16`` of
``formal/szp_exposure_narrow.sby`` build the exposure harness with the macro
``SZP_LEDGER_NOTIONAL_W`` set to 16. The macro sets ``LEDGER_NOTIONAL_W`` in
``szp_exposure_pkg`` and with it every notional field of the rows, views, sums
and the harness ledger, while every other width stays the package's. The
deltas and the fill notional still arrive with 96 bits, and ``nwiden`` keeps
their low 16 bits. The harness keeps the fill notional below 2^13, an eighth
of the range, so a few fills take NET to
either end (-2^15 and 2^15 - 1) and the net task covers the ends and their
stickiness. On a copy whose serial net wraps instead, ``net_16`` fails in
step 17 on the written net notional. The properties are those of the full-width tasks, bounded
to 22 cycles, so the record at L in cycle 21 has an active slot at every
distance from one to seven ahead, in every accept combination, and a write
through the write-back register and the RAM before its read. All three pass
(see the table above).

The result for the reserved and released notional carries over to the
104-bit ledger because these fields are linear in the deltas, with
coefficients that do not depend on the width:

* Each of these fields (reserved buy and sell, released buy and sell) is
  written as one earlier value plus at most two deltas. The earlier value is a
  RAM row, the write-back register or a forwarded write, picked by match,
  active and accept bits. The deltas of the slot one ahead and of the record
  itself are added, or subtracted as inverted bits with a carry-in, in a
  carry-save sum and one final add, all exact modulo 2^W at any width W.
* No select on that path depends on a notional value. The limit checks, flat
  tests, end tests and verdicts feed only the net, the gross, the positions
  ledger and the verdicts, and the accept, the lanes' deltas and the release variants are
  free in the harness. The width changes only the number of bit columns, the
  chunks of the sign tests and the readback split, and these feed no proven
  field.
* A written value is therefore the sum of c\ :sub:`j` x\ :sub:`j` modulo
  2^W over the deltas x\ :sub:`j` of the run, with integer coefficients set by
  the control inputs alone, the same at 16 and at 104 bits. The serial ledger
  gives coefficients of -1, 0 or 1. Because each write adds at most two deltas
  to an earlier value, no coefficient exceeds 44 in magnitude within 22
  cycles.
* The proof at 16 bits covers the run with x\ :sub:`j` = 1 and every other
  delta zero, so each coefficient equals the serial one modulo 2^16. Both
  are below 2^15 in magnitude, so they are equal, and the written values match
  the serial ledger at 104 bits in every run of 22 cycles.

This argument is read from the RTL and is not proven. A change that lets a
notional value steer a select of these fields, or that adds a term other than
a stored value or a delta, needs it checked again.

The net notional is not linear, because its end select depends on its value.
Its end tests read the top two bits of the sum and flags of exact equality
with an end, and they are correct whenever two fills together stay below a
quarter of the range, which holds at both widths. The full-width net task
never reaches an end, which takes 257 of the largest fills, so the ends at
104 bits rest on this argument and on the exposure unit tests.

The narrow proof was shown to fail on a copy of the tree in which the order
lane's view drops the write made at L while the record is at stage 3, seven
slots ahead (``view_q[READ_STAGE] <= '0`` in ``szp_exposure_view``).
``order_16`` fails in cycle 20, a counterexample 21 cycles deep, on the
written reserved notional. Cycles up to 19 pass, so no bound below 21 cycles
catches this fault.

Exposure limit compares
~~~~~~~~~~~~~~~~~~~~~~~

The order lane forms each limit check at stage 8 as one carry-save sum in
``COMPARE_W`` (108) bits, reduced by ``wreduce`` and, for the gross check with
the entry after the slot's own report, one more ``waccumulate``. ``wflags``
turns the sum into registered 12-bit chunk flags, and ``wpositive`` takes its
sign at stage 9. A check fails when the sum is above zero. The harness
``formal/szp_exposure_compare_formal.sv`` proves that this is exactly the test
of the interface specification (Exposure limits) for every input within the
ranges of its sections Range of the sums and Exposure limits:

.. list-table::
   :header-rows: 1

   * - Input
     - Range
   * - NET, and the entry net notional before and after each report
     - -2^103 to 2^103 - 1
   * - G
     - 0 to 2^104 - 1
   * - Reserved and released totals of each side
     - Any 104-bit values whose difference modulo 2^104, the open notional,
       is below 2^104 - 2^96
   * - N, and the reservations, releases and fills of the slot one ahead and
       of the order's own slot
     - 0 to 2^96 - 1
   * - Limits
     - 0 to 2^96 - 1

Every enable and side bit is free, and each side of the ledger has its own
deltas, which covers every combination of accepts and reports that the lane
forms at stage 8. The harness builds the operands with the package's own
functions, in the slots that ``szp_exposure_order_math`` gives them, so a
change to those lists must be made in the harness as well. Beside each operand
it places the term of the specification's sum that the operand stands for,
computed in 128-bit signed arithmetic. For the two totals of a side these
terms are the reserved total and the open notional less the reserved total,
where the open notional comes from a full compare of the two totals. In the
table, AB and AS are the open notional of their side plus the reservation of
the slot one ahead, less the releases of the slot one ahead and of the slot's
own report.

.. list-table::
   :header-rows: 1

   * - Task
     - Proven
   * - ``open``
     - For AB + N - ``open_buy`` and AS + N - ``open_sell``, every operand
       equals its term modulo 2^108, and the sum of the terms lies within
       -2^107 and 2^107 - 1
   * - ``net``
     - The same for NET + AB + N - ``net_long`` and AS + N - NET -
       ``net_short``, where NET includes the fills of the slot one ahead and
       of the order's own slot, and for the two tests of NET against the end
       away from the order's side
   * - ``gross``
     - The same for G + AB + AS + N - ``gross``, with the absolute entry net
       notional after the report one ahead added and those before both
       reports subtracted, without and with the entry after the slot's own
       report
   * - ``wrap``
     - ``wunsigned`` of the reserved total plus ``wreleased`` of the released
       total, as ``open_wrapped`` sets it, is exactly the open notional
   * - ``wrap_edge``
     - A cover that reaches a wrong open notional just outside the bound
   * - ``step``
     - One ``wcompress`` or ``waccumulate`` step keeps the sum of its three
       rows and its carry-in modulo 2^108
   * - ``reduce``
     - ``wreduce`` gives the sum of its operands modulo 2^108 when at most
       one operand is nonzero
   * - ``sign``
     - ``wpositive`` of the flags that ``wflags`` registered from any
       carry-save value is high exactly when that value, read as a signed
       108-bit number, is above zero
   * - ``net_ends``
     - The end test's sum is above zero exactly when NET after the fills is
       at or below -2^103 for a buy, or at or above 2^103 - 1 for a sell

Together these give the specification's test. By the check tasks, the
operands of a check add up modulo 2^108 to the exact sum of the
specification, and because that sum lies within the 108-bit signed range, the
lane's sum read as signed is the exact sum. Each step of ``wreduce`` reads
three rows that no other step reads and writes two new ones, and the last
step writes the result, so by the step task the result keeps the sum of all
operands. The reduce task checks that row schedule in the tool, because an
operand that is dropped or counted twice gives a wrong sum when it is the only
one that is nonzero. By the sign task, ``wpositive`` then fails the check
exactly when that sum is above zero.

The wrap task holds for an open notional up to and including 2^104 - 2^96, one
value beyond the specification's range. At 2^104 - 2^96 + 1, ``wrap_edge``
reaches a released total whose top byte equals that of the reserved total
although the difference wrapped, so the bound cannot be raised.

The proof is split this way because the solver does not finish the chain
whole. A task that compared the flags of the open check, through ``wreduce``,
``wflags`` and ``wpositive``, with the exact test had no answer after 15
minutes. ``wreduce`` against a plain sum in 108 bits passed in 24 s with 3
operands nonzero, but did not finish within 7 minutes with 5 or 7 and within
10 minutes with all 16, nor with all 16 at a 16-bit ledger (24 bits). A plain
sum of the lane's operands against the reference sum took 41 s for the open
check and did not finish within 10 minutes for the net and gross checks, so
the tasks compare term by term. ``net_ends`` adds the same terms in another
order and takes about 4 minutes, so it runs in ``make formal-long``.

The tasks are in ``formal/szp_exposure_compare.sby``, and each of those in
``make formal`` takes 1 to 15 s. You can run one with
``sby -f szp_exposure_compare.sby reduce`` in ``formal/``.

The tasks were shown to fail on copies of ``szp_exposure_pkg`` outside the
tree, each with one deliberate test bug:

.. list-table::
   :header-rows: 1

   * - Planted bug
     - Tasks that fail
   * - ``open_wrapped`` with ``<=`` instead of ``<``
     - ``open``, ``net``, ``gross`` and ``wrap``
   * - ``wreleased`` extending with ones whatever the wrap
     - ``open``, ``net``, ``gross`` and ``wrap``
   * - ``COMPARE_W`` of 104
     - ``open``, ``net``, ``gross`` and ``sign``
   * - the carry-in of every ``wreduce`` step taken from operand 0
     - ``reduce``
   * - ``wpositive`` without the carry through chunks of all ones
     - ``sign``

Every failing task failed in its first step, in 2 s or less, and the other
proof tasks passed. With a ``COMPARE_W`` of 104 the wrap task still passes,
because it states the open notional modulo 2^COMPARE_W, and the check tasks
fail on the range of the sum. The cover of ``wrap_edge`` is not reached with
the first bug, which is exact at 2^104 - 2^96 + 1 and wrong well inside the
bound, nor with a ``COMPARE_W`` of 104, where every value is taken modulo
2^104.

Epochs
~~~~~~

The epoch harness builds ``szp_config`` with two sessions, two accounts and
two instruments, two order framers and ``szp_issue``. The order streams, the
hold, the audit hold and the register writes to ``COMMIT``, ``STAGE_TABLE``,
``STAGE_INDEX``, ``STAGE_DATA`` and ``STAGE_CMD`` are free, so a commit and a
staging write can come in any cycle relative to any beat. The epoch registers
are not written. The harness reads the account, session and global tables at
each order's slot and the instrument table three slots later, each with the
epoch the slot carries. The gate-cancel offer of ``szp_issue`` is tied low, so
every slot holds a client record. A gate cancel takes its slot with epoch 0
and is judged by the order verdict alone, so its reads are not an order's
reads, and the checkers in simulation leave them out as well. The tick check
is replaced by ``formal/szp_config_tick_free.sv``, which gives either verdict
a cycle after its start.

The harness counts the epoch in force from the commit handshakes (a commit at
Tc counts for records completing from Tc+8), finds each record's completion
from its beats, and follows one entry, chosen freely, with its two newest
versions. The ``stamp`` task states that:

* every completed order takes its slot within the slot rule and carries the
  epoch in force at its completion,
* a staging write lands only from Tc+40 after the last commit, never in a
  commit cycle, and is tagged with the epoch after the last commit.

The ``reads`` task adds that every read of the followed entry returns the
version of the reader's epoch, and that this version has not been replaced.
It is bounded to 20 cycles with ``bitwuzla``. A record's reads end at most 7
cycles after its completion: its slot comes within 2 cycles, the instrument
read 3 cycles after the slot and the data 2 cycles after each read. The
tables' sweep ends in the third cycle and a commit can be written from the
first cycles after reset, so its boundary falls near cycle 10, and records
completing on either side of it, the last beat included, have their reads
within the bound. A staging write can land before the first commit, so the
bound also reaches reads that choose between a staged version and the one
before it.

The bound does not reach a staging write that is started between a commit
and its boundary. Such a write lands only from Tc+40, as the ``stamp`` task
proves without a bound, so no read after it is within 20 cycles. A bound
needs over 45 cycles to reach the reads just after such a write, and about 60
to reach a read of the new version after the next commit. The first of these
is proven with a shorter hold (see Staging writes after a commit below), and
``szp_epoch_proof_chk`` checks both in simulation.

The task ``reads_induction`` is a k-induction of depth 2 with ``yices`` for
the reads. Its invariants tie:

* the followed entry's two RAM rows to the two versions, and a staging write
  to that entry to the rows it fetched and the version it chose,
* the epoch counters to the commits still pending,
* every record waiting for its slot to the framer output or the issue stage's
  waiting record, with its epoch and age,
* every reader in flight, including a read one cycle from its data, to an
  epoch whose version is still stored, and to the epoch in force once its
  completion lies after the boundary.

They also state that the tables sweep together and no record is framed before
they finish, that a staged read never waits for the hold or stores, and that
the staging registers stay put while the engine is busy. The task makes no
commit once the committed epoch is two short of the 64-bit wrap, which no run
of the gate reaches.

At depth 8 the induction step was still running after 20 minutes at an
unrolling of five cycles. At depth 2 every run ended in a counterexample from
a state that cannot be reached, each closed by one of the invariants above,
while the time to find one grew to about 9 minutes of processor time. The last
run, with every invariant listed, was stopped after 30 minutes (14 minutes of
processor time, at a load average of about 25) without an answer. The task is
not part of ``make formal`` and is no result.

Staging writes after a commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two changes to the reads proof let a bounded run reach a staging write that
is started between a commit and its boundary.

The first replaces ``szp_config_epoch`` with
``formal/szp_config_epoch_free_hold.sv``. The stand-in keeps the unit's commit
delay and epoch counters, but its staging hold is high for the 10 cycles after
a commit (``COMMIT_DELAY`` plus a ``SHORT_STAGING_HOLD`` of 3, less one) and
free in every other cycle, driven by the harness input ``hold_extend``. The
unit holds for the 39 cycles after a commit, which is one of the hold
sequences the stand-in allows, and the hold drives nothing but the staging
engine, so every run of the unit is also a run of the proof. The stamp
assertions use the short hold, so they state that a write lands only from
Tc+11. In the stand-in, a write started between a commit and its boundary
lands from Tc+16. That is after the data of the last read of the old epoch
(completion before Tc+8, slot by Tc+10, instrument read by Tc+13, data by
Tc+15), so the proof has to show that such a write leaves the version of the
old epoch alone while that epoch is still read.

The second leaves out the framers and the issue stage.
``formal/szp_config_reads_formal.sv`` builds ``szp_config`` alone and makes
the reads itself, each at a free index:

* a read of the account, session or global table carries the epoch in force
  one or two cycles earlier,
* a read of the instrument table carries the epoch in force four or five
  cycles earlier,
* a read comes only if the tables had finished their sweep in that earlier
  cycle.

These are the reads that the stamp task allows. It proves without a bound
that a record carries the epoch in force at its completion and takes its slot
one or two cycles later, and the instrument table is read three cycles after
the slot. The four tables are read independently of one another and in any
cycle, which covers more than the slots give. The entry followed and the
properties are those of the reads task.

Register writes are taken from the end of the sweep, so the first commit can
come in about cycle 3, a write started before its boundary lands from about
cycle 19, and a second commit right after that write has its boundary in
about cycle 28. A bound of 36 cycles would reach the reads just after the
write and most reads of the new version after the second boundary, but that
bound did not finish:

* ``hold_3_36`` of ``formal/szp_config_reads.sby`` passed cycle 24 and was
  stopped in cycle 25 after 22 minutes. Cycles 23 and 24 took 4 and 5
  minutes, and from there each cycle took about twice the one before.
* ``reads_hold_3`` of ``formal/szp_config_epoch_hold.sby``, the same with the
  framers and the issue stage, passed cycle 26 and was stopped in cycle 27
  after 38 minutes, with cycles 24 to 26 taking 5, 10 and 10 minutes. Leaving
  the framers out does not make the run shorter, so the time goes into the
  tables, the staging engine and the epoch counters.

``make formal-long`` runs ``hold_3`` (``epoch_reads_hold``), bounded to 26
cycles, which passes in 1563 s with 7.5 minutes in its last cycle. That bound
reaches a write started between a commit and its boundary and the reads of
both epochs in the cycles after it. It does not reach a second commit after
that write and the reads of the new version after its boundary, which
``szp_epoch_proof_chk`` checks in simulation only.

The task ``hold_3_pdr`` runs ``abc pdr`` on the same model, with the
memories mapped to 18010 latches, for an unbounded proof. It proved two of
its eleven assertions within 2 minutes, but not the others, the reads
included, in 56 minutes, when it was stopped, so it is no result.

With a ``SHORT_STAGING_HOLD`` of 0 (task ``hold_0``, writes from Tc+13), the
proof also passes 24 cycles, in 1035 s. Within that bound a hold of 7 cycles
after a commit is enough as well, so this run does not show the reads failing
through a short hold. The harness was shown to fail on a copy of the tree in
which the staging engine writes over the version it should keep
(``target_version <= !current_select[0]`` in ``szp_config_stage``). The model
of ``hold_3`` fails in cycle 22, a counterexample 23 cycles deep, on the data
of a read.

Egress queue
~~~~~~~~~~~~

The egress queue harness pushes records whose six beats carry an identity and
the beat number. Pushes keep launch order one record time apart and come 5 to
8 cycles ahead of their launch, as the hand-off does, and a gate cancel is
inserted only while ``busy`` is low and no queued or later record launches
within the next 7 cycles, as ``szp_egress`` offers its windows. A reference
queue puts a gate cancel ahead of every record not yet started. The proof
states that:

* every beat belongs to the head of the reference queue, in order, with
  ``tlast`` on the sixth,
* a record starts only at the head and once, so none is lost, duplicated or
  reordered,
* ``count`` is the number of records not yet sent,
* without a stall since the queue was last empty, a record starts exactly in
  the cycle before its launch, so its first beat is shown at the launch.

The proof is a k-induction of depth 12 with ``smtbmc`` and yices. It holds
because the harness also asserts invariants that tie the reference queue to
the queue's own state, and each of them is proven with the properties:

* every record not yet freed sits in the slot that its place in the reference
  queue gives from ``read_index``, with its launch, and the write and due
  pointers lie ``count`` and ``due_count`` slots beyond the head,
* a record beyond the due pointer is no gate cancel, launches 1 to 8 cycles
  ahead and at least one record time after the record before it,
* without a stall, only a gate cancel waits once due, in the cycle after its
  insertion, and a gate cancel in flight sends one beat a cycle inside its
  window,
* the head in flight, ``sending``, the beat number and the output register
  agree with the reference queue's head and the beats already taken.

``DEPTH`` 3 is proven in ``make formal``. The depth changes only where the
pointers wrap, and 3 is not a power of two. The task ``depth_6`` (the size of
the ``m_ord`` buffer) passes the base case but its induction step did not
finish within 15 minutes, so it is left out.

Audit FIFO
~~~~~~~~~~

The audit FIFO harness builds ``szp_audit_fifo`` with the sizes of
``szp_audit`` (two banks of 56 records on the RAM, a commit queue of 16 and a
high-water level of 80) and records of 16 bits, because the data does not
reach the properties. Up to two records arrive in each cycle, a commit can be
written in any cycle in which ``commit_full`` is low (``szp_config_regs``
refuses it otherwise), and ``m_aud_tready`` is free. A record can form only 11
to 15 cycles after a cycle in which the hold was low, which covers a slot
record (formed at S+11, with S at most T+4) and a gate cancel (which starts
only while the hold is low). This allows two records in every cycle, more than
the slot rule gives. The proof states that no bank is pushed while full and
that no commit is staged onto a valid queue entry, so no record is lost.

The proof is a k-induction of depth 3 with ``smtbmc`` and yices, and it rests
on these invariants, proven with the properties:

* each bank's ``count`` is the sum of its RAM, read and output stage entries,
  at most ``BANK_DEPTH``, and ``full`` follows it,
* the two banks differ by the difference of the write and read bank pointers,
* the hold follows the load of the cycle before, and for every cycle i back
  in which the hold was low the banks and the write register hold at most
  79 + 2i records, and never more than 111,
* the waiting commit count equals the queue entries, the staged commit and
  the commits in the output register, the entries form one run from
  ``queue_head`` to ``queue_tail``, and ``commit_full`` is set exactly when 16
  wait.

The task ``small`` proves the same with banks of 18 and a high-water level of
4, which leaves the same single place of slack. With a high-water level of 6
in that build, ``abc bmc3`` finds a bank overflow in 21 cycles, which shows
that the properties can fail and that the rule has no more slack than stated.
The order of the records on ``m_aud`` and their numbering are not part of the
proof.

Positions index free list
~~~~~~~~~~~~~~~~~~~~~~~~~

The free list harness sweeps every row once after reset, as the positions
table does, then pops and returns freely. A pop takes a valid head (the first
pop takes head 0 and a second pop in the same cycle head 1), and a return
gives back an index given out. The proof states that:

* ``count`` plus the indices given out is always ``NUM_HANDLES``,
* every valid head is an index below ``NUM_HANDLES`` that is not given out,
  and the two heads differ, so no index is handed out twice,
* a free index is offered within two cycles, so none is lost.

Checkers in simulation
~~~~~~~~~~~~~~~~~~~~~~

``szp_exposure_proof_chk`` is bound into ``szp_exposure`` and keeps the same
serial account ledger at the build's size, taking the fill notional at stage 4
from the multiplier. ``szp_exposure_ends_chk`` is bound beside it and covers
the sums that the proof leaves out. Every NET, G, P and entry net notional
written at L must equal the row before it (the lane's view at L) changed once
by the report, stopping at its ends and staying there. An order checked
against a NET or P at an end must fail an exposure limit, for NET one no
higher than the net limit of its side. The exposure unit tests compile it as
well, and ``exposure_saturate`` fails on its NET assertion when it is run on
the tree before the ends were added. ``szp_epoch_proof_chk`` is bound into ``szp_gate``,
counts the epoch in force from ``COMMIT`` and the epoch registers, checks the
stamp of every client order at its slot against its completion on ``s_ord``,
follows both versions of every entry of the four limit tables and checks
every pipeline read and every staging write, including the staging tag (not
checked for a write during which the epoch registers were loaded, which the
proof leaves out). The reads of a gate cancel's slot are not checked. The
checker marks them by table, at the slot for the account, session and global
tables and three cycles later for the instrument table, and writes the marks
into the ``szp_config_chk`` instance of ``u_config``, whose version check
leaves the same reads out. In a unit testbench of ``szp_config`` the marks
stay clear. The top-level tests ``commit_boundary``, ``epoch_wrap``
and ``model_stage_before_boundary`` of the small build pass with the tag
check. Both are compiled into every
top-level test through ``rtl/szp_sva.f``, and their binds sit in their own
files, because the unit testbenches compile ``szp_common_bind.sv`` without
them.

``szp_egress_queue_chk`` keeps the egress queue proof's reference queue for
every queue of every session, and checks each beat, each start, ``count`` and
the launch cycle against it. The egress unit tests (``egress_*``) and the
top-level test ``random_mix`` of the small build pass with it. No test of the
large build has been run with it. The audit FIFO proof's properties are checked in
simulation by ``szp_fifo_checker`` (no push into a full bank) and
``szp_audit_fifo_chk`` (the commit limit, the commit queue and the order and
numbering of every record).

A checker was shown to fire by running its unit test on a copy of the tree
with one planted fault:

.. list-table::
   :header-rows: 1

   * - Checker
     - Planted fault
     - Test and result
   * - ``szp_egress_queue_chk``
     - ``mark`` compares the launch with ``cycle + 2``
     - ``egress_launch`` fails on "record started before its launch without
       a stall"
   * - ``szp_egress_queue_chk``
     - a gate cancel is written at ``read_index`` instead of the slot before
       it
     - ``egress_cancel`` fails on "beat not from the head of the queue in
       order"

The exposure proof was shown to fail on a copy of the tree in which the order
lane's select of the slot two ahead at stage 8 takes the match bit of the slot
three ahead (``ahead(stage_q[DELTA_STAGE].ord_match, 3)`` in the
``szp_exposure_order_math`` instance). ``exposure_order`` fails in cycle 15, a
counterexample 16 cycles deep, on the written reserved notional. Cycle 14
passes, so the earlier bound of 15 cycles would not have caught this fault.

Waived mutants
~~~~~~~~~~~~~~

Each equivalence run applies the mutant's row of ``dv/mutants.tsv`` to a copy
of the file in the build folder, and fails if the line no longer holds the
row's old text.

M020 is proven with eqy on ``szp_config_regs``. The outputs are grouped, so
eqy runs 5 solver jobs instead of 223. The ``sat`` strategy of eqy is not
used, because it reported a copy with ``bvalid`` reset high as equivalent,
while the ``sby`` strategy finds that difference.

M027 is proven with a miter, because eqy did not finish partitioning
``szp_exec``, the smallest module at whose ports the mutant cannot be seen. The
miter states that the mutated ``szp_exec_view`` gives the same view as the
tree apart from ``candidate_distance`` on a record whose ``candidate`` bit is
clear, and that ``szp_exec_release``, the only reader of that field, gives the
same outputs whatever ``candidate_distance`` such a record carries. That no
other module reads the field was checked by reading the source and is not
part of the proof.

Limits
------

At the full ledger width the exposure proof is bounded to 16 cycles, which
reaches records at L with two active slots ahead in all four accept
combinations. The whole forwarding window, seven slots ahead and a row written
to the RAM before the read, is proven to 22 cycles with a 16-bit notional
ledger only, and its carry-over to 104 bits rests on the linearity argument of
Narrow ledger, read from the RTL and not proven. The bound is also a limit: a
record whose forwarding goes wrong only after more than 22 cycles from reset
is not covered, and the inductions of the reservations (``order_half``) and
of the released and net notional do not finish. ``szp_exposure_proof_chk``
checks every distance in simulation. At full width no reserved or released
notional in the proof grows past the sum of a few 96-bit deltas, so the wrap
of the 104-bit ledger is not reached, while the 16-bit proof does wrap. For
the same reason NET reaches its ends only in the 16-bit proof. The
gross, the positions ledger (the account and instrument pairs) and the
verdicts are not proven, and the fill multiplier is replaced in the proof.

The limit compares are proven in parts (see Exposure limit compares above).
That ``wreduce`` keeps the sum of all its operands rests on the step task, the
reduce task with one operand nonzero and the row schedule as read from the
RTL. The harness lists the operands as a copy of the order lane's lists, and
which rows, deltas and accept combination reach them is not part of these
tasks.

The epoch stamp, the staging hold and the staging tag are proven unbounded,
but the reads are bounded. With the framers, 20 cycles reach commits in every
cycle of the first records' beats, the last beat included, and those records'
reads. A staging write that is started between a commit and its boundary, and
the reads just after it, are reached only with the free staging hold and with
the reads taken from the stamp proof's timing, to 26 cycles. No proof reaches
a second commit after such a write and the reads of the new version after its
boundary. The epoch registers are not written in any of these proofs, and the
tick check is replaced.

The egress queue is proven with ``DEPTH`` 3 only. The induction with
``DEPTH`` 6 did not finish within 15 minutes.

The audit FIFO proof covers the loss of a record through a full bank or an
overflowing commit queue, with the hold rule taken as an assumption on when
records can form. It does not cover the order or numbering of the records on
``m_aud``, which ``szp_audit_fifo_chk`` checks in simulation. A bounded run of
that order with one marked record among blank ones took 13 s for its seventh
cycle with ``abc bmc3`` and grew with every cycle, and it was left out.
