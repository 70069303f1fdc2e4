Protocol models
===============

Two Murphi models in ``model/`` check the order protocol and the ledger
pipeline at the smallest sizes at which requests collide. The order lifecycle
model plays client, gate and venue against each other with every interleaving
and checks that the gate's reservations, positions and handles stay right. The
slot pipeline model runs the ledger stage cycle by cycle, with its reads,
forwarding, four-outcome precompute and epoch-versioned limits, and checks
every value used at L against a serial reference. The decisions listed under
each model are rules of the gate's behaviour that the models forced.

Running the models
------------------

``make model`` runs ``scripts/run_model.sh``, which translates each
``model/*.m`` with rumur, compiles the verifier with ``cc -O2 -mcx16`` and runs
it with a limit of 5 minutes. The target is not part of CI. Install rumur
with ``apt-get install rumur``. A run fails on any invariant, assertion or
deadlock, and also when a ``cover`` statement is never reached, so a model
whose checks became vacuous does not pass.

.. list-table:: Results, rumur 2025.02.02
   :header-rows: 1

   * - Model
     - Start states
     - States
     - Rules fired
     - Check, 2 threads
     - Check, 8 threads
     - Generate and compile
   * - ``order_lifecycle.m``
     - 1
     - 987,720
     - 5,772,068
     - 24 s
     - 7 s
     - 9 s
   * - ``slot_pipeline.m``
     - 2
     - 639,543
     - 1,948,602
     - 43 s
     - 14 s
     - 54 s

The slot pipeline count splits into 171,384 states from the ledger start state
and 468,159 from the epoch start state. The verifier uses every hardware thread
of the machine on which rumur ran.

Order lifecycle model
---------------------

The model holds one account, two instruments, one gate handle and two orders.
The second order can reuse the handle after the first has ended, with the
first order's COID or another, on either instrument. Prices are 1 or 2 and
quantities 1 to 3, small enough that every reservation is a small integer.

The client sends a new order, and up to two cancels or replaces in a run. The
gate decides each record atomically in serialization order, with the
duplicate COID, capacity, unknown order, pending and ``QTY_BELOW_FILLED``
rules. Accepted records go to the venue over an ordered channel of depth 2.
The gate can also issue one gate cancel per run for a live order without a
pending cancel, as a kill would.

The venue acknowledges or rejects a new order, applies or refuses a replace,
answers a cancel with ``EXEC_CANCELLED`` or ``EXEC_CANCEL_REJECTED``, fills
in any split, and cancels on its own. Its reports travel over an ordered
channel of depth 3. One fill per run can instead take a side path and reach
the gate at any later point, ahead of or behind the reports sent around it,
which produces late fills and fills that overtake a replace answer. Once per
run the venue can misbehave and fill one more than its leaves.

When everything has settled, the model checks the end state and starts again
from reset, so a run is a cycle and rumur's deadlock check covers progress.
Every rule other than the restart uses up a budget or moves a message
forward. From a state in which the orders cannot all end, every path therefore
runs into a state with no enabled rule, which rumur reports as a deadlock.

Properties
~~~~~~~~~~

* The open notional and quantity held for the order equal R and Q of
  the interface specification, Orders and their reservations, after every step.
* The account's open notional and quantity are the sum over live orders, and
  never negative.
* The order lane only raises R and Q, and the execution lane only lowers them,
  so each ledger half is an accumulator that moves one way.
* A terminal order holds nothing. Its reservation is released in the step that
  ends it, and nothing after that releases again.
* Every flagged report (unknown, unexpected, late fill, unattributed fill)
  leaves the order state and every reservation unchanged.
* The gate's position per instrument plus the fills in flight equals what the
  venue executed, so no fill is lost or counted twice.
* The handle is free exactly when its order is terminal, and each order frees
  it once.
* At rest, with every channel empty, the gate and the venue agree on which
  order is live and on its quantity, price and filled quantity, and nothing is
  pending.

What it leaves out
~~~~~~~~~~~~~~~~~~

One account, one side and one handle, so ``ORDER_MISMATCH``, sells, report
matching by side and the free-list order of several handles are not exercised. Static and exposure
checks are not modeled, because a rejected record changes nothing. The second
order's price is fixed at 1. Budgets cap a run at two cancels or replaces, one
gate cancel and one faulty fill. Records are decided atomically, because
timing inside the gate is the subject of the slot pipeline model.

Findings and decisions
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Counterexample
     - Decision
   * - A buy of 1 at 1 is replaced to 1 at 2 (R becomes 2). The venue fills 1
       at 1 before it sees the replace. Releasing the fill quantity times the
       order's price releases 1 and leaves 1 reserved while R is 0.
     - A fill releases the fall in R and Q, never the fill times the price.
       During a pending replace R stays max(\|p\| (q-c), \|p'\| (q'-c)) and
       both terms fall with c.
   * - A buy of 2 with a cancel pending is filled 2, and the venue then
       answers ``EXEC_CANCEL_REJECTED``. Checking for terminal only after a
       fill left the order live with no leaves, its handle and COID held for
       ever. The same happens with ``EXEC_REPLACE_REJECTED``.
     - The terminal rule is a state rule, checked after every event. An order
       is terminal when its leaves are zero and no replace or cancel is
       pending, or on ``EXEC_CANCELLED`` or ``EXEC_REJECTED``.
   * - A replace from 1 to 3 is applied by the venue, which then fills 2. The
       fill overtakes ``EXEC_REPLACED`` and arrives as an overfill of the old
       leaves. Ending the order at an overfill made the following
       ``EXEC_REPLACED`` unexpected and left the venue's order live.
     - An overfill is flagged and follows the same terminal rule. The order
       ends only when nothing is pending.
   * - With the generation wrapped (one generation value in the model), a late
       fill for the first order on instrument 0 matched the second order on
       instrument 1, which had the same handle and COID. The fill reached
       instrument 1's position.
     - A report matches an order only when handle, generation, session,
       account, COID, instrument and side all agree. Aliasing is then limited
       to a report that names the same instrument and side, whose position
       update is right, and needs 256 reallocations of one handle while the
       report is in flight.

A correct venue also produces flagged reports, and the model reaches each of
these cases. An answer to a pending replace or cancel that follows the venue's
own cancel is unexpected, or unknown once the handle has been reallocated. A
fill that the venue reports after its cancel is a late fill, and after
reallocation an unattributed fill. Software must read these flags as races
and not as venue faults. ``EXEC_FILL`` and ``EXEC_PARTIAL_FILL`` are handled
alike, and the gate never checks the type against the leaves. The kill sweep
skips an order whose cancel is already pending.

Each counterexample runs as a directed top-level test on the small build:
``model_fill_during_replace`` (first row), ``model_cancel_rejected_after_fill``
and ``model_replace_rejected_after_fill`` (second row),
``model_fill_overtakes_replaced`` (third row) and ``model_generation_alias``
(fourth row, with the next generation of the same handle instead of a wrap).
The flagged cases of the paragraph above run as
``model_answer_after_venue_cancel``, ``model_answer_after_reuse``,
``model_fill_after_cancel`` and ``model_fill_after_reuse``.

Slot pipeline model
-------------------

The model runs the shared pipeline at two sessions and two accounts, one cycle
per step, with one slot per cycle alternating between the sessions. Each
session owns one handle. A slot can carry an order (a new order for either
account, or a replace that raises the quantity from 1 to 2) and an execution
report (fill of 1, venue cancel, replace accepted or refused) of the same
session. Each stream completes at most one record every 6 cycles, so a
session's order lane and execution lane each carry a record in at most every
third slot of the session. Prices are 1, so notional and quantity agree.

The pipeline is shortened from L = S+10 to L = S+4. The account ledger and
the order state for the execution lane are read at S, the positions ledger,
the order state for the order lane and the limits at S+1 (standing for S+3),
and the outcomes are computed at S+2 (standing for S+8 and S+9). The rule
that the model checks holds at any depth. A table read at stage r misses the
writes of the L-r slots ahead, and all of them must be forwarded, including
the slot that writes at L in the cycle of the read, because a read in the
cycle of a write returns the old data. At the compare stage the slots three
and more ahead have written and their outcomes are known, the slot two ahead
is at L and the slot one ahead is one stage behind. The model therefore
computes four outcomes, one for each pair of accept bits of those two slots,
and L selects one with the registered accepts.

Each ledger is split into an order-lane half (reserved) and an
execution-lane half (released), kept modulo 8, and the exposure is their
difference. Each half is written only by its own lane, from its own read plus
the forwarded writes of that lane. The order state is one logical row per
handle with a generation bit, written by the report and then by the order of
the slot.

A serial reference applies every slot at L in slot order, report first, and
the model checks the pipeline against it.

Epochs
~~~~~~

The instrument limit entry has two versions, each tagged with the epoch from
which it applies. A record is stamped with the epoch of its completion cycle,
one or two cycles before its slot. Software can commit in any cycle, with up
to two commits pending, and each commit takes effect for records completing 8
cycles after it. Software can stage the entry with a limit of 0 or 3 in any
cycle. A staged write lands in the version that the current epoch does not
use, tagged with the next epoch. The reference records which staged value each
commit carried. The entry is read by every order both at S and at the late
read stage, so both read stages are checked against one versioned entry.

Properties
~~~~~~~~~~

* The account and position exposure that an order uses at L, and the release
  of every report, equal the serial values after the earlier slots and the
  same slot's report.
* The accept decision and the reservation equal the serial ones, with the
  limit committed for the order's own epoch, so no accepted order breaches the
  limits of its epoch.
* After every cycle each ledger's two halves differ by exactly the serial
  exposure, so no reservation is lost or duplicated, and the order table
  equals the serial order state.
* Every limit read, at S and at the late read stage, returns the value
  committed for the record's stamp, so no order straddles two epochs.
* With nothing of a session in flight and nothing left for its venue to
  answer, the gate holds no live order for it. Together with a clock rule
  that is enabled in every state and never stalls, this makes every session
  able to start again, and a commit never waits for traffic nor traffic for a
  commit.

Two start states share the model. The ledger start state has fixed limits
(account 0 may hold one open unit, account 1 three, each position two) and
all traffic, with no software writes. The epoch start state has software
writes in every cycle, with session 0 sending new orders for account 0 and the
venue cancelling them. The decision is a function of the exposure and the
limit that an order uses at L, and each start state checks one of the two
against the reference, with the same decision logic in pipeline and
reference. A run with the liveness property "every session can start a new
order again" passed and took about 150 s, most of it in rumur's single-threaded
liveness pass, so ``make model`` leaves that property out.

The model keeps its state small by three changes that alter no outcome. Each
ledger's released half is shifted to zero after every cycle, together with
every copy of that account's ledger values, because only the difference of
the halves is used. Every copy of a session's generation is flipped to keep
the order table's at 0, because only equality of generations is used. Limit
versions and committed values that no stamp in flight can select are cleared.

What it leaves out
~~~~~~~~~~~~~~~~~~

* Windows of 10 and 7 slots shrink to 4 and 3. A key written by several
  slots that have already written, in a chain longer than two, is not
  exercised.
* With two sessions the slot two ahead always belongs to the record's own
  session, whose order lane the 6-cycle spacing keeps empty. Its accept
  therefore reaches a decision only through the execution lane's release. In
  the large build the slot two ahead is a third session and takes the same
  path as the slot one ahead.
* Account-instrument entries are fixed, one per account, so allocation and
  freeing are not modeled. Sells, net and gross limits, prices other than 1
  and the static checks are left out.
* Handles are one per session rather than a shared pool, so the handle
  capacity verdict and its dependence on other sessions' accepts are not
  modeled. Client cancels, rate buckets and counters are left out.
* The order-state split into an order half and an execution half, with its
  toggles, is not modeled. The order table's own tests cover it.
* Only the instrument entry is versioned. Replaces and fills do not run in the
  epoch start state, and the 48-bit split of the compares is timing only.

Findings and decisions
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Counterexample
     - Decision
   * - A replace raising an order from 1 to 2 is in the slot two ahead of a
       fill of 1 for the same order. At the compare stage the replace's accept
       is unknown. An execution lane that ignores it sees no pending replace,
       ends the order and releases everything, while the serial order keeps
       the order live with R = 1.
     - The release of a report depends on the accept of its own session's
       order lane in the undecided slots. These are the slot two ahead with
       two sessions, the slots one and two ahead with one session, and none
       with four.
       The execution lane computes its release and its order-state write for
       each outcome, and L selects with the accepts, like the verdicts.
   * - Software commits at Tc and stages the entry at Tc+6, before the
       boundary at Tc+8. Held only after the boundary, the write lands in the
       version that the committed epoch is about to use, and orders of that
       epoch read a value written after the commit.
     - A staging write waits from the commit write until the hold after its
       boundary has ended. A write that waits when software commits belongs to
       the epoch after that commit.
   * - With the hold after the boundary one cycle short, an order completed
       one cycle before the boundary reads its late limits after a write has
       replaced its version.
     - The hold after a boundary must cover ``NUM_SESSIONS`` + 3 - 1 cycles
       (6 in the large build), the last limit read of an order stamped just
       before the boundary. The specification's 32 cycles exceed it.

The model also fails, as it must, when the order lane ignores its own slot's
report, when the account window omits the slot writing in the cycle of the S
read, when L swaps the two accept bits, and when a refused replace does not
end an order whose leaves are gone. No order lane decision ever depends on an
undecided order lane of its own session, because a stream's records are 6
cycles apart and the undecided slots are the two just ahead. Three epochs can
be in flight at once with two commits pending. Two versions per entry suffice
because staging waits while a commit is pending.

The three counterexamples above run as top-level tests on both builds:
``model_replace_fill_undecided`` (a fill one, two and three slots behind a
replace), ``model_stage_before_boundary`` and ``model_hold_after_boundary``,
each also with the suffix ``_large``.
