Suizhou-PTR design
==================

The gate is one pipeline that every session shares in turn. Each session's
framers complete records at most once every 6 cycles, each completed record
waits for its session's slot, and from the slot onwards all records move in
lockstep through fixed stages. Every change to shared state happens at one
stage, the ledger stage L, in slot order. A record therefore never waits for
another, no arbitration or queue sits on the order path, and the latency of 20
cycles is a property of the pipeline's shape.

.. code-block:: text

    s_ord[s] --> szp_framer --+                                   +--> szp_egress[s] --> m_ord[s]
    s_exe[s] --> szp_framer --+--> szp_issue --> szp_lookup ------+                  --> m_rsp[s]
    s_ref    --> szp_framer --+      ^           szp_static       |
                                     |           szp_order_table  +--> szp_decision --> szp_audit --> m_aud
                                     |           szp_exec         |
                                     |           szp_exposure     |
                                     |           szp_rate --------+
    link_up  --> szp_kill (ownership summary, sweep, gate cancels into free slots)
    s_axil   --> szp_config (registers, versioned limit tables, epochs, kill, readback)

All modules carry the prefix ``szp_``. Units meet through SystemVerilog
interfaces with modports (``rtl/if``). The top, ``szp_gate``, has flat ports.

Cycle budget
------------

T is the cycle in which the record's last beat is accepted and S its slot.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - T
     - Last beat accepted
   * - T+1
     - Record, framing verdict, launch stamp and epoch registered
   * - S (T+1 to T+4)
     - Slot issue. Reads of the hash-table ways, the account limits and the account ledger
   * - S+1, S+2
     - RAM data registered, account limits selected by epoch
   * - S+3
     - Key compares with the stash, pending inserts and the entry in transit sampled at S. Second reads: instrument limits, reference price, order state, positions ledger
   * - S+4, S+5
     - Second RAM data
   * - S+5 to S+9
     - Tick, collar and notional checks, multiplies split into 16x16 partial products
   * - S+8
     - Reservation and release amounts ready. Forwarding merge
   * - S+8, S+9
     - Headroom compares for the four outcomes of the two slots ahead, in 48-bit halves
   * - S+9
     - Every check's verdict, one per outcome. Lowest reason per outcome
   * - L = S+10
     - Outcome selected by the two previous accepts. Ledger, order state, free lists, hash-table inserts and deletes
   * - S+11
     - Hand-off to egress
   * - T+20
     - First beat of the forwarded order or the reject

Because S is at most T+4, the hand-off comes at most at T+15, and the egress
holds each decision until its launch cycle.

The slot rule
-------------

A record of session *s* enters in the first cycle S at or after T+1 with S mod
``NUM_SESSIONS`` = *s*. The framer never completes two records of one stream
fewer than 6 cycles apart, and a session's slots recur every ``NUM_SESSIONS``
cycles (at most 4), so a completed record never waits for a second slot. Two
records that touch one order always come from the same session. In the large
build two records of one lane of that session are therefore at least 4 slots
apart, but an order record and an execution report for one order can be one
slot apart when the build has fewer than four sessions, and a gate cancel can
follow a client record of its order in the next free slot. Two records of one
account can be in consecutive slots.

Forwarding and the accept selection
-----------------------------------

Each RAM has one writer. A record reads a table between S and S+5 and uses
the value at L, so up to ten slots of updates are in flight between its read
and its use. Each unit compares the record's key (account, account-instrument
pair, handle, COID) with the keys of the slots ahead as soon as the key is
known, carries the match bits down the pipeline, and at S+8 and S+9 only
selects and adds.

The decisions of the two slots just ahead are not known at S+9. Every check
whose outcome depends on them (the exposure limits and the capacity checks)
produces its verdict for each of the four combinations of those two accept
bits, and at L the actual bits select one. That selection, a 4-to-1 multiplexer
and an AND, is the only one-cycle feedback in the pipeline.

``szp_decision`` merges six verdicts of each combination (framing, static,
order, exposure, rate and kill) at S+9 into a set of code bits, one bit per
reject code, and a refusal bit, and registers both. The lookup verdict settles
last in S+9, so it is registered as it comes, and only its refusal (a code other
than zero) is ORed into the registered refusal bit. At L the two accept bits
select a set and its refusal bit, the lookup code is decoded into the set, and
the lowest code in the set becomes the reason. A verdict port therefore meets
at most a decode and an OR before the register, and the accept at L follows a
single selected bit. A gate cancel is judged by the order verdict alone. The checker flags a refusal
whose code is not a known reject code, because such a code would leave the set
empty.

Where an order and an execution report of one slot both change a quantity, the
quantity is held in two fields, one written by each lane: the order lane
accumulates reserved notional and the execution lane accumulates released
notional, and the exposure is their difference. Readers of the other lane's
field take forwarding from its writes in flight.

Order table and execution lane
------------------------------

``szp_order_table`` keeps each handle's state in two halves of equal depth.
Each half is held in two ``szp_ram_1r1w`` arrays that are written alike, one
for the read of each lane. The order half (terms, requests, reservation as the
order lane last set it) is written only by the order lane at L, and the
execution half (cumulative fill, responses, closure, reservation as the
execution lane last set it) only by ``szp_exec`` at L. Replace pending and
cancel pending are each a pair of toggles, one per half, and a half whose
generation differs from the order half's reads as empty. Both lanes read both
halves early, follow every write at L until they use the copy, and take the
rows of records still ahead of them from the other lane's pipeline.

The order lane presents its read of both halves at S+2, a cycle ahead, and
its two arrays are built with ``READ_AHEAD``. The tiles take the row and the
read enable from register copies at S+3, and the row arrives at S+4 as it did
when the read was formed at S+3. The index is the COID handle that the lookup
holds at S+2 (``ord_coid_handle_ahead``), which is the handle that it returns
at S+3, or the record's own handle for a gate cancel and a readback. The hit
is known only at S+3, so every keyed record is read and stage 3 keeps the row
as the target only on a hit. A record that an allocation at L switches to a
new order while it is at S+2 drops the row in the same way.

A write at L while the record is at S+2 reaches the tiles in the cycle of the
read, and the wrapper forwards its staged row to the read of that row, so the
read returns the written row. A write while the record is at S+3 is missed by
the read, and the lane captures it at stage 3 and puts it in place of the row
at S+4, as before. The execution lane reads at S with the report's handle and
keeps the direct read of its own arrays.

``szp_exec_view`` matches a report at stage 3. The report's handle must be in
range and name an order whose generation, session, COID, account, instrument
and side equal the report's, where a side byte other than 1 reads as a buy. A
report that matches nothing leaves the order alone and is flagged unknown, or
unattributed if it is a fill. ``szp_exposure`` signs every fill by the
report's side, and the release that the lane sends with a matched report uses
the order's side, which is then the same. ``szp_exec_chk`` asserts both.

The execution lane follows the writes at L from S to L-1 in the same way,
except an allocation. An allocation of the report's handle in that window marks
the copy reallocated, and the report then matches nothing, even when it names
the new order that takes the handle. A report therefore matches a new order
only when its slot comes 11 cycles or more after the order's slot, which is
the rule of the interface specification. A venue's report always comes later,
because the venue learns the handle from the forwarded order. Taking the new
order's row into the copy instead would need a second outcome at every stage
from S+3 to L.

The records of both lanes are declared in ``szp_order_lane_pkg``. Within
``szp_order_table``, ``szp_order_store`` holds the two halves and clears them
after reset, ``szp_order_reserve`` forms the reservation change at stage 7,
``szp_order_verdict`` the verdicts at stage 8 and ``szp_order_commit`` the
writes and the matched order at L. Within ``szp_exec``, ``szp_exec_view``
builds the view of the order at stage 3, ``szp_exec_release`` forms the
products, releases and outcome variants of stages 5 to 7, and
``szp_exec_apply`` applies the report at L.

Requests ahead of a report
~~~~~~~~~~~~~~~~~~~~~~~~~~

An execution report sees every order record of earlier slots except a new
order that has not reached L, so a replace or cancel of its order that is
still in flight changes what the report does.

.. list-table::
   :header-rows: 1

   * - Request ahead of the report
     - When its accept is known
     - How the execution lane uses it
   * - 8 or more slots
     - Before S+3
     - In the copy of the order
   * - 4 to 7 slots
     - Before S+8
     - Both outcomes computed, one selected at S+7
   * - 3 slots
     - At S+8
     - Both outcomes computed, one selected at S+8
   * - 1 or 2 slots
     - At L
     - Both outcomes passed on, L selects

Requests one to three slots ahead occur only in builds with fewer than four
sessions, because a report and an order of one session come from different
streams. Only a replace changes the release (the reserved notional R becomes
the larger of the two terms), and both replace and cancel keep a filled order
open. The lane therefore computes, at S+7, a second release, reservation and
closure that hold if the request is accepted. For a request one or two slots
ahead it presents both releases on ``szp_exec_delta_if``, where
``release_alt_on`` names the accept bit that selects the second one (bit 0 for
the slot one ahead, bit 1 for two ahead). ``szp_exposure`` adds each variant
into its sums for the four combinations of the two slots ahead, so the check
of an order behind the report and the ledger write at L both follow the actual
accepts. The lane settles the closure, the reservation and the release in
the cycle the accept arrives at L, as it registers the report, so the row that
it publishes to later records is the settled one. A record that reads it before
then (a gate cancel close behind, or in the small
build a report six slots behind) computes its own outcome for both values.

A gate cancel can sit beside a client replace or cancel of the same order, so
more than one request can be in the window. At most one of them is a client
record, because a session's framer completes order records at least 6 cycles
apart. The lane keeps one open bit per distance for every replace or cancel in
the window. Any accepted request keeps a filled order open, so the second
closure is the same for all of them, and the lane settles the closure to it as
soon as one of the open requests is accepted. Only the bit of the replace also
selects the second release and reservation. A record of the order table that
reads a report one or two slots ahead takes the second closure for
combination *c* when an open request of that report is one slot (bit 0 of *c*)
or two slots (bit 1) ahead of the record itself.

Gate cancels
~~~~~~~~~~~~

A gate cancel carries flag bit 0 and names its order by handle and
generation, so the order table presents its read of that handle at S+2
instead of the COID table's answer. It matches when the order is live with the same generation,
and it is judged for cancel pending like a client cancel. It can sit in the
slot after a client cancel, a gate cancel or a report of the same order, so
the order table forms every verdict at S+8 for each combination of the two
slots ahead: an accepted cancel one or two slots ahead makes the order's cancel
pending, and a report ahead that waits on its own request closes the order
only in the combinations where that request is rejected. At L an accepted gate
cancel toggles the order half's cancel request exactly as a client cancel
does.

For every order-lane record that matched a live order, ``szp_order_ctx_if``
carries at L the order as it stands (``matched``): session, side, COID, the
signed price and quantity of the current terms, account, instrument, handle
and generation. The other fields, ``msg_type`` included, are zero. The order
half keeps the sign of each price term for this purpose.

Timing
~~~~~~

Every signal between ``szp_order_table``, ``szp_exec`` and ``szp_exposure``
leaves a register of the sending unit, apart from the two table writes at L.
Each of those crosses one boundary, from the sender's registers through its
own logic into the receiver's registers, and the check between units times it
as one path with both ends' logic counted.

.. list-table::
   :header-rows: 1

   * - Signal
     - Sender
     - Formed from
   * - ``order_fwd``
     - ``szp_order_table``
     - Lane registers
   * - ``exec_fwd``
     - ``szp_exec``
     - Lane registers, already settled with the accept at L
   * - ``exec_delta``
     - ``szp_exec``
     - Stage-8 registers, each gated by the valid bit
   * - ``order_ctx``
     - ``szp_order_table``
     - Stage-8 registers, and at L a select among stage-10 registers
   * - ``order_write``
     - ``szp_order_table``
     - The write of the record at L if it is accepted, selected from stage-10 registers
   * - ``exec_write``
     - ``szp_exec``
     - Stage-10 registers at L, its write bit and term registered at stage 9

The execution lane takes ``ord_accept`` from ``szp_decision`` itself. It
settles a report's near requests as it registers the report at stages 8, 9
and 10, with the accept at L for the request at L and the order lane's
registered accepts for the requests decided earlier. The rows, closures and
releases that it publishes therefore need no select after the register. The
valid bit of ``order_write`` on the link leaves the accept out, and the lane
ANDs it with ``ord_accept`` wherever it follows the write.

The order lane's write at L depends on the report of the same slot only
through the report's term and whether the report writes. The execution lane
forms both at stage 9 on the copy that L will hold and registers them.
``szp_exec_apply`` uses these registers, and the order lane reads them from
``exec_fwd`` at L instead of the execution write, so the two lanes no longer
pass a row back and forth within L. The order table's checker compares them
with the execution write at L in every simulation.

No adder in the order unit carries across 96 bits, except ``subtract_wide``
through a seven-level Kogge-Stone tree. A notional is formed from eight 16x16
partial products, which a four-level carry-save tree reduces to two vectors,
and a sliced adder adds those. Each 32-bit slice is added with a carry in of
zero and of one, and the slice carries select the results. A release, a
reservation less a product, goes through the same tree with the inverted
reservation as a ninth addend, because a - p equals ~(~a + p). Notionals are
compared slice by slice.

The order lane's reservation change is spread over stages 4 to 7 so that a
value from the execution lane meets one subtract or compare at most:

* At stage 4 the lane takes the cumulative fill of the copy or of a report one
  to five slots ahead, whose fills are settled from their stage 5.
* At stage 5 it multiplies the new price by that fill and by the fill of the
  same slot's report, and selects a product after the multipliers.
* At stage 6 one carry-save tree forms the new notional less the filled
  notional in 97 bits, so that its sign is kept.
* At stage 7 each prior reservation that the change can start from is
  subtracted from that value with ``subtract_wide``, and a compare tree beside
  each subtract tests for an increase. Only the selection of one change
  follows.

The order write's prices are signed from the held and the new terms before
the terms are placed, so the term of the same slot's report only selects among
signed values. At stage 9 the lane signs the held copy's prices beside them,
and the follow of the write at L only selects one, so neither the accept nor
the report's term runs into a negation.

The second release for a request one or two slots ahead starts from that
request's reservation, which the order table produces at S+7 of the request.
The execution lane therefore selects it and subtracts in the same stage, a
96-bit subtract after a 3-to-1 multiplexer, and settles the result with the
accept at L before the stage-8 register. The exposure unit adds each release
variant into its stage-8 sums behind a 2-to-1 multiplexer.

The execution lane compares the report's quantity with both terms at stage 9,
on the copy that L will hold. It registers whether the fill exceeds the
quantity left, whether each term is done with and without the fill, and the
cumulative fill after it. At L the lane selects among these by the term in
force after the report, so no subtract or compare lies between the L register
and ``free_valid``, the execution write or the anomaly flags. The order row
that the order lane writes at L arrives late in the cycle, so the lane also
compares the terms of that row directly with bounds formed from the fill
alone (the fill, and the fill plus the report's quantity), once for a current
execution half and once for none. The row's generation and the handle match
with the write pick one result after the compares.

The anomaly flags are decided late in L. The configuration unit registers
whether any flag is set and counts it and raises the interrupt status one cycle
later, so ``ANOMALY_COUNT`` and bit 0 of ``IRQ_STATUS`` follow the ledger stage
of the report by two cycles.

The exchange was timed with ``make synth-units-small`` (small build, slow
corner, every port given a quarter of the period, after ``repair_design``,
before placement). ``szp_exec``, ``szp_order_table``, ``szp_exposure``,
``szp_lookup`` and ``szp_config`` were synthesized by ``make synth-unit-small``
on the same RTL and their reports taken into that run, and the check between
units was made over all sixteen units. Slack is in picoseconds. The before
column is the same target on the tree with the unregistered exchange.

.. list-table::
   :header-rows: 1

   * - Unit or connection
     - Before
     - After
   * - ``szp_order_table``, worst slack and failing endpoints
     - -197.3, 189
     - 144.6, none
   * - ``szp_exec``, worst slack and failing endpoints
     - met
     - 193.0, none
   * - ``szp_exposure``, worst slack and failing endpoints
     - met
     - 146.6, none
   * - Port bits between the three units, worst slack and failing bits
     - -607.9, 344
     - 448.0, none

The worst connection left between the three units is ``order_ctx.sell`` into
the exposure unit's stage-8 sums. ``order_write`` into ``szp_exec`` has
594.8 ps, ``exec_fwd`` into ``szp_order_table`` 613.1 ps and every
``exec_delta`` bit at least 641.1 ps. The worst path inside ``szp_order_table``
runs from the same slot's product in ``exec_fwd`` through the stage-7 subtract
into the stage-8 reservation registers. No placement has been run.

Both lanes take the magnitude of the slot's price at S. It is formed by an OR
prefix tree over the bits below each bit, because the incrementer of the
inverted price mapped to a ripple of ORs. On the tree before that change the
order table's worst path in ``make synth-unit-small UNIT=szp_order_table`` ran
from the slot's price through that ripple into the stage-1 register, with
+63.5 ps after buffering. The execution lane had +142.6 ps on that tree, with
its worst path in the stage-6 product sum as in the table below. The change
does not touch that sum, so its drop to +67.8 ps comes from a different mapping
of the same logic.

.. list-table::
   :header-rows: 1

   * - ``make synth-unit-small`` on this tree, after buffering
     - ``szp_order_table``
     - ``szp_exec``
   * - Cells
     - 147,524 and 1,472 macros
     - 96,075
   * - Worst slack and failing endpoints
     - +167.3, none
     - +67.8, none
   * - Worst path
     - From the ``exec_fwd`` port into a lane register
     - Stage-6 partial products through their sum into the stage-7 register
   * - Slot's price into stage 1
     - +513.7
     - +599.6

A path inside the lane has the same slack in the block timing as in the unit
run, because both time the same buffered netlist with an ideal clock and no
wires. A path that crosses into the lane does not, because ``order_write``
leaves the order table about 1,000 ps into the cycle (from the free list's
head for a new order) and not at the quarter period that the unit run
assumes. On this tree the order table's unit run has every ``order_write`` bit
by 1,180.4 ps into the cycle, and an OpenSTA run of the lane's netlist with
those arrivals as input delays gives every path from ``order_write`` at least
+639.5 ps. On an earlier tree the lane's netlist was timed in one OpenSTA run
with the glue, the order table's netlist from its own unit run and the issue, decision, framer,
egress, rate and static netlists of a ``make synth-units-small`` run. Every
path into the lane had at least +671.1 ps, from the free list's head through
``order_write`` into the stage-10 write bit, and every path from the lane into
the order table at least +714.6 ps. The exposure, lookup, configuration, kill
and audit netlists were not in that run, so the lane's outputs to them
(``exec_delta``, ``anomaly``, ``recancel`` and the free signals) were timed
only against the unit run's port budget.

Exposure
--------

``szp_exposure`` keeps the account ledger and the positions ledger, each in an
order half and an execution half with one writer at L. Both lanes read their
rows at S+4, follow the writes of the slots ahead as they pass L, and form
their sums at S+8 for the four outcomes of the two slots ahead. The ledger
registers the rows at S+5 and the lanes merge them at S+6, so that the macro
read multiplexer, whose wires grow once the macros are placed, has a cycle to
itself. A write made at L while the record is at S+3 or later misses the
read, so the lane holds it as a value until the merge.

Every ledger row read is presented to its wrapper a cycle early, at S+3, and
the four ``szp_ram_2r1w`` of the account and positions ledgers are built with
``READ_AHEAD``. The tiles then take the read enable and the row from register
copies at S+4 (see Read address timing). The account index and the read
enables come straight from the stage-3 registers of the slot. The position
index is the one that stage 4 would otherwise register. It is the lookup
result of S+3 unless an earlier write at L has already located the pair, and
the write made at L in that cycle is applied on top. The read therefore reaches the tiles
in the same cycle and with the same row as a read formed at S+4, and the data
and the forwarding are unchanged. The tag tables are read at L with the row
that L writes, and they keep their direct read.

The reservation change of the order lane (``order_ctx``) and the release of
the execution lane (``exec_delta``) arrive at S+8 straight from the stage-8
registers of ``szp_order_table`` and ``szp_exec``, already settled for every
accept decided before L. A release that still depends on a replace one or two
slots ahead arrives as two registered terms, and a 2-to-1 multiplexer in front
of its compressor input picks one for each of the four combinations.

Every sum at S+8 is kept in carry-save form. A term enters a queue of 3:2
compressors as its bits, inverted when it is subtracted, and the +1 of the
subtraction takes the free low bit of one compressor's carry. Sixteen terms
need six compressor levels. What follows depends on how the sum is used:

* A limit check (open, net, gross, position and the risk-reducing reach) adds
  its two vectors in 12-bit chunks (11-bit for quantities) and registers each
  chunk's carry-out and whether the chunk is all zeros or all ones. A notional
  check is formed in 108 bits (see Compares without wrap). At S+9 the
  chunk carries are combined into the sign and the zero test of the whole sum,
  ahead of the reason ranking.
* A value that is written to a ledger (reserved and released notional and
  quantities, net, gross and position) is registered as its two vectors and
  resolved by one add at S+9, so that L only selects.

The net notional of the execution lane's entry follows the same pattern two
stages earlier: its candidates are compressed at S+6, resolved at S+7 and
selected at S+8.

.. list-table::
   :header-rows: 1

   * - Stage
     - Longest chain
   * - S+3
     - Lookup index merge and the write at L into the read copies of the positions ledger
   * - S+5
     - RAM read multiplexer into the row register
   * - S+6
     - Registered row, forwarding select, six-term compressor queue
   * - S+7
     - One 104-bit add
   * - S+8
     - Selection at L of the slot two ahead, forwarding select, 17-term compressor queue, 12-bit add and zero test
   * - S+9
     - Chunk carries, sign and zero test, reason ranking, or one 104-bit add
   * - L
     - 4-to-1 multiplexer, then the end select from registered flags

The unit has been timed on its own with the small build's parameters
(``make synth-unit-small UNIT=szp_exposure``, slow corner, before placement,
after ``repair_design``), on the design before the ledger registered its rows.
No endpoint fails in that run. The worst slack is 137 ps into the order lane's
checks (from ``exe_ai_write_valid``, ``exec_delta`` and ``order_ctx``), 436 ps
into the execution lane's sums, 970 ps into the views and 1,088 ps in the net
notional, and every other endpoint, the verdict and ``ai_free_index``
included, has at least 290 ps. With the row register the unit has +105.7 ps
after buffering and no failing endpoint, and its worst paths run from
``order_ctx.sell`` and ``exe_ai_write_valid`` into the order lane's sums at
S+8. With the ledger reads presented at S+3 the unit has +114.5 ps after
buffering, again with no failing endpoint and the same worst paths. No
placement has been run.

The ends of the saturating sums (see Sums at their ends) were timed in the
same way against the tree just before them.

.. list-table::
   :header-rows: 1

   * - ``make synth-unit-small UNIT=szp_exposure``, after buffering
     - Before the ends
     - With the ends
   * - Cells
     - 302,966 and 1,188 macros
     - 322,552 and 1,188 macros
   * - Worst slack and failing endpoints
     - +110.8, none
     - +107.6, none
   * - Worst path
     - ``exe_ai_write_valid`` into the order lane's position check at S+8
     - ``order_ctx.sell`` into the order lane's reservation sums at S+8
   * - Worst input to output
     - +341.5, ``exe_position_full`` to the verdict
     - +321.4, the same

The worst new endpoints are the order lane's position end tests at S+8, with
+126.4 ps from ``exe_ai_write_valid``. The 400 worst endpoints of the run,
down to +192.6 ps, are all in the order lane.

With the exact compares (see Compares without wrap) the unit was timed in
``make synth-units-small`` and ``make synth-large``, each from its build's
elaboration. The small unit maps to 315,395 cells and 1,188 macros and has
+156.6 ps after buffering, and the large unit maps to 614,613 cells and 9,792
macros and has +108.2 ps, with no failing endpoint in either. The large
unit's worst path runs from ``exe_ai_write_valid`` into the position check at
S+8, and its next from ``order_ctx.sell`` into the reservation sums.

Sums at their ends
~~~~~~~~~~~~~~~~~~

The sums that fills feed saturate instead of wrapping. A change that would
carry one of them to or past an end leaves it exactly at that end, and a sum
at an end keeps its value until reset. An entry's P and net notional restart
from zero when the entry is freed and allocated again. An entry whose P is at
an end is never freed, because its P is not zero.

.. list-table::
   :header-rows: 1

   * - Sum
     - Kept as
     - Ends
   * - NET of an account
     - 104-bit signed
     - -2^103 and 2^103 - 1
   * - Net notional of an entry
     - 104-bit signed
     - -2^103 and 2^103 - 1
   * - P of an entry
     - 66-bit signed
     - -2^63 and 2^63 - 1
   * - G of an account
     - 104-bit unsigned
     - 2^104 - 1

The carry-save sums are unchanged and still wrap modulo the ledger width. The
ends are applied afterwards from registered values, so that no end select
follows a long add. Every fill notional is below 2^95, so a sum that is not at
an end can pass an end only when its top two bits show it within a quarter of
the range of that end, and then the wrap flips its top bit.

For a row of the execution lane the unit takes the following steps:

1. At S+8 it registers whether the base row (after the slot two ahead) is at
   an end, with its top bits.
2. At S+9 it replaces them with those of the row that the slot one ahead
   writes at L, when that slot writes a row of the same account or pair. It
   also registers whether the carry-save sum equals an end exactly, by a zero
   test without carry propagation.
3. At L the row is written at an end when the row before it was at that end,
   or when that row was within a quarter of the end and the new sum either
   wrapped or landed on the end.

G can only rise through a kept entry, by less than 2^95, so a freed entry
never carries G to its end. P is kept in 66 bits, so its sum never wraps and
its end tests read the sum directly.

The net notional of an entry is selected at S+8 in ``szp_exposure_net``. An end
reached by a record ahead holds for the record behind it. The unit takes it
from the nearest report of the pair ahead: the slot one ahead (its registered
flags for the accept of its own slot two ahead), the slot at L, or else the
view at S+8, which holds every write up to the slot three ahead. A report
ahead that frees the entry ends the hold, and the record behind starts from
zero (``entry_end_freed_large`` places the next report one to three slots
behind the free). Otherwise the value before the report's own fill is exact, and the crossing of the own fill
is found from its top bits and from equality flags registered at S+7.

Checks against the ends
~~~~~~~~~~~~~~~~~~~~~~~

A sum at an end stands for an unknown amount beyond it, so the order checks
treat it as failing. The order lane forms these tests at S+8 beside its other
sums and ranks them at S+9 with the usual rule, lowest reason code first. A
replace with N = 0 and D = 0 and every cancel still pass.

.. list-table::
   :header-rows: 1

   * - Condition after the reports ahead and in the slot
     - Effect on the order
   * - NET at either end
     - A buy fails ``NET_LONG_LIMIT`` and a sell ``NET_SHORT_LIMIT``
   * - P at either end
     - Not risk-reducing, and fails ``POSITION_LONG_LIMIT`` (buy) or
       ``POSITION_SHORT_LIMIT`` (sell)
   * - G at its end
     - Fails ``GROSS_LIMIT`` without the compare

The compares do the rest. Every limit is below 2^96, so a NET that a report
carries past the end on the side of the order's own limit fails that limit in
the compare as well, and only the opposite end needs a test of its own. It is
found by two sign tests toward that end, one after the report one ahead and
one after the report in the slot. Two such tests on the 66-bit position find
P at the end it is nearer to. G needs a test only for a base row at its end.
A report one ahead that carries G to its end leaves it above 2^103 - 1 after
any free in the slot, because one entry moves G by at most 2^103, so the
compare fails it.

Compares without wrap
~~~~~~~~~~~~~~~~~~~~~

The order lane forms its notional compares in 108 bits (``COMPARE_W``), four
bits above the ledger, so that none of them wraps. NET and the entry net
notionals lie within 2^103 of zero, G below 2^104, AB and AS below 2^103 +
2^96 (Range of the sums in the interface specification), and N, every delta
and every limit below 2^96, so each compare stays within 2^106 of zero. NET,
the deltas, the entry net operands and the limits are sign-extended from
their bits, which also holds for a negated operand. G and the reserved
totals are widened with zeros.

AB and AS are each kept as a reserved total, written by the order lane, less
a released total, written by the execution lane, both modulo 2^104, so their
difference wraps from time to time. The open notional stays below 2^104 -
2^96, so the difference has wrapped exactly when the top eight bits of the
reserved total are below those of the released total. The negated released
total then takes zeros instead of ones above bit 103, which adds 2^104. The
compare of the top bytes follows the forwarding select and feeds only the
four extension bits of one operand.

The quantity checks keep 66 bits, because P, OB, OS, D and the position
limits leave such a sum far from 2^65.

Lookup tables
-------------

``szp_lookup`` holds three cuckoo tables: instruments, COIDs and positions
(account-instrument pairs). Each table has two ways of buckets with four slots
and a stash of four entries, and each slot position of a way is its own RAM,
so an insert, a move or a delete is one write. A lookup reads both buckets at
S, and at S+2 it compares the eight slots, the stash and the inserts still in
flight. An insert that finds both buckets full goes to the stash. A chain then
moves stash entries back into the ways in cycles without a lookup, with up to
16 swaps per attempt.

In every table ``szp_cuckoo_core`` holds the slot RAMs, the stash and the
chain, and ``szp_cuckoo_writes`` arbitrates the writes of the slot RAMs and
keeps the parked removals. The COID table's location table, its invalidation
queue and the held chain update are in ``szp_lookup_coid_location``.

.. list-table::
   :header-rows: 1

   * - Table
     - Key
     - Rows per way, large and small build
     - Slots per entry at capacity
   * - Instruments
     - Instrument ID
     - 8,192 and 1,024
     - 2
   * - COIDs
     - Session and COID
     - 16,384 and 2,048
     - 2
   * - Positions
     - Account and instrument ID
     - 16,384 and 2,048
     - 2

Row hashes
~~~~~~~~~~

Each way uses the low bits of its own 32-bit hash of the key, which is
zero-extended to 96 bits. The hash spreads each 32-bit word of the key with an
xorshift of its own, folds the three words by rotation and XOR, and ends with
three nonlinear rounds. A round is x XOR (NOT rot(x, a) AND rot(x, b))
followed by a left and a right xorshift. The rounds must be nonlinear because
a linear hash maps a range of accounts times a few instrument IDs onto a
fraction of the rows, and the positions table then refuses orders far below
its capacity. The constants are in ``szp_lookup_pkg``.

The hash lies between the preview of the next slot and the register copies
of the RAM address (see Reads a cycle ahead). A lane's other key (a keyed
retry in the COID table, a command in the instrument table, a positions
readback in the positions table) is hashed beside the slot's key and the rows
are chosen after both hashes, so the preview's valid bits reach the copies
through one multiplexer only. Timed on its own from a register to a register,
the hash of one way takes 937 ps at the slow corner before placement (Yosys
with the single-pass ABC mapping and OpenSTA, without wire load).

A set of keys chosen against the hash can still fill both buckets of a key and
the stash, and an order that needs a new entry is then refused for capacity
early. The measured figures below use the key shapes of the tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Keys
     - Result
   * - ``positions_capacity``
     - small
     - 8,192 orders, 256 accounts times 32 instrument IDs 7,919 apart
     - 8,128 open pairs accepted, then ``CAPACITY_POSITIONS``
   * - ``lookup_capacity_pairs_small``
     - small, unit
     - the same shape
     - 8,128 orders and 64 fills, no early capacity verdict
   * - ``lookup_capacity_pairs_large``
     - large, unit
     - 4,096 accounts times 16 instrument IDs 7,919 apart
     - 65,472 orders and 64 fills, no early capacity verdict
   * - ``lookup_capacity_large``
     - large, unit
     - 4,096 accounts times 16 consecutive instrument IDs
     - 65,472 orders and 64 fills, no early capacity verdict

A new COID takes a free position in whichever of its two buckets has more
free positions, so both buckets of a key are rarely full and few keys reach
the stash. A tie between the buckets, and the first position tried inside the
bucket, follow the counter described under COID deletes.

A chain move writes the entry's new position into the location table. When an
insert lands in the same cycle, the insert takes the write port and the move's
update waits in a one-entry register. The register is written in the next
cycle without an insert and is forwarded to every reader of the table until
then. A session completes at most one record in six cycles, so four sessions
leave a cycle without an insert at least every fifth cycle, and an update
waits at most four cycles. The chain does not decide its next step while an
update waits, and it can therefore move in any cycle with a free lookup slot.
The checker flags an update held for a fifth cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Traffic
     - Result
   * - ``lookup_full_rate_large``
     - large, unit
     - 65,536 new orders on four sessions at full rate, consecutive COIDs per
       session, no deletes
     - 65,536 COIDs inserted in 98,329 cycles, no ``CAPACITY_COID`` verdict,
       stash unused
   * - ``table_capacity``
     - large
     - 65,536 new orders on four sessions at full rate, 65,472 pairs
     - 65,536 live orders after 98,369 cycles, no ``CAPACITY_COID`` reject

Reads a cycle ahead
~~~~~~~~~~~~~~~~~~~

The slot RAMs of all three tables are built with ``READ_AHEAD``. Each lane
presents its read at S-1, the tiles read from register copies at S, and the
rows arrive at S+1 as before. The keys come from a preview of the next slot
that ``szp_issue`` drives on ``szp_slot_if`` from the records it holds and from
the framers, through the same session multiplexer as the slot itself.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``ahead_session``
     - Session of the next slot
   * - ``ahead_ord_valid``
     - The next slot can carry a client order that passed framing
   * - ``ahead_ord_coid``, ``ahead_ord_account``, ``ahead_ord_instrument``
     - Its keys
   * - ``ahead_exe_valid``
     - The next slot can carry a client execution report that passed framing
   * - ``ahead_exe_account``, ``ahead_exe_instrument``
     - Its keys
   * - ``ahead_rb_valid``
     - No order is shown for the next slot, so a readback can take it
   * - ``ahead_rb_table``, ``ahead_rb_account``, ``ahead_rb_key``
     - The readback registers of ``szp_config``

A record that waits in ``szp_issue`` for its slot is issued there for certain.
A framer that has taken five beats of a record raises ``ahead`` on
``szp_rec_if``, and the record's keys, which lie in those five beats, are
shown for the next slot. The last beat may not come in time, so a valid bit of
the preview can be set for a slot that stays empty, and the read is then
wasted. While the last-beat hold is up, ``szp_issue`` leaves these records out
of the preview (see `Commands behind a held last beat`_). The positions table reads the readback's pair whenever
``ahead_rb_valid`` is set and ``READ_TABLE`` selects the account-instrument
ledger, because a readback request can appear in the slot itself.

Each read port goes to the slot's key if the preview shows one, otherwise to
the lane's other key, otherwise to the chain. A lane looks up its slot key
only after the preview showed it, and its other key only in a cycle in which
that key holds the port (``other_granted``). A keyed retry asks for the port a
cycle ahead, and in the next cycle it is issued if no order and no location
read come then, or else stays queued. A command of the instrument table asks
for the port in every cycle of ``CMD_LOOKUP`` and leaves that state after the
cycle in which it held the port.

Gate cancels do not look up. They come from the kill unit in the slot itself,
so no preview can show them, and no unit uses their lookup. The order table
reads their handle, and the decision judges them by the order verdict alone.

A chain step picks its stash entry and a free port a cycle before the read, so
a step takes four cycles: pick, read, decide and move. A change to the entry
or to either of its buckets in the cycle of the pick or of the read aborts the
step, as does a location read of the COID table in the cycle of the read.

A chain step of the instrument table starts only in ``CMD_IDLE`` and
``CMD_RESPOND``, but a step that started there still decides and moves when a
command is accepted behind it, and the command waits in ``CMD_PAUSE`` until
the move is done. With commands back to back, the step that starts in
``CMD_RESPOND`` or ``CMD_IDLE`` always reaches its decision in the next
command's ``CMD_PAUSE``, so dropping it there would stop the chain for as long
as the commands last. The stash would then keep entries that have room in their
buckets, and a later insert whose buckets are full would be refused for want of
a stash entry. The rules of the hash tables allow that refusal, because eight
instruments then share a row with it, but the chain is there to avoid it. The
move breaks no rule. No step starts once the command is accepted, the pause
lasts at most four cycles, and the command presents its own read only in
``CMD_LOOKUP``, after the move is written. Order lookups during the pause
follow the move as they do at any other time. ``szp_cuckoo_pause_chk`` asserts
the bound on the pause and that no step runs from ``CMD_LOOKUP`` to
``CMD_DECIDE``.

A write in the cycle in which a read is presented ahead reaches the array
before the read, and a tiled RAM forwards it from its staged write, so the read
returns the row as it stands after that cycle. A write in the read cycle
itself is missed, as it is by a read presented in its own cycle, and the
lookup follows it, and the writes of the next cycle, through the moves, writes
and removals that the core publishes. The three tables share
``szp_cuckoo_core``, so this holds for each of them. The stash and the parked
removals are registers read in the read cycle, so the preview does not reach
them. A chain step aborts on a change in its pick cycle, although its read
would see a bucket written then, because its stash entry can change in that
cycle.

``szp_cuckoo_ahead_chk`` asserts that every lookup finds its port presented a
cycle ahead with the rows of its own key, and that a chain read shares no port
with a key of the slot.

A positions readback takes only a slot for which ``ahead_rb_valid`` was set a
cycle before, because in any other slot the port of its lane went to an order.
Without that rule it could take a slot for which the preview showed an order
that the framer did not complete in time, and the positions table would read
that order's rows and could report the pair absent. Readbacks of the other tables
take any slot without an order. ``szp_issue_chk`` asserts both placement
rules.

Commands behind a held last beat
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A client can hold the last beat of a record for as long as it likes. While
every session has a record at its last beat, the preview shows an order in
every slot, so a positions readback finds no free slot and an instrument
command never gets the order lane's port. To bound the wait, ``szp_issue``
counts the cycles that each command has waited and, after 32 of them, holds
the last beats of every order and execution framer until the command has taken
its slot or port.

.. list-table::
   :header-rows: 1

   * - Signal
     - Driven by
     - Meaning
   * - ``command_waiting`` (``szp_slot_if``)
     - ``szp_lookup``
     - The instrument command is in ``CMD_PAUSE`` or ``CMD_LOOKUP``
   * - ``last_beat_hold`` (``szp_rec_if``)
     - ``szp_issue``, from a register
     - The framer keeps ``tready`` low on a beat that would complete a record

A readback waits in every cycle in which ``req_valid`` is set and
``req_ready`` is not, starting in the cycle after its ``READ_CMD`` write is
accepted (W). An instrument command waits while ``command_waiting`` is set,
starting at W+2. The hold register is set in the cycle after the 32nd cycle of
a wait, that is at W+33 for a readback and at W+34 for an instrument command,
and it is cleared in the cycle after the readback takes its slot or the command
leaves ``CMD_LOOKUP``. The hold leaves its register in ``szp_issue`` and passes
only the framer's own ``tready`` gating, so no path crosses two units. The
reference framer is never held.

A framer under the hold still takes every beat that does not complete a
record, and it cannot take a last beat in that cycle. ``szp_issue`` therefore
masks the framers' ``ahead`` with the same register when it forms the preview.
Records that completed before the hold are still shown and issued, and each
reaches its slot within one round of the sessions. After that round the
preview shows the next slot free, and the command takes that slot or port in
the following cycle. A held readback also takes a slot ahead of a gate cancel,
so a kill sweep cannot keep it waiting. An instrument command needs no such
priority, because gate cancels do not look up.

With ``NUM_SESSIONS`` = N, a held readback takes its slot at W+33+N at the
latest, and a held instrument command takes its port at W+34+N at the latest.
A readback's response clears busy in ``READ_STATUS`` at most 14 cycles after
its slot, and an instrument command clears busy in ``INSTR_STATUS`` 4 cycles
after it takes its port. From the acceptance of the command write to busy
clearing, a readback therefore takes at most 47+N cycles and an instrument
command at most 38+N cycles, whatever the clients, the venue and a kill sweep
do.

The worst cases below were measured with every session holding the last beat
of an order record and of an execution report, the command written 0 to 40
cycles into the hold, with and without a global kill sweep started at the
command write.

.. list-table::
   :header-rows: 1

   * - Command
     - Small build (cycles)
     - Large build (cycles)
   * - Positions readback
     - 48
     - 48
   * - Account ledger, counters, counters with clear
     - 15
     - 15
   * - Order state
     - 13
     - 13
   * - Instrument find, insert, delete
     - 39
     - 41

``szp_issue_chk`` asserts the threshold of 32 cycles and that a held command
takes its slot or port within one round of the sessions, and
``szp_framer_chk`` asserts that no record completes under the hold. The hold
happens only after a command has waited 32 cycles, which client traffic without
pauses before the last beat never causes, so it costs no throughput.

COID deletes
~~~~~~~~~~~~

When an order becomes terminal, the order table sends a delete with the
order's session, COID, handle and generation. The engine keeps two tables
indexed by handle: the location table holds the position of the latest
generation inserted under the handle, and the removed table holds the
generation that the handle last removed. The delete reads both at L+1. At L+2
it matches the named position when the location entry holds its generation,
the removed table does not, and its key hashes to the named bucket, or when
the stash holds its key and value. The removed table then records the
generation. This is the normal path, with one read and one write.

The match registers the position, carried through the chain move of L+2, and
the removal is written at L+3. The location table's read data therefore ends
at a register instead of reaching the slot RAM writes and the capacity verdict
in the same cycle. A lookup of L+3 still reads the entry and treats it as
absent. A new order whose insert overwrote the entry in place at L+2 keeps it,
because the removal is dropped when it names the position of that insert. The
position is compared with the insert at L+2 and the result is registered with
it.

A delete that misses on that path is retried by key. This happens when its
handle was inserted again before the delete arrived, when it is sent twice, or
when its order's insert has not landed yet. The retry waits in a queue of four
entries for a cycle without an order lookup or a location read, reads the key's
two buckets through the lookup port, and removes the entry only if it still holds
the delete's handle and generation. The core compares the value it finds with
the retry's one cycle after the read, beside the key compare, and registers the
result, so the removal leaves registers as the location path's does. An entry
that a new order with the same COID overwrites in place while the retry reads
is left alone. A lookup that finds an entry covered by a waiting retry reports
it absent, so a delete takes effect for every slot after its own.

The normal path trusts the handle and generation, which name one order, and
checks the key only against the bucket. The stash and the retry compare the
full key. The order table sends each delete once, at the terminal transition
and before the handle can be reused, so a delete from the gate's own order
table takes the normal path. The checker flags a fifth waiting retry as an
overflow.

A removal is one write of the slot RAM that holds the entry. When an insert or
a chain move writes the same RAM in that cycle, the removal is parked in a
queue of eight entries, and lookups treat its slot as empty until it is
written. Every RAM that has no other write in a cycle clears one parked
removal. A counter that advances with every new placement breaks ties between
the two buckets of a new COID and sets the first position tried inside the
chosen bucket, so inserts, and the deletes that follow them, are spread over
the eight slot RAMs. If every insert took the first free position, a lightly
loaded table would hold almost every COID in way 0, position 0, and that RAM
would need about eight writes in six cycles at the full rate of four sessions.

The counter spreads ordinary keys, but keys chosen against the hash can still
send every insert and every delete to one slot RAM. Inserts and deletes both
happen at fixed stages, so that RAM can be asked for four inserts and four
removals in six cycles, and no queue depth would be enough. The queue is
therefore protected by a budget on the writes that can park a removal. Only
one removal reaches the RAMs per cycle, and it parks only when an insert or a
chain move writes its RAM in that cycle, so each such write parks at most one
removal. The budget counts the parked removals, the RAM inserts planned at
S+10, S+11 and S+12, and the chain move announced for this cycle:

* A new COID is placed in a slot RAM at S+9 only while the budget is below
  eight. Otherwise it goes to a free stash entry.
* A new order whose COID still has a stale entry in a slot RAM overwrites it
  only while the budget is below eight. Otherwise the order is refused with
  ``CAPACITY_COID``, as is a new COID that the budget holds off the RAMs when
  the stash is full.
* The chain decides a step only while the budget is below seven, which leaves
  room for the insert planned in the same cycle.

The budget therefore never exceeds the queue depth, a removal that has to park
always finds a free entry, and no removal is dropped or delayed by the rule.
The budget depends only on registers, so it adds one gate to the capacity
verdict. Ordinary traffic never reaches it. The checker flags a budget above
eight and a removal that finds the queue full.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Traffic
     - Result
   * - ``lookup_load_mid``
     - mid, unit
     - four sessions at full rate for 60,000 cycles, 32,202 deletes
     - at most two parked removals
   * - ``lookup_load_large``
     - large, unit
     - four sessions at full rate for 14,400 cycles, 9,602 deletes
     - at most one parked removal
   * - ``lookup_collide_small``
     - small, unit
     - keys found from the row hashes so that every insert and every delete
       meets way 0, position 0, 32 buckets, each delete twelve slots after
       its key's insert, 4,000 slots in bursts of 24 at the full rate of four
       sessions
     - 1,999 removals parked, up to seven at once, budget at eight, 826 new
       keys held off the RAMs, stash full, 166 new orders with a
       ``CAPACITY_COID`` verdict, each allowed by the rule of the interface
       specification

The positions table places a new pair as the COID table places a new COID, in
whichever of its two buckets has more free positions, with a tie and the first
position tried set by a counter that advances in every cycle with a new
placement. Both lanes of a slot start from the same count, and the order lane
skips the slot RAM that the execution lane's pair takes, because the two
inserts of a slot are written in one cycle. New pairs in lightly loaded buckets
are therefore spread over the eight slot RAMs. When every new pair went to the
first free position, way 0 first, nearly every pair sat in way 0, position 0,
and pairs that open and close met on that RAM even without chosen keys.

Keys chosen against the hash can still leave one free position in the two
buckets of every new pair, for example when the pairs share a full way-1 bucket
and each way-0 bucket holds three other pairs. Every insert and every free then
meets that position's RAM whatever the counter says. L can allocate two pairs
and free one in a cycle, and the inserts and the removal of one slot reach the
slot RAMs together at L+2. A parked removal drains only in a cycle in which its
RAM has no other write, so four sessions that open a pair in every slot and
close one in most of them keep it parked and fill any queue.

The positions queue holds eight removals and has a budget of its own. The two
inserts of a slot reach the RAMs in one cycle, in which they can park only that
cycle's removal, so this budget counts cycles instead of inserts: the parked
removals, plus one for each of the next three cycles with a slot RAM write (a
RAM insert planned at S+10, S+11 or S+12, or the chain move of this cycle).

* The new pairs of a slot are placed in slot RAMs at S+9 only while the budget
  is below eight. Otherwise both lanes plan stash entries, and a lane that
  finds the stash full is refused with ``CAPACITY_POSITIONS`` (an order) or
  reports the table full (a fill).
* The chain decides a step only while the budget is below seven.

The budget is formed from registers and reaches the plans as a mask on the
free positions, ahead of the position encoders. With one session the table
frees at most one pair in six cycles and every RAM has a cycle without a write
in any six, so at most two removals wait and the budget is never reached. After
16 cycles without a free or an allocation the queue is empty, because the chain
moves at most in every third cycle and eight removals need at most eight idle
cycles of a RAM. The rule of the interface specification follows from these
two facts.

An order that finds no room may take the stash entry planned by the order one
ahead, which is free only if that order is rejected. It does not take it when
an order further ahead, or the stash itself, holds that entry, because the
order one ahead may have taken it the same way. The stash use that the budget
brings exposed this case.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Traffic
     - Result
   * - ``lookup_park_small``
     - small, unit
     - pairs found from the row hashes that share one full way-1 bucket, each
       live pair with a way-0 bucket of its own whose other three positions
       hold fillers, so every insert and every free meets position 0 (order
       lane) or position 1 (execution lane) of way 0; four sessions at the
       full rate of the slot rule for 20,000 cycles, an order opening a pair
       and a report closing the oldest pair or opening one with a fill in
       every record slot
     - 11,944 pairs opened, 12,000 freed (the 128 fillers freed before the run
       included), 7,878 removals parked, up to eight at once, budget at eight,
       997 plans held off the RAMs, 2,636 order verdicts (of the four per
       slot) and 101 fills refused for capacity, each allowed by the rule of
       the interface specification; every freed pair misses and every held
       pair hits when looked up again
   * - ``lookup_park_large``
     - large, unit
     - the same
     - 11,956 pairs opened, 11,983 freed, 7,791 removals parked, up to eight
       at once, 834 plans held off the RAMs, 2,172 order verdicts and 85
       fills refused for capacity
   * - ``lookup_spread_small``
     - small, unit
     - every live pair has a way-0 row of its own, found from the row hash,
       with the traffic of ``lookup_park_small``
     - 12,852 pairs opened, 11,833 freed, 1,204 removals parked, at most one
       at once, no plan held off the RAMs, no refusal for capacity. With the
       placement that always started at way 0, position 0 the same run
       parked 6,595 removals, up to eight at once, held 2,883 plans off the
       RAMs and refused 3,824 order verdicts and 206 fills
   * - ``lookup_spread_large``
     - large, unit
     - the same
     - 12,712 pairs opened, 11,983 freed, 1,303 removals parked, at most one
       at once, no refusal for capacity. With the earlier placement the same
       run parked 6,579 removals, held 2,842 plans off the RAMs and refused
       3,950 order verdicts and 216 fills

Cancels, gate cancels with their zero COID included, look up their COID and
pair but change no table.

Limit tables and epochs
-----------------------

``szp_config_regs`` decodes the AXI4-Lite registers. The writes that reach the
limit tables (the epoch, ``COMMIT`` and the staging window) go on to
``szp_config``, which holds the epoch counters, the staging engine and the
four limit tables.

Each table keeps the two versions of an entry in two ``szp_ram_1rw``, with the
64-bit tag beside the data. A pipeline read addresses both versions, and in
the next cycle the table compares each tag with the reader's epoch and the two
tags with each other, each compare as two 32-bit halves side by side. The
version that applies is registered as ``rd_data``, two cycles after the read
(S+2 for the account limits). Each version has its own select,
formed from the compares without waiting for the other, and the two selects
drive an AND-OR multiplexer.

The staging engine reads both versions of its row in a cycle with no pipeline
read, registers them, and compares the registered tags with the committed
epoch in the next cycle. A write then goes into the version that the committed
epoch does not use, tagged with the committed epoch plus one.

The instrument table takes its pipeline reads a cycle ahead (``ahead_en`` and
``ahead_index`` of ``szp_limit_read_if``), so its RAMs read from register
copies, as described under Read address timing. Its ``rd_en``, ``rd_index``,
``rd_epoch`` and ``rd_data`` keep their timing. The staging engine's access to
that table is decided against the read presented ahead and reaches the RAMs a
cycle later, so a write lands a cycle after its grant and the rows of a read
arrive two cycles after it. The engine waits one more cycle for that table
before it registers them. The other three tables read in the cycle of the
read, and their readers hold ``ahead_en`` low.

The global entry has two readers. The static checks and the rate buckets both
read it at S with the record's epoch, and ``szp_config`` merges the two reads
into one. Because the merged read carries one epoch, the checker asserts that
a static read always comes with a rate read and that both carry the same
epoch.

A gate cancel takes its slot with epoch 0, and ``szp_exposure`` reads the
account table in that slot as for any order record. The data is not used,
because a gate cancel is judged by the order verdict alone. Once an entry has
been staged in two epochs, that read finds no version of epoch 0, so the
epoch checkers leave the reads of a gate cancel's slot out in every table
(see Formal proofs, Checkers in simulation).

Static checks
-------------

``szp_static`` judges new orders and replaces with the instrument limits of
the record's epoch, read at S+3 and arriving at S+5, the reference price
read in the same cycle and the global ``max_reference_age``. Each product is
formed from 16 by 16 partial products in one stage and reduced by carry-save
adders and 32-bit adds in the stages after it. At S+9 the lowest failing
reason is registered for all four outcomes alike.

.. list-table::
   :header-rows: 1

   * - Stage
     - Notional
     - Collar
     - Tick
   * - S+1, S+2
     - \|price\|, one 32-bit word a stage
     -
     -
   * - S+3
     - Eight partial products of \|price\| and the quantity
     -
     -
   * - S+4
     - Two carry-save levels and the low word
     - Low words of price - r, r - price and -r
     -
   * - S+5
     - Middle word
     - High words and \|r\|
     - Shift by ``tick_shift`` and test of the bits shifted out
   * - S+6
     - High word
     - Partial products of \|price - r\| times 10,000 and \|r\| times ``collar_bps``
     - Partial products of the shifted price times ``tick_inverse``, low 64 bits
   * - S+7
     - Word compares with ``max_notional``
     - Carry-save reduction and the low word of the margin
     - Carry-save reduction and the low half of the bound compare
   * - S+8
     - Words combined
     - Sign of the margin by carry select
     - High half of the bound compare

The age of the reference price takes its low word at S+4 and its high word
and compare at S+5.

The reference row and the instrument flags decide at S+5 which reference
checks apply. The missing and stale checks apply only when ``NEEDS_REFERENCE``
is set. The collar applies whenever the row holds a valid price and
``collar_bps`` is not zero, whether or not the flag is set, and a stale price
still serves as r.

Reference prices
~~~~~~~~~~~~~~~~

The reference stream has its own ``szp_framer``, built for two-beat records
and without sequence or session checks. The framed record is registered in
cycle T_ref+1, where ``szp_static_reference`` takes it. A record that passed
framing and names an instrument below ``NUM_INSTRUMENTS`` is pushed into a
four-entry update queue with ``ptp_time`` of that cycle as its stamp. Any other
record is dropped and counted in ``REF_DROP_COUNT``. From the cycle after its
push, the head of the queue is written into the reference table in the first
cycle in which no order reads the table. Orders read it at S+3.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Reference path
   * - T_ref
     - Last beat accepted on ``s_ref``
   * - T_ref+1
     - Record registered, update pushed and stamped, and it waits from here
   * - W
     - Head of the queue written, in a cycle without an order read at S+3

The reference framer holds ``s_ref`` on its own count of waiting updates, so
``s_ref_tready`` depends only on framer registers and on registered signals of
the static unit. At beat 0 the framer compares ``instrument_index`` with its
``NUM_INSTRUMENTS`` parameter, and at completion it registers an update flag
next to the framed record, the same test by which ``szp_static_reference``
pushes. The flag is high in cycle T_ref+1, and the count adds it because an
update already waits in its push cycle, before the queue count includes it.
The static unit sends ``reference_written`` in every cycle W, which only
decrements the framer's count register. The pulse is decoded from the queue
count, ``init_busy`` and the order read at S+3, all registers, so a path
crosses one unit boundary in a cycle. During the sweep the framer is held by
the static unit's ``init_busy``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Unit
     - Meaning
   * - ``update``
     - ``szp_framer``
     - The framed record is an update, high with ``out.valid``
   * - ``queued``
     - ``szp_framer``
     - Updates presented before this cycle and not yet written
   * - ``update_written``
     - ``szp_framer`` input
     - Table write W of the oldest update, from ``szp_static_reference``

``s_ref_tready`` is low while ``queued`` plus ``update`` is two or more. It
therefore drops in the cycle T_ref+1 of a second update and rises in the cycle
after the older update is written, unless a hold of record framing keeps it
low. A record completes only while ``s_ref_tready`` is high, when at most one
update waits, so a third update never waits and the queue uses at most two of
its four entries. The order and execution framers have no such count.

During the initialization sweep the table is cleared one row a cycle and
``s_ref`` is held for the whole sweep. Three checkers cover the hold:

.. list-table::
   :header-rows: 1

   * - Checker
     - Assertions
   * - ``szp_framer_chk``
     - Keeps its own count from the framed record and ``update_written``. The
       update flag matches the record, no write comes with nothing queued, at
       most two updates wait, and ``s_tready`` follows the count exactly
   * - ``szp_static_chk``
     - Counts the waiting updates from the framed records and the table
       writes, and asserts that the count never exceeds two
   * - ``szp_gate_reference_chk``
     - The framer's count equals the queue count plus a push in flight, so the
       two copies cannot drift, ``s_ref`` is held during the sweep, and after
       it the hold follows the queue exactly

Rate buckets
------------

``szp_rate`` holds the session buckets in registers and the account buckets
in one RAM, ``NUM_ACCOUNTS`` rows deep, behind ``szp_ram_1r1w``. A row holds
both buckets of an account and the tick of their last use, so a record makes
one read and one write. The unit reads the session entry at S and shares the
global entry's read with ``szp_static``, which reads the same entry with the
same epoch in the same cycle. Both settings arrive at S+2.

.. list-table::
   :header-rows: 1

   * - Row field
     - Bits
   * - Tick of last use
     - 12
   * - Message bucket level and remembered setting
     - 32 + 32
   * - Order bucket level and remembered setting
     - 32 + 32

Session buckets
~~~~~~~~~~~~~~~

Every slot of a session updates that session's registers at L: a record
applies its charges, and a slot without one refills with the remembered
setting. A session's records are at least four slots apart, so the record
before it has written its registers by S+7. The record refills at S+8 from
the registers (at most one tick has passed), checks at S+9 and writes at L,
where the order token follows the decision's accept bit.

Account buckets and forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The row is written one cycle after L from a write-back register, so the RAM
has exactly one writer. Every stage from S to S+9 compares its row with the
write-back register and takes the written row when they match. By S+9 the
record therefore holds the row as it stands after the slot two ahead. The slot
just ahead is still undecided at S+9. When it holds the same row, the record
starts from that slot's two candidate rows (one per accept of its own, already
narrowed by the accept of the slot before it) and produces a check for each.
Each record registers four candidate rows at S+9, one per accept of the slot
ahead and of its own, and L selects one with the two accept bits on
``szp_ledger_if``.

The RAM read gives the elapsed ticks from the row's tick, and the refill is
one 12 by 16 multiply at S+2. A row taken from the write-back register is at
most eleven slots older than the record, so its refill is either 0 or one
tick's worth and needs no multiply.

Refresh and the tick wrap
~~~~~~~~~~~~~~~~~~~~~~~~~

Ticks are kept 12 bits wide, so the stamp wraps every 1,048,576 cycles. A slot
without a record that uses an account refreshes the next row of a counter: it
reads the row, refills it with the remembered setting and writes it back
through the same pipeline. The refresh is skipped when a write to that row is
in flight, because that write brings the row up to date. With at least one
slot in three free at full load, every row is visited within about 12,300
cycles in the large build, well inside half a wrap. The refill arithmetic is
exact, so a refresh never changes what a later record sees.

Timing
~~~~~~

The recurrence through the slot just ahead sits in S+9. Everything about the
next step except the starting level is fixed at S+8: whether the setting
changed, the refill, and the two thresholds that the level is compared with.
The bucket is capped when the level exceeds the full level less the refill,
and it passes when the level is at least one token less the refill. At S+9
the level therefore meets two compares and two 32-bit adds side by side. This
is done for each row that the record can start from (the held row and both
rows of the slot just ahead), and the row is chosen after the arithmetic. The
match of the held row with the write-back register is also taken one stage
early, from the stage registers.

Timing of the limit units
-------------------------

The configuration, static and rate units were synthesized one at a time with
the small build's parameters (``make synth-unit-small UNIT=<module>``), with
single-pass mapping and the RAM macro view, and timed at the slow corner
before placement with a quarter of the period taken outside the unit on every
port. The table gives the slack of the paths named in this document, as
mapped and without buffering, before and after the changes described above.
The static unit was not changed.

.. list-table::
   :header-rows: 1

   * - Path
     - Before
     - After
   * - ``szp_rate``, S+9 step into the candidate rows (``post_q``)
     - 740 ps
     - 1,113 ps
   * - ``szp_rate``, S+9 check to the verdict output
     - 121 ps
     - 608 ps
   * - ``szp_rate``, session buckets at S+8 and L
     - 933 ps
     - 936 ps
   * - ``szp_config``, version select into the instrument table's ``rd_data``
     - 1,389 ps
     - 1,580 ps
   * - ``szp_config``, version select into the account table's ``rd_data``
     - 1,609 ps
     - 1,668 ps
   * - ``szp_static``, reference age at S+4
     - 970 ps
     -
   * - ``szp_static``, notional partial products at S+3
     - 1,068 ps
     -
   * - ``szp_static``, tick partial products at S+6
     - 1,080 ps
     -
   * - ``szp_static``, collar partial products at S+6
     - 1,107 ps
     -

The worst slack of each whole unit is given below, as mapped and after
OpenROAD's ``repair_design`` has buffered fanout. In ``szp_config`` and
``szp_static`` the worst paths end at the address and write pins of the RAM
macro tiles, which are driven without buffers before placement, or cross the
unit from an input port to an output port. In ``szp_config`` after buffering
the worst path starts at the AXI4-Lite address, because a commit written in a
cycle cancels the staging write of that cycle. The large build has not been
timed per unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Before, as mapped
     - After, as mapped
     - Before, buffered
     - After, buffered
   * - ``szp_rate``
     - 121 ps
     - 608 ps
     - 121 ps
     - 608 ps
   * - ``szp_config``
     - -213 ps
     - -213 ps
     - 665 ps
     - 553 ps
   * - ``szp_static``
     - -902 ps
     -
     - -733 ps
     -

Timing of the verdict paths
---------------------------

The verdicts of the positions table and the rate unit reach ``szp_decision``
at S+9. The decision registers the rate verdict after the decode and OR
described under Forwarding and the accept selection, and the lookup verdict,
which carries the positions table's, as its code behind a 16-bit OR for the
refusal bit, so a path from either unit ends at a register soon after the
decision's port. The positions table forms the
removal of a freed pair one cycle before the write, from the tracked location
of the record at L+1, and registers it, so the free stage no longer starts a
path into the verdict. It also forms the room left for the order lane from the
execution lane's lowest free position without encoding it, and compares the
free count for both outcomes of the execution lane's plan before selecting.
The plans leave out the removal of their own cycle, so a freed position
becomes free for them one cycle later, and the removal target no longer
reaches the execution lane's full flag or the verdict.

The execution lane's full flag (``exe_position_full``) is formed at S+8 and
registered, so it leaves the lookup from a register at S+9. Every term is the
value that S+9 will find: the records one ahead are followed through the
decisions at L, and the table through the plans of the slot one ahead, the
chain move decided in that cycle, the stash and the parked removals of the
next cycle. The flag formed at S+9 as before now feeds only
``szp_lookup_ai_chk``, which asserts that the two agree in every cycle. When
the flag was formed behind the count of parked removals, it had -34.3 ps into
``szp_exposure`` in the check between units of ``make synth-units-small``.

The units were synthesized one at a time with the small build's parameters
(``make synth-unit-small UNIT=<module>``) and timed at the slow corner before
placement, with a quarter of the period taken outside the unit on every port.
A path between two units is met only when both ends fit their share. The table
gives slack in picoseconds, as mapped and after ``repair_design``. The positions
table was timed as ``szp_lookup_ai`` on its own. ``szp_rate`` was not changed.

.. list-table::
   :header-rows: 1

   * - Path
     - Before, as mapped
     - After, as mapped
     - Before, buffered
     - After, buffered
   * - ``szp_decision``, verdict ports to the S+9 register
     - 200.6
     - 1,472.7
     - 46.6
     - 1,415.0
   * - ``szp_decision``, worst path of the unit
     - 200.6
     - 1,197.8
     - 46.6
     - 1,171.8
   * - ``szp_lookup_ai``, capacity verdict port
     - 356.0
     - 345.5
     - 355.4
     - 325.1
   * - ``szp_lookup_ai``, execution lane's full flag
     - 747.6
     - 830.6
     - 753.4
     - 711.0
   * - ``szp_lookup_ai``, free stage to the capacity verdict
     - 408.5
     - (ends at a register, 2,241.5)
     - 355.4
     - (ends at a register, 2,182.7)
   * - ``szp_rate``, S+9 check to the verdict port
     - 596.4
     -
     - 597.1
     -

The worst path to the capacity verdict now starts at the chain's move register
in ``szp_cuckoo_core``, and its slack did not change beyond the spread of the
mapping. Within ``szp_lookup`` the verdict also passes the merge with the COID
table's verdict. In a run of the whole ``szp_lookup`` unit before these
changes, the COID table's path to that port had -344 ps after buffering. The
whole block has not been synthesized with these changes.

The whole ``szp_lookup`` unit, timed the same way before the removal budget,
has -4,976.2 ps as mapped (6,109 failing endpoints), on unbuffered nets from the
slot's valid bits through the row hash to the read-bank select of the slot
RAMs, and -255.6 ps after buffering (32 failing endpoints). After buffering,
the failing paths start at the read data of the COID location table, pass the
delete's match and the removal, and end at ``lookup.ord_reason`` or, at -14.7
ps, at the staged write address of a slot RAM.

With the removal budget the unit has -588.1 ps after buffering (207 failing
endpoints, -4,964.0 ps as mapped), and every failing path still starts at the
read data of the COID location table. After the location removal was
registered, and before the two changes that followed it, the unit has -271.5
ps after buffering (199 failing endpoints, -5,263.1 ps as mapped). The failing
paths then start at the insert key register and pass the key compare of a
keyed retry's removal on their way to the staged write address of a slot RAM,
the parked removals and ``lookup.ord_reason``. That compare is now made a cycle
early, and the positions plans leave out their own cycle's removal.

With both of those changes, the positions budget and its queue of eight, the
unit has -274.5 ps after buffering (212 failing endpoints, -4,956.9 ps as
mapped). 206 of the failing endpoints are the COID table's, on paths from the
keyed retry's stage register to the staged write address of a slot RAM, the
parked removals and ``lookup.ord_reason``. The other six are the positions
table's, at -9.1 ps from the chain move's valid register through the drain of
the parked removals to the staged write address of slot RAM 0. The drain was
then changed to pick the first parked removal of an idle RAM from the queue
order alone, without the claims of the entries ahead of it.

With that drain, the keyed retry's value compare made at S+1 in the core and
the positions table's rotating start, the unit has -2.6 ps after buffering (3
failing endpoints, -4,877.4 ps as mapped), and no positions path fails.
``szp_lookup_ai`` was not timed on its own with the rotating start. The
three failing paths start at the register of the previous cycle's COID insert
and pass the check that drops a location removal naming that insert's position
on their way to ``lookup.ord_reason``. That check is now made a cycle early
and registered with the removal, and the unit then meets the clock, with
+102.7 ps after buffering and no failing endpoint (-4,857.7 ps as mapped, on
the unbuffered nets through the row hash). Its worst path runs from the keyed
retry's stage valid register to ``lookup.ord_reason``.

With the execution lane's full flag formed at S+8, the unit first had -4.2 ps
after buffering (7 failing endpoints) in ``make synth-unit-small
UNIT=szp_lookup``, on paths from ``slot.slot_valid`` through the choice of the
COID table's key, its row hash and the mask of parked removals to
``stage1_cam``. With the rows chosen after the hash, the same run has +101.4 ps
after buffering and no failing endpoint (-4,810.5 ps as mapped). Its worst path
runs from the COID table's ``core_result_expected`` register to
``lookup.ord_reason``, the full flag's path from the parked removals to its
register has +275.7 ps, and ``lookup.exe_position_full`` leaves the unit with
+1,779.9 ps against its quarter of the period. ``make synth-unit-small
UNIT=szp_exposure`` takes it in with +305.0 ps, so the path between the two
units is met.

A run of ``make synth-units-small`` on the tree before the keyed retry's
compare moved to S+1 gave +76.6 ps after buffering for the unit, so unit runs
of the same RTL can differ by some 100 ps through the mapping alone.

Audit and counters
------------------

``szp_audit`` takes its records one stage after L, at S+11, where the
hand-off presents the finished decision. The execution report of the slot
travels from S to S+11 in a 16-entry carry RAM, addressed by the cycle count
like the decision's own carry, together with any counter readback of the
slot. The anomaly flags, the epoch and ``ptp_time`` are registered at L. At
S+11 the unit forms up to two records, the report first, and registers them
into the audit FIFO in the next cycle.

The FIFO keeps the records of slots and the commit records apart. The records
of slots go to two ``szp_fifo`` banks of 56 records. Record k of them goes to
bank k mod 2, so two records a cycle need one write port per bank. A commit
record goes to a queue of 16 entries beside the banks, one cycle after its
write, and waits there unplaced until a cycle whose slot forms at most one
record. That cycle places every unplaced commit at once, and each entry then
counts the slot records still ahead of it, that slot's records included, down
to zero as they leave the banks. Several commits can therefore share one slot,
and none needs a write port of the banks. The output register takes the next
one or two records in stream order. A commit at the head of the queue is next
when no slot record is ahead of it, otherwise the head of the banks is next. The FIFO writes ``audit_sequence`` as a record enters the output
register, so the slot records and the commit records are numbered in the order
in which they leave.

A counter of waiting commit records rises with each commit write and falls
with each accepted beat by the commit records it carries. At 16 the FIFO raises
``commit_hold``, and ``szp_config_regs`` answers the next ``COMMIT`` write with
SLVERR without asserting the commit. The queue holds every waiting commit that
has not reached the output register, so it never overflows.

The high-water hold is registered from the records in the banks, the records
being written into them and the records formed at S+11 in the same cycle. When
it rises in cycle h, the decision of cycle h-2 was below 80 and counted every
record written up to cycle h-1, so the banks hold at most 79. Records still to
come belong to slots up to h+3 (slot at most T+4 with T at most h-1), whose
records form at most at h+14 and are written at most at h+15. From h to h+15
that is 16 cycles of at most two records, so the banks hold at most 111 of
their 112 places. Gate cancels take their slot in the cycle they start and
start only while the hold is low, which adds nothing.

The counters live in two tables of ``NUM_ACCOUNTS`` rows. The order-lane table
(``szp_ram_1r1w``, 416 bits) holds the ten order counters and a snapshot of
the account's three execution counters. The execution-lane table
(``szp_ram_2r1w``, 96 bits) holds the execution counters and is written only
by reports. Its second read port serves readbacks. Both tables are read at
S+11 and written at S+12, and a row written in the cycle of a read is taken
from the last-write register. A clear writes the order row only: its counters
go to zero and the snapshot takes the execution counters as they stand after
the slot's own report. A readback returns the execution counters minus the
snapshot, modulo 2^32. The execution table therefore has one writer, and a
report that meets a clear in the same slot is counted before it.

Kill and mass cancel
--------------------

The kill unit (``rtl/kill``) judges new orders and replaces against the kill
state, keeps an ownership summary of every handle, sweeps it when a target is
killed and feeds the gate cancels it finds into free slots.

The configuration unit holds the kill registers. The kill unit keeps the
global and session kill bits of the last 11 cycles and selects, for each
record, the value of the cycle T-7, where T is recovered from the record's
launch stamp as ``ord_launch`` - 20. Account kills live in a one-bit table per
account. A command reaches the table 11 cycles after it is seen, and the
commands still on their way are compared with the record's account at S, so a
record sees exactly the commands that govern it. The verdict is carried to S+9
and is the same for all four accept combinations.

The ownership summary holds, for each handle, an order-lane half (a live
toggle, session, account, generation and a cancel toggle), an execution-lane
half (a live toggle) and an answer half (a second cancel toggle). The order
lane writes its half at L when a new order is accepted, which flips the live
toggle and clears the cancel toggle, and when a cancel is accepted (a client
cancel or a gate cancel), which flips the cancel toggle. The execution lane
flips its live toggle when the order table reports the order terminal at L.
The answer half is written one cycle after L, because the refused cancel
arrives then: a refused cancel of a live order flips the bit, and the end of
an order, delayed by one cycle to meet it, clears it. The two come from the
execution report of one slot, so they never meet, and ``szp_kill_chk`` checks
this. An order is live while the two live toggles differ, and it has a cancel
pending while the two cancel toggles differ. Each half has one writer.

The halves are split into 16 banks of 32 handles per row, so one sweep read
returns 512 handles. Each writer reads its row and writes it back a cycle
later. The read cannot see the write of the cycle before, so that write is
forwarded when it names the same bank and row. A second read port on every
bank serves the sweep. A refusal of a report that completed just before the
boundary is written to the answer half at Tk+23, in the cycle of the sweep's
first read, so that write is also forwarded to the sweep's data. The sweep
passes over an order with a cancel pending, because its gate cancel would be
dropped at L. Before this half existed such orders each took a slot and held a
credit for the ten cycles to L, and after a kill whose gate cancels the venue
had not yet answered, the next kill of the same session spent hundreds of
cycles on drops (496 drops in 1,464 cycles in one run of
``random_kill_live``) while its owed gate cancels waited.

The sweep starts 22 cycles after the kill is seen (Tk+23), when every order
completed before the boundary has been written. Each session keeps its own
position (the next row to visit), the match bits of the row it holds and that
row's number. A row read is matched against the target for every session, and
each session that asked for the row takes its match bits. The read row's
account and generation fields are kept in one shared register row, and a
session moves one match a cycle from it into the session's eight-entry match
buffer while that register holds the session's row. A buffer entry carries the
handle, generation and account of the order. The lowest match is found in two
levels, the bank and then the column within it.

The summary has one sweep read port. The sweep chooses a row one cycle before
it reads it and registers the choice in one copy per bank, and each copy drives
the read address and read enable of its own bank's tiles only (14 tiles in
either build). A sweep starts only when no read is in
flight, so in the start cycle every copy holds row 0, the start raises the read
enable of block 0 and the sweep asks for row 1. A session asks for a row in
three cases, where the row on its way is the row of the read in flight, else the
row arriving, else the row in the shared register:

.. list-table::
   :header-rows: 1

   * - Request
     - When
     - Priority
   * - Next row
     - The session holds no matches and has rows left
     - First
   * - Held row again, buffer low
     - The row on its way is another row and the buffer has two entries or fewer
     - First
   * - Held row again
     - The row on its way is another row and the buffer is not full
     - Only when no first-priority request is present

Among first-priority requests the lowest row is read in every other cycle,
and every session that wants that row for its next visit shares the read. A
session that has fallen a few rows behind therefore catches up and then shares
the reads of the others. In the other cycles the sessions take turns: the row
of the next session in turn that has a first-priority request is read. With
four sessions at four different rows, lowest first alone would leave the
sessions between the lowest and the highest without a read until the lowest
caught up, and their buffers would run dry. A session asks for its
next row while the two before it are still on their way, and if they arrive
while the session still holds matches, the session drops them and asks again.
A row that arrives after the session dropped an earlier one is dropped as well,
so the session takes its rows in order.

The bound on the cycle of a session's last block follows from counting reads
rather than from the arbitration. A session that asks for a row always gets a
read in the next cycle, of its own row or of another session's, and every read
serves at least one session. A session reads at most one block per visit, two
more for each row whose next visits it had to drop, and two for each of its
matches (the read again that fetches the match, and one that finds the row no
longer live). Its own cycles without a request are the two cycles after each
request for its held row, one per match moved into its buffer and the cycles
its buffer stays full. The sum of these gives the terms in *B*, *N* and
*n*\ :sub:`s`, and the full buffer gives the pacing term.
``szp_kill_sweep_chk`` checks the sum at the end of each session's sweep, with
the cycles the session actually spent on a full buffer in place of the pacing
term. It also checks that a session
takes row *k* from a read made no earlier than *k* cycles after the start, and
exactly then while no session has found a match.

A held row is read again because other sessions replace the shared register.
The new read is matched again, and held bits that it no longer shows live are
dropped, because the order has ended and its handle may already belong to an
order outside the target. No order of the target can be accepted while its
sweep runs, so a bit that is still set names the order that was found.

Kills seen while a sweep is waiting or running are collected for the next
sweep. Global and session targets merge, and account targets wait in an
eight-entry queue. A sweep takes the merged targets and the account at the
head of the queue, so a burst of account kills is swept one account at a time,
because matching several accounts in one read would need a comparator per
account for each of the 512 handles. The unit reports the queue's count
(``accounts_waiting``, the command seen in the current cycle included) for
``KILL_STATUS`` and a full queue (``account_waiting``), on which the
configuration unit refuses a further account kill. Releases are refused while
the unit is busy. A match buffer keeps the matches of the earlier sweep ahead
of those of the later one, so an order found by both reaches L first with the
earlier gate cancel, and the later one is dropped there for cancel pending.

A refusing report of a live order can call for a further gate cancel. The
execution lane raises ``recancel`` one cycle after L when an
``EXEC_CANCEL_REJECTED`` or ``EXEC_REPLACE_REJECTED`` takes effect and leaves
its order live with no cancel pending, and carries the order's session,
account, handle and generation and the report's launch stamp. The kill
verdict judges every refusing report at S against the kill state of T-7 as it
does a new order, reading a second copy of the account table, and carries the
result to L+1. A report that a kill governs is pushed into its session's
eight-entry queue of refused cancels. The queue's head is offered to the slot
issue ahead of the match buffer and shares its credits. A venue that refuses
again and again could keep the queue from emptying, so a counter per session
counts the refused cancels that take a slot while a sweep match waits, and
after eight of them the match takes the next slot. While four or more wait,
counting a refusal already in the cycle in which it is pushed, the session's
``s_exe`` is held, because up to three reports of the session can still be on
their way to L+1 when ``tready`` drops.

The slot issue places the head of a session's match buffer in that session's
slot when no client order uses it, ahead of any readback that does not hold
the last beats (see `Commands behind a held last beat`_). Client records have
their ``flags`` cleared there, because flag bit 0 marks a gate cancel in the
pipeline. Each session may have four gate cancels between the slot and
``m_ord``. A credit returns when the decision drops a gate cancel at L or when
its first beat is loaded on ``m_ord``. The decision sends an accepted gate
cancel, built from the order that it matched, to the session's pacer
(``szp_egress_cancel``), which offers it to the egress once the gap since the
last one has passed. The egress takes it only in a window with no decision
due, so decisions keep their launch cycle. A window opens in the cycle that
loads the last beat of the record ahead, and the gate cancel then takes the
slot of that record in the launch queue. Gate cancels can therefore follow
each other every 6 cycles.

A session is reported as waiting, which sets its ``KILL_STATUS`` bit and holds
its ``s_ord``, while its match buffer or its queue of refused cancels holds an
entry, in the cycle in which a refused cancel is pushed into that queue, while
one of its gate cancels holds a credit, and from its first match until its own
sweep ends. The
last condition is needed when the session waits for reads between two of its
rows. Its buffer can then run empty, and if the hold lapsed there,
back-to-back client orders would leave no window on ``m_ord`` for the gate
cancels still to be found.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``szp_kill``
     - Kill events, sweep start, credits, status and the hold of ``s_ord``
   * - ``szp_kill_verdict``
     - ``KILLED`` verdict and the account kill table
   * - ``szp_order_summary``
     - Ownership summary, two halves in 16 banks
   * - ``szp_kill_sweep``
     - Per-session row walk, read arbitration, matching and the match buffers
   * - ``szp_egress_cancel``
     - Per-session gate-cancel queue and pacing

RAMs
----

Every RAM sits behind one of three wrappers: ``szp_ram_1rw``,
``szp_ram_1r1w`` and ``szp_ram_2r1w``. Each has a read latency of one cycle and
no write mask, and a read of the row being written returns the old data. A
wrapper built with ``READ_AHEAD`` takes its reads a cycle ahead, as described
under Macro view, and then has a read latency of two cycles. The
behavioural models are used in simulation. For synthesis, a table of 128 rows
or more, and any array over 4,096 bits, is tiled from the ASAP7 fakeram and
fakeregfile macros (see Selection rule).

Macro view
~~~~~~~~~~

In synthesis, ``szp_ram_1r1w`` tiles its array from fakeregfile macros in banks
of rows and columns of bits, and ``szp_ram_2r1w`` holds two such arrays, one
per read port, which are written alike. The largest array has 4,096 tiles (the
order table's order half in the large build), so the wrapper registers every
write at its port and applies it to the tiles in the next cycle. The staged
enable, and beside it the staged bank and row, are held in register copies for
each group of at most 32 tiles, and the staged data in one copy for each group
of 32 banks, so no register drives more than 32 macro pins. The write enable of a bank is decoded
from the bank field of its own copy. The copies are instances of
``szp_ram_copy``, which is marked ``keep_hierarchy`` because Yosys would
otherwise merge identical registers back into one.

A read in the cycle after a write of the same address would find the old row
in the tile, so the wrapper compares the read address with the staged write and
returns the staged row instead. The behaviour at the port is unchanged: the
read latency is one cycle, a read in the cycle of a write to the same row
returns the old data, and a read in any later cycle returns the new data.

A reader that knows its next read a cycle early presents it then, and the
wrapper, built with ``READ_AHEAD``, registers the read enable, bank and row in
copies for each group of at most 32 tiles, as it does the write. The tiles
read from the copies in the next cycle, and the data arrives in the cycle it
would have arrived if the reader had presented the read there. A plain
register of the read beside the copies drives only the bank select and the
forward compare. Without ``READ_AHEAD`` the read address goes to the tiles in
the cycle it is presented, so its fanout is the reader's, and placement must
buffer it within the margin given under Read address timing below. The read
bank is registered as a one-hot select, with one copy for each column of
tiles. The read data is an
AND-OR of the tile outputs with that select, with the OR built as a balanced
tree over the banks, followed by the choice of the forwarded row.

``szp_ram_1rw`` tiles its array from fakeram macros, which have one port. Its
write is not staged, because a write delayed by a cycle would take the port
from the next cycle's read. With ``READ_AHEAD`` the whole access, write data
included, is presented a cycle ahead and reaches the tiles from copies, so a
write lands a cycle after the port sees it. Its read select and read
multiplexer are built as in ``szp_ram_1r1w``. The only ``szp_ram_1rw`` of more
than 64 tiles is the instrument limit table of the large build, with 240 tiles
per version.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macros
     - Write
     - Read
   * - ``szp_ram_1r1w``
     - fakeregfile, one array
     - Registered, applied one cycle later and forwarded to a read of its address
     - Address to the tiles directly, or from register copies with ``READ_AHEAD``, registered one-hot bank select
   * - ``szp_ram_2r1w``
     - fakeregfile, one array per read port
     - As ``szp_ram_1r1w``, in both arrays
     - As ``szp_ram_1r1w``, one array per port
   * - ``szp_ram_1rw``
     - fakeram
     - Applied in the cycle it is presented, or from register copies a cycle later with ``READ_AHEAD``
     - As ``szp_ram_1r1w``

Every wrapper takes the block reset. In the macro view it clears the staged
write enables, the staged forward flag and the copies of a read enable taken
ahead, so no row is written or read from power-up state, while the staged
address, data and read select copies stay plain flops.
A write presented while reset is asserted is dropped in every view, which no
unit notices because the tables are initialized after reset.

Selection rule
~~~~~~~~~~~~~~

In the macro view a wrapper tiles its table from macros when the table has 128
rows or more, or when it holds more than 4,096 bits. Every other table stays a
flop array. A table that needs a write mask, or a port that the macros lack,
must stay in flops and is then limited to 4,096 bits, because the flow refuses
a larger flop array. No table needs either at present. The wrappers have no
write mask, a ``szp_ram_2r1w`` is built from two one-read one-write arrays, and
a ``szp_ram_1rw`` uses the single port of the fakeram macros.

The limit is 128 rows because a flop array of that depth costs a flop for every
bit and a 128-to-1 multiplexer for every bit of every read port, while one
``fakeregfile_128x64`` holds both. The ownership summary of the large kill unit
shows the difference. Its execution and answer halves are 32 tables of 128
rows by 32 bits (two halves in each of 16 banks), each with two read ports. In
flops they took 131,072 flops and two 128-to-1 multiplexers for every bit, which
made up most of the 1,154,219 cells of ``make synth-unit-large UNIT=szp_kill``.
On tiles they take one ``fakeregfile_128x64`` for each bank, half and read port
(64 tiles). The rule costs area where a table is narrow, because most columns
of its tiles stay empty. Each of the two one-bit account tables of the kill
verdict takes 32 tiles in the large build and 2 in the small build.

A table moved to tiles has the tile's timing in place of a flop array's. Its
read data leaves the tile 218 ps after the clock and then passes the AND-OR of
the bank select, and the tile needs its read address and enable 50 ps before
the clock. The rule moved tables of the kill unit only: the summary halves and
the account tables in the large build, and the account tables in the small
build. The summary halves of the small build have 16 rows and stay flops.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Macros
     - Worst slack after buffering
     - Failing endpoints
   * - ``make synth-unit-large UNIT=szp_kill``, flop halves
     - 1,154,219
     - 384
     - +341.6 ps
     - 0
   * - ``make synth-unit-large UNIT=szp_kill``, tiled halves
     - 233,106
     - 512
     - +209.8 ps
     - 0
   * - ``make synth-unit-small UNIT=szp_kill``
     - 232,124
     - 452
     - +545.5 ps
     - 0

The flop run was made on an earlier tree of the sweep. The Yosys pass of the
tiled large run took 976 s, where the flop run took hours. Its worst paths run
inside the sweep, from the shared register row (``u_sweep.held``) to a match
buffer, and no path through a tile is among the 400 worst.

Tables
~~~~~~

The list below gives every RAM of both builds with its rows and bits, its
wrapper's ports, the macro that the macro view picks for it and the number of
macro tiles. A ``szp_ram_2r1w`` counts both of its arrays. Tables of fewer than
128 rows and at most 4,096 bits stay flops. Rows that differ only in a generate
index are folded into one, with their count before the shape. You can print the
list again with ``make ram-tables``, which elaborates both builds with slang and
applies the selection rule and the macro view's choice of tile (the fewest
banks, then the least footprint).

.. list-table::
   :header-rows: 1

   * - Instance
     - Ports
     - Large rows x bits
     - Large macro
     - Large tiles
     - Small rows x bits
     - Small macro
     - Small tiles
   * - ``u_rate.u_account.u_buckets``
     - 1R1W
     - 4,096 x 140
     - ``fakeregfile_128x64``
     - 96
     - 256 x 140
     - ``fakeregfile_128x64``
     - 6
   * - ``u_lookup.u_instr.u_core.g_slot[*].g_one.u_ram``
     - 1R1W
     - 8 x 8,192 x 49
     - ``fakeregfile_128x64``
     - 512
     - 8 x 1,024 x 49
     - ``fakeregfile_128x64``
     - 64
   * - ``u_lookup.u_coid.u_core.g_slot[*].g_one.u_ram``
     - 1R1W
     - 8 x 16,384 x 91
     - ``fakeregfile_128x64``
     - 2,048
     - 8 x 2,048 x 91
     - ``fakeregfile_128x64``
     - 256
   * - ``u_lookup.u_coid.u_location.u_location``
     - 1R1W
     - 65,536 x 26
     - ``fakeregfile_128x64``
     - 512
     - 8,192 x 23
     - ``fakeregfile_128x64``
     - 64
   * - ``u_lookup.u_coid.u_removed``
     - 1R1W
     - 65,536 x 9
     - ``fakeregfile_128x64``
     - 512
     - 8,192 x 9
     - ``fakeregfile_128x64``
     - 64
   * - ``u_lookup.u_ai.u_core.g_slot[*].g_two.u_ram``
     - 2R1W
     - 8 x 16,384 x 66
     - ``fakeregfile_128x64``
     - 4,096
     - 8 x 2,048 x 66
     - ``fakeregfile_128x64``
     - 512
   * - ``u_lookup.u_ai.u_freelist.u_ram``
     - 1R1W
     - 32,768 x 34
     - ``fakeregfile_128x64``
     - 256
     - 4,096 x 34
     - ``fakeregfile_128x64``
     - 32
   * - ``u_static.u_reference.u_table``
     - 1R1W
     - 32,768 x 129
     - ``fakeregfile_128x64``
     - 768
     - 4,096 x 129
     - ``fakeregfile_128x64``
     - 96
   * - ``u_order_table.u_store.u_order_half_order_lane``
     - 1R1W
     - 65,536 x 449
     - ``fakeregfile_128x64``
     - 4,096
     - 8,192 x 449
     - ``fakeregfile_128x64``
     - 512
   * - ``u_order_table.u_store.u_order_half_exec_lane``
     - 1R1W
     - 65,536 x 449
     - ``fakeregfile_128x64``
     - 4,096
     - 8,192 x 449
     - ``fakeregfile_128x64``
     - 512
   * - ``u_order_table.u_store.u_exec_half_order_lane``
     - 1R1W
     - 65,536 x 174
     - ``fakeregfile_128x64``
     - 1,536
     - 8,192 x 174
     - ``fakeregfile_128x64``
     - 192
   * - ``u_order_table.u_store.u_exec_half_exec_lane``
     - 1R1W
     - 65,536 x 174
     - ``fakeregfile_128x64``
     - 1,536
     - 8,192 x 174
     - ``fakeregfile_128x64``
     - 192
   * - ``u_order_table.u_free_list.u_queue``
     - 1R1W
     - 65,536 x 24
     - ``fakeregfile_128x64``
     - 512
     - 8,192 x 21
     - ``fakeregfile_128x64``
     - 64
   * - ``u_exposure.u_ledger.u_account_order``
     - 2R1W
     - 4,096 x 208
     - ``fakeregfile_128x64``
     - 256
     - 256 x 208
     - ``fakeregfile_128x64``
     - 16
   * - ``u_exposure.u_ledger.u_account_exec``
     - 2R1W
     - 4,096 x 416
     - ``fakeregfile_128x64``
     - 448
     - 256 x 416
     - ``fakeregfile_128x64``
     - 28
   * - ``u_exposure.u_ledger.u_position_order``
     - 2R1W
     - 65,536 x 133
     - ``fakeregfile_128x64``
     - 3,072
     - 8,192 x 133
     - ``fakeregfile_128x64``
     - 384
   * - ``u_exposure.u_ledger.u_position_exec``
     - 2R1W
     - 65,536 x 303
     - ``fakeregfile_128x64``
     - 5,120
     - 8,192 x 303
     - ``fakeregfile_128x64``
     - 640
   * - ``u_exposure.u_ledger.u_order_tag``
     - 1R1W
     - 65,536 x 1
     - ``fakeregfile_128x64``
     - 512
     - 8,192 x 1
     - ``fakeregfile_128x64``
     - 64
   * - ``u_exposure.u_ledger.u_exec_tag``
     - 1R1W
     - 65,536 x 1
     - ``fakeregfile_128x64``
     - 512
     - 8,192 x 1
     - ``fakeregfile_128x64``
     - 64
   * - ``u_decision.u_carry``
     - 1R1W
     - 16 x 390
     - ``fakeregfile_32x46``
     - 9
     - 16 x 390
     - ``fakeregfile_32x46``
     - 9
   * - ``u_kill.u_verdict.u_accounts``
     - 1R1W
     - 4,096 x 1
     - ``fakeregfile_128x64``
     - 32
     - 256 x 1
     - ``fakeregfile_128x64``
     - 2
   * - ``u_kill.u_verdict.u_report_accounts``
     - 1R1W
     - 4,096 x 1
     - ``fakeregfile_128x64``
     - 32
     - 256 x 1
     - ``fakeregfile_128x64``
     - 2
   * - ``u_kill.u_summary.g_bank[*].u_order``
     - 2R1W
     - 16 x 128 x 768
     - ``fakeregfile_128x64``
     - 384
     - 16 x 16 x 640
     - ``fakeregfile_32x46``
     - 448
   * - ``u_kill.u_summary.g_bank[*].u_exec``
     - 2R1W
     - 16 x 128 x 32
     - ``fakeregfile_128x64``
     - 32
     - 16 x 16 x 32
     - flops
     - 0
   * - ``u_kill.u_summary.g_bank[*].u_answer``
     - 2R1W
     - 16 x 128 x 32
     - ``fakeregfile_128x64``
     - 32
     - 16 x 16 x 32
     - flops
     - 0
   * - ``u_config.u_account.g_version[*].u_ram``
     - 1RW
     - 2 x 4,096 x 548
     - ``fakeram7_2048x39``
     - 60
     - 2 x 256 x 548
     - ``fakeram7_256x256``
     - 6
   * - ``u_config.u_instrument.g_version[*].u_ram``
     - 1RW
     - 2 x 32,768 x 576
     - ``fakeram7_2048x39``
     - 480
     - 2 x 4,096 x 576
     - ``fakeram7_2048x39``
     - 60
   * - ``u_config.u_session.g_version[*].u_ram``
     - 1RW
     - 2 x 4 x 128
     - flops
     - 0
     - 2 x 2 x 128
     - flops
     - 0
   * - ``u_config.u_global.g_version[*].u_ram``
     - 1RW
     - 2 x 2 x 160
     - flops
     - 0
     - 2 x 2 x 160
     - flops
     - 0
   * - ``u_audit.u_carry``
     - 1R1W
     - 16 x 417
     - ``fakeregfile_32x46``
     - 10
     - 16 x 417
     - ``fakeregfile_32x46``
     - 10
   * - ``u_audit.u_fifo.g_bank[*].u_bank.g_ram.u_ram``
     - 1R1W
     - 2 x 56 x 512
     - ``fakeregfile_64x64``
     - 16
     - 2 x 56 x 512
     - ``fakeregfile_64x64``
     - 16
   * - ``u_audit.u_counters.u_order_counts``
     - 1R1W
     - 4,096 x 416
     - ``fakeregfile_128x64``
     - 224
     - 256 x 416
     - ``fakeregfile_128x64``
     - 14
   * - ``u_audit.u_counters.u_exec_counts``
     - 2R1W
     - 4,096 x 96
     - ``fakeregfile_128x64``
     - 128
     - 256 x 96
     - ``fakeregfile_128x64``
     - 8
   * - Total
     -  
     -  
     -  
     - 31,935
     -  
     -  
     - 4,337

The read multiplexer of a tiled array is an AND-OR over its banks. A
65,536-row array on 128-row tiles is 512 banks deep, which gives a tree of nine
OR levels after the AND with the bank select, for every bit of every read
port. The order table of the large build is the largest reader. Each of its
two read addresses goes to one array of both halves, 4,096 tiles of the order
half and 1,536 of the execution half, so every address bit reaches 5,632 macro
pins.

Read address timing
~~~~~~~~~~~~~~~~~~~

A read address that reaches many tiles should come from register copies, as
the write address does. The instrument limit table reads ahead (see Macro
view): the static checks present its read at S+2 with the instrument index
that the lookup holds at S+2 (``ord_instr_index_ahead``), and every tile of
both versions reads from a copy at S+3. The kill unit's sweep chooses its row a
cycle ahead, and each bank's tiles take the row from a register copy of their
own (see Kill and mass cancel). The exposure ledger presents its row reads at
S+3 (see Exposure), and every tile of its account and positions tables reads
from a copy at S+4. The lookup presents its slot RAM reads at S-1 from a
preview of the next slot (see Reads a cycle ahead), and every tile reads from
a copy at S. The other readers form their address in the cycle of the read
and have no register from which copies could be taken. The order table picks
its order lane's index at stage 3 from the COID handle that the lookup
returns, the account limits are read at S with the account of the slot, and
the exposure ledger reads its tag tables at L with the row that L writes. The read
address and read enable pins of every tile must then have a slack, after
OpenROAD's ``repair_design`` and before placement, of at least the wire delay
of a buffer tree that spans the tiles behind that address. For each unit,
``make synth`` prints the worst slack of every kind of macro pin after
buffering (``raddr_in`` and ``ren_in`` of the fakeregfile tiles, ``addr_in``
and ``ce_in`` of the fakeram tiles). That figure holds no wire delay.

The required slack is estimated as follows. A wire with the flow's signal RC
(32.3 ohm and 0.173 fF per um), repeated by a ``BUFx12f`` every 100 um, takes
0.78 ps per um for a falling edge and 0.75 ps per um for a rising one at the
slow corner. These figures are OpenSTA's for a chain of such stages with each
wire as a distributed RC. Other spacings from 60 to 200 um, and ``BUFx8``,
``BUFx16f`` or ``BUFx24`` repeaters, are slower. The tiles behind one read
address are assumed to be placed as a square block with the reader at the
middle of one side, so the farthest tile is 1.5 sides away, and the required
slack is 1.5 sides at 0.78 ps per um. With the 2 um halo, a
``fakeregfile_128x64`` tile takes 465 um\ :sup:`2`, a ``fakeregfile_32x46``
tile 210 um\ :sup:`2` and a ``fakeram7_2048x39`` tile 4,151 um\ :sup:`2`.

A block counts every tile that one address reaches. One lane's address of the
order table goes to one array of each half, the exposure ledger's position
address to one array of each position table, and a limit table's address to
both versions. The two arrays of a ``szp_ram_2r1w`` are counted apart,
because each read port drives only its own array. If placement interleaves
them, the side grows by a factor of 1.4 and so does the margin, and a block
that is not square needs more as well. The repeaters of the chain are counted
on top of the buffers that ``repair_design`` has already placed, which leaves
a few buffer delays to spare.

.. list-table::
   :header-rows: 1

   * - Unit
     - Largest read address
     - Large tiles
     - Large slack required
     - Small tiles
     - Small slack required
   * - ``szp_order_table``
     - Either lane, both halves
     - 5,632
     - 1,890 ps
     - 704
     - 670 ps
   * - ``szp_exposure``
     - Either lane, both position tables
     - 4,096
     - 1,610 ps
     - 512
     - 570 ps
   * - ``szp_config``
     - Instrument limit table, both versions
     - 480 fakeram
     - 1,650 ps
     - 60 fakeram
     - 580 ps
   * - ``szp_lookup``
     - COID or positions table, one way of one lane (four slot RAMs)
     - 1,024
     - 810 ps
     - 128
     - 290 ps
   * - ``szp_static``
     - Reference table
     - 768
     - 700 ps
     - 96
     - 250 ps
   * - ``szp_audit``
     - Order counters
     - 224
     - 380 ps
     - 14
     - 90 ps
   * - ``szp_kill``
     - Ownership summary, order lane, order half of 16 banks
     - 192
     - 350 ps
     - 224 of ``fakeregfile_32x46``
     - 250 ps
   * - ``szp_rate``
     - Account buckets
     - 96
     - 250 ps
     - 6
     - 60 ps
   * - ``szp_decision``
     - Carry memory
     - 9 of ``fakeregfile_32x46``
     - 50 ps
     - 9 of ``fakeregfile_32x46``
     - 50 ps

Every read address needs at least the slack required for the tiles behind it.
The figure that ``make synth`` prints is the worst of the unit, so a unit whose
worst figure meets the requirement of its largest address meets the rule for
all of them. Otherwise each RAM must be looked at on its own. The runs below
are unit runs of ``make synth`` or ``make synth-unit-<build>`` at the slow
corner. A run on an earlier tree is marked so, because the slack of these pins
depends on the logic that forms the address.
The two rows of the small exposure unit come from one run of ``make
synth-unit-small UNIT=szp_exposure``, whose unit figures are those of the tag
tables. The figures of the other tables were read per RAM in OpenROAD from the
same netlist after the same ``repair_design``. With the read ahead, the
register copies of the positions tables take the index with 1,077.8 ps of
slack at their inputs, and those of the account tables with 2,323.1 ps.

.. list-table::
   :header-rows: 1

   * - Unit and build
     - Read address
     - Read enable
     - Required
     - Result
   * - ``szp_order_table``, large
     - not timed
     - not timed
     - 1,890 ps
     - open
   * - ``szp_order_table``, small, four runs of earlier trees
     - 1,394 to 1,409 ps
     - 1,247 to 1,290 ps
     - 670 ps
     - met
   * - ``szp_exposure``, large
     - not timed
     - not timed
     - 1,610 ps
     - open
   * - ``szp_exposure``, large, before the ledger read ahead
     - 1,696.0 ps
     - 1,210.2 ps
     - 1,610 ps
     - missed by 400 ps on the read enable
   * - ``szp_exposure``, small, account and positions tables
     - 2,293.2 ps
     - 2,228.8 ps
     - 570 ps
     - met
   * - ``szp_exposure``, small, tag tables
     - 1,733.4 ps
     - 1,117.1 ps
     - 570 ps
     - met
   * - ``szp_config``, large, instrument table
     - 2,303.6 ps
     - 2,255.9 ps
     - 1,650 ps
     - met
   * - ``szp_config``, large, account table
     - 1,545.6 ps
     - 1,167.4 ps
     - 580 ps
     - met
   * - ``szp_config``, large, before the instrument table read ahead
     - 1,440.0 ps
     - 1,150.4 ps
     - 1,650 ps
     - missed by 210 ps on the address and 500 ps on the enable
   * - ``szp_config``, small, earlier tree
     - 1,541.6 ps
     - 1,246.6 ps
     - 580 ps
     - met
   * - ``szp_lookup``, large
     - not timed
     - not timed
     - 810 ps
     - open
   * - ``szp_lookup``, small, slot RAMs
     - 2,301.4 ps
     - 2,215.5 ps
     - 290 ps
     - met
   * - ``szp_lookup``, small, location table
     - 1,730.6 ps
     - 1,635.5 ps
     - 290 ps
     - met
   * - ``szp_lookup``, small, before the read ahead
     - 418.2 ps
     - 382.6 ps
     - 290 ps
     - met
   * - ``szp_lookup``, small, before the rows were chosen after the hash
     - 151.0 ps
     - 150.3 ps
     - 290 ps
     - missed by 140 ps
   * - ``szp_kill``, large
     - 1,569.1 ps
     - 1,213.9 ps
     - 350 ps
     - met
   * - ``szp_kill``, small
     - 1,698.1 ps
     - 1,313.2 ps
     - 250 ps
     - met
   * - ``szp_static``, large, earlier tree
     - 1,685.2 ps
     - 1,483.6 ps
     - 700 ps
     - met
   * - ``szp_audit``, large
     - 1,489.0 ps
     - 1,161.1 ps
     - 380 ps
     - met
   * - ``szp_rate``, large, earlier tree
     - 1,259.8 ps
     - 1,191.6 ps
     - 250 ps
     - met
   * - ``szp_decision``, earlier tree
     - 2,209.4 ps
     - 2,344.1 ps
     - 50 ps
     - met

The figures of the two configuration tables come from one run of ``make
synth-unit-large UNIT=szp_config``, which prints 1,545.6 ps and 1,167.4 ps as
the unit's worst. Those are the account table's, whose 60 tiles need 580 ps.
Each table was read apart from that run's netlist with an OpenROAD query of
its pins after the same ``repair_design``, which no make target runs. The
account table is read at S with the account of the slot, a cycle too late to
read ahead without moving its data a cycle later.

In the kill unit the worst
read address is now the order lane's, which comes from the handle at L. The
exposure ledger takes its position
address and read enable straight from registers of ``szp_exposure``, so it can
read ahead once that unit presents them at stage 3. The lookup hashes the
preview of the next slot into its rows at S-1, and every tile of its slot RAMs
reads from a register copy at S. The two rows of the small lookup come from
one run of ``make synth-unit-small UNIT=szp_lookup``, whose unit figures are
those of the COID table's location table. Its address still comes from the
delete at L. The slot RAM figures were read per RAM in OpenROAD from the same
netlist after the same ``repair_design``, a query that no make target runs.
In ``make synth-large`` the large lookup's worst read address and read enable
are 1,631.3 ps and 1,549.2 ps against the 810 ps it needs, the order table's
1,642.8 ps and 1,492.0 ps against 1,890 ps, and the exposure unit's 1,684.8 ps
and 1,258.2 ps against 1,610 ps, each the worst over every tile of the unit.
