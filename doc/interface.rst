Suizhou-PTR interface specification
===================================

Suizhou-PTR is a pre-trade risk gate that sits between the order-entry TCP
engines of up to four client sessions and the venue. Every order record that a
session presents is decided against the firm's limits and leaves, forwarded to
the venue or rejected back to the client, exactly 20 cycles after its last beat
entered. Execution reports from the venue update the gate's ledgers, reference
prices feed the price collar, and you configure limits through AXI4-Lite while
orders flow.

This document specifies everything that is seen at the ports and registers. It
is the reference for the reference model and for software.

Builds
------

The top module ``szp_gate`` takes four integer parameters. Two file lists
select the shipped builds.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build (``rtl/szp_large.f``)
     - Small build (``rtl/szp_small.f``)
   * - ``NUM_SESSIONS``
     - 4
     - 1
   * - ``NUM_ACCOUNTS``
     - 4,096
     - 256
   * - ``NUM_INSTRUMENTS``
     - 32,768
     - 4,096
   * - ``NUM_HANDLES`` (open orders)
     - 65,536
     - 8,192

Formal runs use a tiny size of two sessions, two accounts, four instruments
and eight handles.

Clock and reset
---------------

The block has one clock, ``clk``, at 390.625 MHz (2.56 ns), the 25GBASE-R
64-bit stream clock, and one synchronous active-high reset, ``rst``. Cycle 0 is
the first rising edge at which ``rst`` is low after having been high. Every
cycle number in this document counts from there.

While ``rst`` is high, every ``tready`` and the AXI4-Lite ``awready``,
``wready`` and ``arready`` are low. Every ``tvalid``, ``bvalid``, ``rvalid``
and ``irq`` is low from the first rising edge at which ``rst`` is high. These
outputs are registered, so they can still be high in the cycle before that
edge. A reset discards every record in flight without a decision, clears every
control register and every register-map field to its reset value, sets the
epoch to 0, and restarts the session sequence numbers and the handle allocator.
RAM contents are never assumed. After reset the block runs an initialization
sweep that writes every valid bit, free list and ledger row. The sweep lasts
``INIT_CYCLES`` cycles (see `Initialization`_) and while it runs the block
accepts no transfer on any port, as in reset.
The first transfer on any port can be accepted in cycle ``INIT_CYCLES``.

Ports
-----

All streams are AXI4-Stream with 64-bit ``tdata`` (8-bit ``tkeep``) except the
audit stream. Per-session signals are packed arrays indexed by session number.

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst``
     - in
     - 1
     - Synchronous reset, active high
   * - ``s_ord_*``
     - in
     - per session
     - Client order records (``tvalid``, ``tready``, ``tdata``, ``tkeep``, ``tlast``)
   * - ``m_ord_*``
     - out
     - per session
     - Accepted orders and gate cancels to the venue
   * - ``m_rsp_*``
     - out
     - per session
     - Rejects back to the client
   * - ``s_exe_*``
     - in
     - per session
     - Execution reports from the venue
   * - ``link_up``
     - in
     - per session
     - Level from the client TCP engine, used for cancel on disconnect
   * - ``s_ref_*``
     - in
     - 1 stream
     - Reference prices
   * - ``m_aud_*``
     - out
     - 1,024-bit ``tdata``, 128-bit ``tkeep``
     - Audit log, two 512-bit records per beat (record 0 in bits 511:0)
   * - ``s_axil_*``
     - in/out
     - 16-bit address, 32-bit data
     - AXI4-Lite configuration slave (``aw``, ``w``, ``b``, ``ar``, ``r`` channels)
   * - ``ptp_time``
     - in
     - 64
     - PTP time in nanoseconds, synchronous to ``clk``
   * - ``irq``
     - out
     - 1
     - Interrupt, active high level

Record formats
--------------

Order records and execution reports are 48 bytes, sent as six beats with
``tlast`` on the sixth and ``tkeep`` all ones. Byte *b* of a beat is
``tdata[8b+7:8b]`` and beat 0 is sent first. Multi-byte fields are little
endian. The package ``szp_pkg`` holds the same layouts as packed structures
(``order_rec_t``, ``exec_rec_t``, ``ref_rec_t``, ``audit_rec_t``).

Order record
~~~~~~~~~~~~

The same layout is used for client orders on ``s_ord``, forwarded orders and
gate cancels on ``m_ord`` and rejects on ``m_rsp``.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bytes
     - Field
     - Meaning
   * - 0
     - 0
     - ``msg_type``
     - 0x01 new, 0x02 cancel, 0x03 replace; on ``m_rsp`` 0x80 or'ed with the rejected type
   * - 0
     - 1
     - ``session``
     - Session number, must equal the stream's own
   * - 0
     - 2
     - ``side``
     - 0 buy, 1 sell
   * - 0
     - 3
     - ``tif``
     - 0 day, 1 IOC, 2 FOK, 3 GTC
   * - 0
     - 4-7
     - ``seq_num``
     - Session sequence number
   * - 1
     - 0-7
     - ``coid``
     - Client order ID
   * - 2
     - 0-7
     - ``price``
     - Signed price in millionths of a currency unit
   * - 3
     - 0-3
     - ``quantity``
     - Quantity (for a replace, the new total quantity)
   * - 3
     - 4-5
     - ``account``
     - Account number
   * - 3
     - 6-7
     - ``reason``
     - Zero from the client; reject reason on ``m_rsp``
   * - 4
     - 0-3
     - ``instrument``
     - Instrument ID
   * - 4
     - 4-5
     - ``handle``
     - Gate handle, filled by the gate
   * - 4
     - 6
     - ``generation``
     - Handle generation, filled by the gate
   * - 4
     - 7
     - ``flags``
     - Bit 0 set on a gate cancel; zero otherwise
   * - 5
     - 0-3
     - ``epoch``
     - Low 32 bits of the epoch the record was judged in, filled by the gate
   * - 5
     - 4-7
     - reserved
     - Passed through unchanged

The gate ignores ``reason``, ``handle``, ``generation``, ``flags`` and
``epoch`` on input and overwrites them on output. A cancel or replace names the
order it acts on by its ``coid`` in the same session, and the order keeps that
COID through every replace.

Execution report
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Beat
     - Bytes
     - Field
     - Meaning
   * - 0
     - 0
     - ``msg_type``
     - See the table of report types below
   * - 0
     - 1
     - ``session``
     - Session number, must equal the stream's own
   * - 0
     - 2
     - ``side``
     - 0 buy, 1 sell. A value other than 1 reads as a buy.
   * - 0
     - 4-7
     - ``seq_num``
     - Sequence number of the execution stream
   * - 1
     - 0-7
     - ``coid``
     - Client order ID of the order
   * - 2
     - 0-7
     - ``last_price``
     - Signed fill price
   * - 3
     - 0-3
     - ``last_qty``
     - Fill quantity
   * - 3
     - 4-5
     - ``account``
     - Account of the order
   * - 4
     - 0-3
     - ``instrument``
     - Instrument ID of the order
   * - 4
     - 4-5
     - ``handle``
     - Gate handle echoed by the venue
   * - 4
     - 6
     - ``generation``
     - Handle generation echoed by the venue

Other bytes are reserved and ignored.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0x20
     - ``EXEC_ACK``
     - The venue accepted a new order
   * - 0x21
     - ``EXEC_PARTIAL_FILL``
     - Fill of ``last_qty`` at ``last_price``
   * - 0x22
     - ``EXEC_FILL``
     - Fill of ``last_qty`` at ``last_price`` (treated exactly like a partial fill)
   * - 0x23
     - ``EXEC_CANCELLED``
     - The order is cancelled at the venue, on request or not
   * - 0x24
     - ``EXEC_REPLACED``
     - The pending replace took effect
   * - 0x25
     - ``EXEC_REJECTED``
     - The venue rejected the new order
   * - 0x26
     - ``EXEC_CANCEL_REJECTED``
     - The venue refused the pending cancel
   * - 0x27
     - ``EXEC_REPLACE_REJECTED``
     - The venue refused the pending replace

Reference price record
~~~~~~~~~~~~~~~~~~~~~~

A reference price record is two beats with ``tlast`` on the second. Beat 0
holds ``msg_type`` 0x30 in byte 0, the flags in byte 1 and the instrument index
in bytes 4 to 7. Beat 1 holds the signed price. Flag bit 0 clears the
instrument's reference price instead of setting it. The instrument index is the
one that software gave the instrument when it inserted it. A reference price
belongs to its index and stays when the instrument is deleted and another is
inserted at that index, so clear it when you reuse an index.

Audit record
~~~~~~~~~~~~

The audit record is 512 bits, laid out as ``audit_rec_t``. A field that does
not apply to the record's kind is zero.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 63:0
     - ``timestamp``
     - ``ptp_time`` of cycle L of the record's slot, or of cycle Tc for a commit
   * - 95:64
     - ``epoch``
     - Low 32 bits of an epoch, see the table of kinds
   * - 127:96
     - ``audit_sequence``
     - 0 for the first record after reset, then one more for each record in stream order
   * - 159:128
     - ``slot``
     - Low 32 bits of the cycle number of the record's slot S, or of Tc for a commit
   * - 167:160
     - ``kind``
     - See the table of kinds
   * - 175:168
     - ``session``
     - Session of the stream that carried the order or report (the slot's session), or of the gate cancel
   * - 191:176
     - ``reason``
     - Reject reason of a reject
   * - 223:192
     - ``seq_num``
     - Sequence number of the order record or the report
   * - 239:224
     - ``handle``
     - Handle
   * - 247:240
     - ``generation``
     - Handle generation
   * - 255:248
     - ``msg_type``
     - Type of the order record as it leaves on ``m_ord`` or ``m_rsp``, or the report's type
   * - 319:256
     - ``coid``
     - Client order ID
   * - 335:320
     - ``account``
     - Account
   * - 343:336
     - ``side``
     - Side
   * - 351:344
     - ``tif``
     - Time in force of an order record
   * - 359:352
     - ``flags``
     - Flags of the order record as it leaves (bit 0 set on a gate cancel)
   * - 367:360
     - ``anomaly``
     - Anomaly flags of a report, see below
   * - 399:368
     - ``instrument``
     - Instrument ID
   * - 463:400
     - ``price``
     - ``price`` of an order record, ``last_price`` of a report
   * - 495:464
     - ``quantity``
     - ``quantity`` of an order record, ``last_qty`` of a report
   * - 511:496
     - reserved
     - 0

.. list-table::
   :header-rows: 1
   :widths: 8 22 30 40

   * - Kind
     - Name
     - Record fields from
     - ``epoch``
   * - 1
     - ``AUDIT_ACCEPT``
     - The forwarded order as it leaves on ``m_ord``
     - The order's ``epoch`` field
   * - 2
     - ``AUDIT_REJECT``
     - The reject as it leaves on ``m_rsp``
     - The reject's ``epoch`` field
   * - 3
     - ``AUDIT_GATE_CANCEL``
     - The gate cancel as it leaves on ``m_ord``
     - The cancel's ``epoch`` field
   * - 4
     - ``AUDIT_EXEC_FLAGGED``
     - The execution report as received, a missing beat of a short report read as zero
     - The epoch of a record completing in cycle L
   * - 5
     - ``AUDIT_COMMIT``
     - None, only ``timestamp``, ``epoch``, ``audit_sequence``, ``slot`` and ``kind`` are set
     - The epoch that the commit starts, which governs records completing at Tc+8 or later

The anomaly flags of a report are these bits. More than one can be set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Anomaly
   * - 0
     - Malformed
   * - 1
     - Unknown (a report other than a fill that matches no order)
   * - 2
     - Late fill
   * - 3
     - Overfill
   * - 4
     - Unattributed fill
   * - 5
     - Unexpected
   * - 6
     - The fill found no free account-instrument entry

Record framing
--------------

Each order, execution and reference stream has its own framer. A beat is
accepted when ``tvalid`` and ``tready`` are both high. Let T be the cycle in
which the last beat of a record (the beat with ``tlast``, or the sixth beat of
a record that is too long) is accepted.

The framer holds ``tready`` low on a beat that would complete a record fewer
than 6 cycles after the stream's previous completion. The last beat of the
discarded tail of a record that was too long counts as a completion for this
rule. After a record that ends short, it also holds ``tready`` low until 6
cycles have passed since that record's first beat. Well-formed back-to-back
records never meet either hold.

A readback or an instrument command that waits for the pipeline can also hold
the order and execution streams, because a client that pauses before the last
beat of a record would otherwise keep the command waiting. When a readback has
waited 32 cycles after its ``READ_CMD`` write was accepted without taking its
slot, or an instrument command has waited 32 cycles after its ``INSTR_CMD``
write without taking its port to the instrument table, every order and
execution framer holds ``tready`` low on a beat that would complete a record.
The command then takes its slot or port within a few cycles, and the hold ends
as soon as it has. A record that has already completed is never delayed by
this hold. A beat is held for this reason only while a readback or instrument
command is in flight whose command write was accepted at least 32 cycles
earlier. Clients that send their records without a pause before the last
beat meet this hold only after the gate has held a last beat back for one of
the other reasons in `Flow control`_.

Reference records are checked for length, ``tkeep`` and type only, and a
reference record that completes is subject to the same spacing rule.

The framer checks every order and execution record. The first failing check, in this order, gives
the reject reason:

.. list-table::
   :header-rows: 1

   * - Check
     - Reason
   * - ``tlast`` not on beat 6 (on beat 2 for reference records)
     - ``MALFORMED_LENGTH`` (1)
   * - ``tkeep`` not all ones on some beat
     - ``MALFORMED_KEEP`` (2)
   * - Type not valid for the stream
     - ``UNKNOWN_TYPE`` (3)
   * - ``session`` differs from the stream's session number
     - ``WRONG_SESSION`` (4)
   * - ``seq_num`` differs from the expected sequence number
     - ``SEQUENCE`` (5)
   * - New or replace with a side other than 0 or 1, ``tif`` above 3 or quantity 0
     - ``BAD_FIELD`` (6)

A record without ``tlast`` by its sixth beat is declared malformed at the sixth
beat, which is its T, and the framer then accepts and discards beats up to and
including ``tlast`` without another decision. A reference record without
``tlast`` on its second beat is declared malformed there, and its tail is
discarded in the same way. The beats of a discarded tail are never held. The
missing beats of a short record read as zero in its reject.

Each order and execution stream expects sequence number 1 after reset. The
expected number advances by one only when a record passes the length,
``tkeep``, type and session checks and carries the expected number. A record that fails the sequence check leaves it unchanged.

A malformed order record yields exactly one reject. A malformed execution
report is flagged as an anomaly and changes nothing else. A malformed reference
record is dropped and counted.

The slot rule and latency
-------------------------

A record of session *s* completing at T enters the shared pipeline in its
slot, the first cycle S at or after T+1 with S mod ``NUM_SESSIONS`` = *s*. An
order and an execution report of the same session can share a slot. All shared
state changes at the ledger stage L = S+10.

Records take effect in slot order. Within a slot the execution report takes
effect before the order. This serialization order defines every outcome in this
document: an order sees exactly the execution reports and orders of earlier
slots and the execution report of its own slot.

The decision for an order record presents its first beat on ``m_ord`` (an
accept) or ``m_rsp`` (a reject) at cycle T+20, and the six beats follow back to
back while the sink is ready. This holds for every record, whatever the
traffic, commits and kills, as long as the session's sink was ready since the
decision became due.

Decisions
---------

The decision is the lowest nonzero reason code among all failing checks, and
an order with no failing check is accepted. A forwarded order is the input
record with ``handle``, ``generation`` and ``epoch`` filled in and
``reason`` and ``flags`` zero. A reject is the input record with ``msg_type``
set to 0x80 or'ed with the original type (0x80 alone when the type was not
valid), ``reason`` and ``epoch`` set, and ``handle`` and ``generation`` of the
matched order for a cancel or replace that passes framing (zero otherwise). The
matched order is the live order of the session with the record's COID.

Reason codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Code
     - Name
     - Applies to and fails when
   * - 1-6
     - framing
     - See `Record framing`_
   * - 7
     - ``UNKNOWN_ACCOUNT``
     - All types. ``account`` is at least ``NUM_ACCOUNTS``, or its limits entry in the record's epoch is not enabled
   * - 8
     - ``SESSION_MSG_RATE``
     - All types. The session's message bucket has no token (see `Rate buckets`_)
   * - 9
     - ``ACCOUNT_MSG_RATE``
     - All types. The account's message bucket has no token
   * - 10
     - ``KILLED``
     - New and replace. A kill of every session, of the record's session or of its account governs the record (see `Kill switch and mass cancel`_)
   * - 11
     - ``UNKNOWN_INSTRUMENT``
     - New and replace. The instrument ID is not in the instrument table
   * - 12
     - ``DUPLICATE_COID``
     - New. The COID belongs to a live order of the session
   * - 13
     - ``UNKNOWN_ORDER``
     - Cancel and replace. No live order of the session has the COID
   * - 14
     - ``ORDER_MISMATCH``
     - Cancel and replace. Account, instrument or side differ from the live order
   * - 15
     - ``CANCEL_PENDING``
     - Cancel and replace. A cancel of the order awaits the venue's answer
   * - 16
     - ``REPLACE_PENDING``
     - Replace. A replace of the order awaits the venue's answer
   * - 17
     - ``QTY_BELOW_FILLED``
     - Replace. The new quantity does not exceed the cumulative filled quantity
   * - 18
     - ``RESTRICTED``
     - New and replace. The instrument's restricted flag is set
   * - 19
     - ``HALTED``
     - New and replace. The instrument's halted flag is set
   * - 20
     - ``MAX_QUANTITY``
     - New and replace. ``quantity`` exceeds the instrument's maximum
   * - 21
     - ``TICK_SIZE``
     - New and replace. The price is not a multiple of the tick
   * - 22
     - ``NO_REFERENCE``
     - New and replace. The instrument needs a reference price and has none
   * - 23
     - ``STALE_REFERENCE``
     - New and replace. The instrument needs a reference price and its price is older than the maximum age
   * - 24
     - ``PRICE_COLLAR``
     - New and replace. The price is outside the collar around the reference price
   * - 25
     - ``MAX_NOTIONAL``
     - New and replace. \|price\| times quantity exceeds the instrument's maximum order notional
   * - 26
     - ``SESSION_ORDER_RATE``
     - New and replace. The session's order bucket has no token
   * - 27
     - ``ACCOUNT_ORDER_RATE``
     - New and replace. The account's order bucket has no token
   * - 28-34
     - exposure
     - New and raising replace. See `Exposure limits`_
   * - 35
     - ``CAPACITY_ORDERS``
     - New. No free handle
   * - 36
     - ``CAPACITY_COID``
     - New. The COID table could not take the order's COID
   * - 37
     - ``CAPACITY_POSITIONS``
     - New and replace. The order needs a new account-instrument entry and none is free for orders

A cancel is judged only by framing, ``UNKNOWN_ACCOUNT``, the message buckets
(codes 8 and 9) and the order-matching and pending rules (codes 13 to 15). It
skips every static and exposure check, so a halt, a tightened quantity limit or
a stale reference price never traps an open order.

Orders and their reservations
-----------------------------

The gate keeps, for every live order, its quantity *q*, price *p*,
cumulative filled quantity *c*, a pending replace (*q'*, *p'*) if one awaits
the venue, and whether a cancel awaits the venue. Leaves are *q* - *c*.

The reserved notional R and reserved quantity Q of a live order are

* R = max(\|p\| (q - c), \|p'\| max(q' - c, 0)) while a replace is pending, and \|p\| (q - c) otherwise,
* Q = max(q - c, max(q' - c, 0)) while a replace is pending, and q - c otherwise,

with negative leaves counted as zero. A terminal order has R = Q = 0. Every
event that changes an order's state changes its account's open notional on the
order's side by exactly the change in R, and its account-instrument entry's
open quantity on that side by exactly the change in Q. This single rule covers
fills during a pending replace, the race between a fill and a replace answer,
and the release of whatever remains at the terminal transition. `Range of the
sums`_ gives the range of these and every other ledger sum.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Effect on the order
   * - New accepted
     - Live with *q*, *p*, *c* = 0. A handle and generation are assigned.
   * - Replace accepted
     - Replace pending with (*q'*, *p'*) = the record's quantity and price
   * - Cancel accepted
     - Cancel pending. No ledger changes until the venue answers.
   * - ``EXEC_ACK``
     - None
   * - Fill of *f* at *x*
     - *c* += *f*. The whole *f* reaches the position. If *f* exceeded the leaves the fill is an overfill and is flagged.
   * - ``EXEC_CANCELLED``, ``EXEC_REJECTED``
     - Terminal
   * - ``EXEC_REPLACED``
     - (*q*, *p*) := (*q'*, *p'*), replace no longer pending
   * - ``EXEC_REPLACE_REJECTED``
     - Replace no longer pending, the old terms stand
   * - ``EXEC_CANCEL_REJECTED``
     - Cancel no longer pending

An order becomes terminal on ``EXEC_CANCELLED`` or ``EXEC_REJECTED``, or when
its leaves are zero and no replace or cancel is pending. At that moment its
handle is freed and its COID leaves the COID table.

A cancel is accepted while a replace is pending. A replace is rejected while a
cancel or another replace is pending.

Handles
~~~~~~~

Handles are allocated in ascending order from 0 after reset until every handle
has been used once. After that a new order takes the handle that was freed
longest ago. A handle freed at the ledger stage of cycle t can be taken by a
new order whose ledger stage is at t+3 or later. The cumulative filled quantity
of an order saturates at 2^32 - 1. The generation of a handle starts at 0 and increments (modulo 256)
each time the handle is allocated again.

Execution reports
~~~~~~~~~~~~~~~~~

A report matches an order when its ``handle`` names an order whose generation,
COID, account, instrument, session and side equal the report's, and whose new
order reached the ledger stage before the report's slot (the order's L is S-1
of the report or earlier). A fill whose side differs from its order's is
therefore an unattributed fill, and any other report with a differing side is
unknown. A report whose handle has been given to a new order by the time the
report reaches the ledger stage matches nothing. A report therefore matches
nothing when it names a new order whose slot is the report's own or up to 10
cycles before it. The gate reads the order in the report's slot, and a venue
learns the handle only from the forwarded order at T+20, after that order's L,
so a venue's report always comes late enough.

``EXEC_REPLACED``, ``EXEC_REPLACE_REJECTED`` and ``EXEC_CANCEL_REJECTED`` take
effect only when the request they answer took its slot at least 8 cycles before
the report's slot, and are flagged as unexpected otherwise (a venue cannot
answer that fast). A report is applied at L whatever it says, and the following
are flagged as anomalies (counted, and they raise the anomaly interrupt):

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Effect
   * - Overfill
     - The whole fill reaches the position and the leaves become zero. The order becomes terminal unless a replace or cancel awaits the venue's answer, as for any fill.
   * - Late fill (matches a terminal order)
     - The fill reaches the position and net notional. Nothing is released.
   * - Unattributed fill (matches no order)
     - The fill reaches the position and net notional of the account and instrument named in the report (using its ``side``). No order or reservation changes. A fill that names an account at or above ``NUM_ACCOUNTS`` changes only its pair's entry.
   * - Unknown (any other type matching no order)
     - No change
   * - Unexpected (a type the order's state does not expect, for example ``EXEC_REPLACED`` with no replace pending, or any non-fill report for a terminal order)
     - No change
   * - Malformed
     - No change

Exposure
--------

For every account the gate keeps its open buy notional AB and open sell
notional AS (the sums of R over its live buy and sell orders), its net notional
NET (the signed sum of \|x\| *f* over its fills, positive for buys) and its
gross position G (the sum over its account-instrument entries of the absolute
value of each entry's net notional as kept, an entry at an end counting with
that end, while G itself is not at its end). For every account-instrument pair with an entry, the gate
keeps the position P (signed sum of fill quantities, positive for buys), the
open buy quantity OB and open sell quantity OS (sums of Q) and the entry's net
notional.

An entry is allocated by the first accepted order or the first fill of its
pair. It is freed when an execution report leaves P, OB and OS all zero. At that moment its net
notional leaves G and restarts from zero when the pair is allocated again,
while NET keeps its value. A fill that finds the table full (anomaly bit 6)
still adds its signed notional to NET, but no entry takes it, so G does not
change. Orders cannot take the last 64 free entries, so a fill finds one unless
fills alone have taken them. An order that needs a new entry is therefore
accepted while at most ``NUM_HANDLES`` - 65 entries are in use, so the first
``CAPACITY_POSITIONS`` reject comes with 65,472 pairs open in the large build
and 8,128 in the small one. The entries are kept in a hash table, so a set of
pairs chosen against its hash can meet the reject earlier (see `Hash tables`_).

Range of the sums
~~~~~~~~~~~~~~~~~

The sums that fills feed saturate at the ends of their range instead of
wrapping.

.. list-table::
   :header-rows: 1

   * - Sum
     - Ends
   * - NET of an account, net notional of an entry
     - -2^103 and 2^103 - 1
   * - P of an entry
     - -2^63 and 2^63 - 1
   * - G of an account
     - 2^104 - 1 (G is unsigned)

A change that would carry one of these sums to or past an end leaves it at that
end. A sum at an end stands for an unknown amount beyond it, so it keeps that
value whatever later reports and frees bring. NET and G keep it until reset. P
and the net notional of an entry keep it until the entry is freed and
allocated again, which restarts both from zero. An entry whose P is at an end
is never freed, because its P is not zero.

AB and AS stay below 2^103 + 2^96, because every accepted order passes the
net limit of its side while NET is not at an end and the limits are 96 bits
wide. OB and
OS stay below 2^48, because at most 2^16 orders are live and each holds less
than 2^32. These sums are therefore exact, and no comparison in this document
wraps.

Exposure limits
~~~~~~~~~~~~~~~

For a new order or a replace, N is the increase of the order's R and D the
increase of its Q if it is accepted (zero when the replace lowers them). A
buy is risk-reducing when P + OB + D is at most 0, and a sell when P - OS - D
is at least 0.

.. list-table::
   :header-rows: 1
   :widths: 8 25 45 22

   * - Code
     - Name
     - Fails when
     - Skipped when
   * - 28
     - ``OPEN_BUY_LIMIT``
     - Buy and AB + N > ``open_buy``
     - risk-reducing
   * - 29
     - ``OPEN_SELL_LIMIT``
     - Sell and AS + N > ``open_sell``
     - risk-reducing
   * - 30
     - ``NET_LONG_LIMIT``
     - Buy and NET + AB + N > ``net_long``
     - never
   * - 31
     - ``NET_SHORT_LIMIT``
     - Sell and AS + N - NET > ``net_short``
     - never
   * - 32
     - ``GROSS_LIMIT``
     - G + AB + AS + N > ``gross``
     - risk-reducing
   * - 33
     - ``POSITION_LONG_LIMIT``
     - Buy and P + OB + D > ``max_long`` of the instrument
     - risk-reducing
   * - 34
     - ``POSITION_SHORT_LIMIT``
     - Sell and OS + D - P > ``max_short`` of the instrument
     - risk-reducing

A sum at an end of its range (see `Range of the sums`_) fails the limits that
depend on it:

* While NET of the account is at either end, every new order or replace that
  the net limits check fails, a buy with ``NET_LONG_LIMIT`` and a sell with
  ``NET_SHORT_LIMIT``.
* While P of the pair is at either end, no order of the pair is risk-reducing,
  and every new order or replace that the position limits check fails, a buy
  with ``POSITION_LONG_LIMIT`` and a sell with ``POSITION_SHORT_LIMIT``.
* G at its end fails ``GROSS_LIMIT`` wherever that limit is checked, because
  every limit is below the end.

The lowest failing reason code still decides. A replace with N = 0 and D = 0
and every cancel pass all exposure limits, also while a sum is at an end. The
net limits are never skipped, because an order that reduces one instrument's
position can still move the account's net further from zero. A limit lowered
below the current exposure therefore blocks risk-increasing orders while
cancels and risk-reducing orders keep flowing.

Static checks
~~~~~~~~~~~~~

Static checks apply to new orders and replaces, on the record's price and
quantity, with the instrument's limits of the record's epoch.

* The tick is ``tick_odd`` times 2 to the power ``tick_shift``. When
  ``tick_odd`` is not zero, a price passes when the low ``tick_shift`` bits of
  \|price\| are zero and the low 64 bits of (\|price\| >> ``tick_shift``) times
  ``tick_inverse`` do not exceed ``tick_bound``.
* Only an instrument with ``NEEDS_REFERENCE`` is checked for ``NO_REFERENCE``
  and ``STALE_REFERENCE``. It fails the first when it has no reference price,
  and the second when ``ptp_time`` minus the ``ptp_time`` of the price's last
  update exceeds the global ``max_reference_age`` (in nanoseconds, 0 never
  stale).
* The collar uses any reference price that is present, whether or not the
  instrument has ``NEEDS_REFERENCE``. With a reference price r and
  ``collar_bps`` not zero, the price fails ``PRICE_COLLAR`` when
  \|price - r\| times 10,000 exceeds ``collar_bps`` times \|r\|. With r = 0
  every nonzero price fails.
* The order notional \|price\| times quantity is exact in 96 bits.

Rate buckets
------------

Four token buckets limit how fast a client can send. Every session has a
message bucket and an order bucket, and so has every account. A message token
is taken by every order record, an order token only by an accepted new order
or replace. A record that finds no whole token in a bucket it must draw from
is rejected with that bucket's reason.

.. list-table::
   :header-rows: 1

   * - Bucket
     - ``refill`` in
     - ``burst`` in
     - Checked for
     - Reason
   * - Session message
     - session entry, bits 15:0
     - session entry, bits 31:16
     - new, cancel and replace
     - ``SESSION_MSG_RATE`` (8)
   * - Account message
     - global entry, bits 47:32
     - global entry, bits 63:48
     - new, cancel and replace
     - ``ACCOUNT_MSG_RATE`` (9)
   * - Session order
     - session entry, bits 47:32
     - session entry, bits 63:48
     - new and replace
     - ``SESSION_ORDER_RATE`` (26)
   * - Account order
     - global entry, bits 79:64
     - global entry, bits 95:80
     - new and replace
     - ``ACCOUNT_ORDER_RATE`` (27)

The session buckets of session *s* take their setting from session entry *s*.
Every account uses the same setting, from the global entry, and keeps its own
buckets. Settings are read from the limit tables in the record's epoch like
every other limit, so a commit changes them exactly at its boundary.

Which records use the buckets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An order record uses the buckets when it passes framing (codes 1 to 6) and is
not a gate cancel. It uses the two buckets of its session and, when
``account`` is below ``NUM_ACCOUNTS``, the two buckets of its account. It uses
them whatever its type and whatever its decision. Execution reports, gate
cancels and records rejected by framing do not use a bucket and fail no rate
check.

Records use the buckets in serialization order (see `The slot rule and
latency`_). A record therefore sees the tokens as they stand after every
record of an earlier slot, including whether each of those was accepted. This
also holds for orders of one account that arrive in consecutive slots from
different sessions.

Token arithmetic
~~~~~~~~~~~~~~~~

A bucket holds a level in units of 1/65,536 of a token. Its setting is the pair
(``refill``, ``burst``), both unsigned 16-bit. A bucket is full at a level of
``burst`` times 65,536, and it refills by ``refill`` units every tick. The
tick of cycle *c* is *c* divided by 256, rounded down, with *c* counted from
cycle 0. A refill of 1 is therefore about 23.3 tokens per second, and the
largest, 65,535, is just under one token per 256 cycles.

Every bucket remembers its level, the tick of its last use and the setting of
its last use. A record in slot S that uses a bucket with setting (*r*, *b*)
from its epoch does the following, in this order:

#. If (*r*, *b*) differs from the remembered setting, the level becomes
   *b* times 65,536. Otherwise the level becomes the smaller of *b* times
   65,536 and the level plus *r* times (tick of S minus the remembered tick).
#. The bucket remembers the tick of S and (*r*, *b*).
#. The check passes when *b* is 0 or the level is at least 65,536. Only new
   orders and replaces are checked against the order buckets, but a cancel
   still takes steps 1 and 2 in them.
#. When *b* is not 0 the level drops by 65,536 if the record takes a token.
   A message token is taken when the message check passes. An order token is
   taken when the record is an accepted new order or replace.

Every quantity in these steps is exact. The refill follows step 1 for any idle
time, however long, so a bucket idle for longer than it takes to fill comes
back full and never beyond full.

Note that a record rejected for any reason except framing still takes the
message tokens that it finds, including a record rejected by the other message
bucket. A cancel takes no order token, and an order rejected for any reason
takes none.

After reset and on a change of setting
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``burst`` of 0 disables a bucket: it passes every record and is never
charged. After reset every bucket has level 0, remembered tick 0 and the
remembered setting (0, 0), and every limit entry is zero. Every bucket is
therefore disabled and passes all traffic until you commit a nonzero
``burst``.

The first record judged with a new setting finds the bucket full at the new
``burst`` (step 1). Because the setting is compared by value, a commit that
leaves a bucket's setting unchanged leaves its level alone. A ``refill`` of 0
with a nonzero ``burst`` gives a fixed allowance that only a change of setting
restores.

Near a commit boundary, records of one account from different sessions can
reach its buckets in slot order with their epochs out of order, because a
session whose slot comes later can hold a record that completed earlier. Each
such change of setting refills the bucket as step 1 says.

Epochs and reconfiguration
--------------------------

Every limit table (account, instrument, session and global) keeps two versions
of each entry, each tagged with the epoch from which it applies. The epoch
counter is 64 bits wide internally and starts at 0 after reset. Records carry
the low 32 bits in their ``epoch`` field. Because tags are compared at full
width, version selection is correct across the wrap of the 32-bit field and for
an entry left untouched for any number of commits.

You stage an entry by writing ``STAGE_TABLE``, ``STAGE_INDEX`` and the 16 words
of ``STAGE_DATA`` (word 0 holds bits 31:0 of the entry) and then writing 1 to
``STAGE_CMD``. The entry goes into the version that the current epoch does not
use and applies from the next commit. Staging an entry twice before a commit
replaces the staged version. Writing 2 to ``STAGE_CMD`` reads back into
``STAGE_DATA`` the version that a record of the current epoch would use.

A write to ``COMMIT`` whose data handshake completes in cycle Tc increments the
epoch for every record that completes at T >= Tc+8. Each order is judged by
exactly one epoch, the one stamped at its completion, for every table. Traffic
never waits for a commit, and the audit stream never delays one. A commit
write is refused only while 16 commit records wait (see `Audit stream`_).

A staging write that has not yet written its table when a commit is written in
cycle Tc, or that is started from Tc to Tc+39, waits (``STAGE_STATUS`` busy)
until cycle Tc+40, the end of the 32 cycles after that commit's boundary. It
then goes into the version for the epoch after that commit. The wait covers
the cycles between the commit and its boundary too, because a write made there
would land in the version that the new epoch is about to use, and records in
flight may still read the version it would overwrite.

An instrument entry is refused at staging (error 2) when ``tick_odd`` is not
zero and any of these fails: ``tick_odd`` is odd, ``tick_odd`` times
``tick_inverse`` is 1 modulo 2^64, ``tick_bound`` times ``tick_odd`` is at most
2^64 - 1, and (``tick_bound`` + 1) times ``tick_odd`` exceeds 2^64 - 1.

Limit entries
~~~~~~~~~~~~~

Each entry is 512 bits. Bits not listed are reserved and must be written as 0.

.. list-table::
   :header-rows: 1

   * - Table
     - Bits
     - Field
   * - account
     - 95:0
     - ``open_buy`` (notional)
   * - account
     - 191:96
     - ``open_sell``
   * - account
     - 287:192
     - ``net_long``
   * - account
     - 383:288
     - ``net_short``
   * - account
     - 479:384
     - ``gross``
   * - account
     - 480
     - ``ENABLED``
   * - instrument
     - 63:0
     - ``tick_inverse``
   * - instrument
     - 127:64
     - ``tick_bound``
   * - instrument
     - 159:128
     - ``max_quantity``
   * - instrument
     - 255:160
     - ``max_notional``
   * - instrument
     - 319:256
     - ``max_long`` (quantity)
   * - instrument
     - 383:320
     - ``max_short`` (quantity)
   * - instrument
     - 399:384
     - ``collar_bps``
   * - instrument
     - 405:400
     - ``tick_shift``
   * - instrument
     - 406
     - ``RESTRICTED``
   * - instrument
     - 407
     - ``HALTED``
   * - instrument
     - 408
     - ``NEEDS_REFERENCE``
   * - instrument
     - 511:448
     - ``tick_odd``
   * - session
     - 63:0
     - Session rate settings, see `Rate buckets`_
   * - global
     - 31:0
     - ``max_reference_age`` in nanoseconds
   * - global
     - 95:32
     - Account rate settings, see `Rate buckets`_

Instruments
-----------

Software maps each instrument ID to an index below ``NUM_INSTRUMENTS`` of its
choice. Write ``INSTR_ID`` and ``INSTR_INDEX`` and then ``INSTR_CMD`` (1 insert,
2 delete, 3 find). ``INSTR_STATUS`` reads busy until the command ends and then
its result. A command ends no later than 128 cycles after its ``INSTR_CMD``
write is accepted, whatever the clients, the venue and a kill sweep do. The
results are success, duplicate (insert of a present ID), full (the table could
not take it), not found, or bad index. An insert whose index is not below
``NUM_INSTRUMENTS`` ends with bad index, whether or not the ID is present.

An instrument insert or delete meets orders in flight. An order whose slot
comes before the command takes effect sees the old table, an order whose slot
comes after sees the new one, and an order whose slot falls in between may see
either. The command takes effect after the cycle of its ``INSTR_CMD`` write and
no later than the first cycle in which ``INSTR_STATUS`` reads not busy. An
order that names an instrument which the table already holds always finds it,
also while the table moves that instrument between its places (see `Hash
tables`_).

Hash tables
-----------

The gate keeps instruments, COIDs and account-instrument entries in three hash
tables of the same shape. Each table has two ways of *R* rows, every row holds
up to four entries, and a stash holds four more. An entry sits in row
*h*\ :sub:`0` mod *R* of way 0, in row *h*\ :sub:`1` mod *R* of way 1 or in
the stash. Entries move between these places in the background, but a key that
the table holds is always found. You need the hashes only to choose keys that
share rows, for example to reach the capacity cases below.

.. list-table::
   :header-rows: 1
   :widths: 25 45 15 15

   * - Table
     - Key
     - *R*, large build
     - *R*, small build
   * - Instruments
     - instrument ID
     - 8,192
     - 1,024
   * - COIDs
     - session number times 2^64, plus ``coid``
     - 16,384
     - 2,048
   * - Account-instrument entries
     - ``account`` times 2^32, plus the instrument ID
     - 16,384
     - 2,048

*R* is ``NUM_INSTRUMENTS``/4 for instruments and ``NUM_HANDLES``/4 for the
other two tables. The session number of a COID key is the session of the
stream that carried the record.

Hash functions
~~~~~~~~~~~~~~

The key is zero-extended to 96 bits and split into the 32-bit words
*w*\ :sub:`0` (bits 31:0), *w*\ :sub:`1` (bits 63:32) and *w*\ :sub:`2`
(bits 95:64). All operations are on 32-bit unsigned words: ``^`` is XOR, ``&``
AND, ``~`` NOT, ``<<`` and ``>>`` are logical shifts and ``rotl(x, n)`` rotates
left by *n* bits. Two helpers are used:

.. code-block:: text

   spread(x, a, b, c):    x = x ^ (x << a);  x = x ^ (x >> b);  return x ^ (x << c)
   round(x, l, h, a, b):  x = x ^ (~rotl(x, l) & rotl(x, h))
                          x = x ^ (x << a);  return x ^ (x >> b)

   m0 = spread(w0 ^ 0x9E3779B9, 13, 17, 5)
        ^ rotl(spread(w1 ^ 0x7F4A7C15, 7, 9, 8), 11)
        ^ rotl(spread(w2 ^ 0x94D049BB, 5, 13, 11), 22)
   h0 = round(round(round(m0, 1, 2, 13, 17), 5, 9, 5, 16), 3, 14, 7, 11)

   m1 = rotl(spread(w0 ^ 0x85EBCA6B, 7, 9, 8), 16)
        ^ rotl(spread(w1 ^ 0xC2B2AE35, 5, 13, 11), 3)
        ^ rotl(spread(w2 ^ 0x27D4EB2F, 13, 17, 5), 27)
   h1 = round(round(round(m1, 2, 7, 7, 9), 1, 11, 8, 13), 4, 13, 5, 16)

The row of a way is the low log2 *R* bits of its hash. You can check an
implementation against these values:

.. list-table::
   :header-rows: 1

   * - Key
     - *h*\ :sub:`0`
     - *h*\ :sub:`1`
   * - Instrument ID 1
     - 0x0F66CE68
     - 0x3D5CA4A6
   * - Instrument ID 0x12345678
     - 0x51AEFBEA
     - 0xEAB683AC
   * - COID 7 of session 2
     - 0xA36E3BB0
     - 0x1C7E91F5
   * - Account 3, instrument ID 1,000
     - 0xAFC5BBE9
     - 0xBF27CDEC

Capacity
~~~~~~~~

Two keys share a row when they have the same *h*\ :sub:`0` row or the same
*h*\ :sub:`1` row. A key finds no room only when both of its rows hold four
entries and the stash is full, which needs at least eight other keys in the
table that share a row with it. Keys that share no rows, for example
consecutive IDs, therefore fill a table to its capacity without a refusal.

An instrument insert reports full only when at least eight instruments in the
table share a row with its ID.

A new order is refused with ``CAPACITY_COID`` only in one of these cases:

* At least eight other COIDs in the table share a row with its key. The table
  holds the COID of every live order from the ledger stage of its new order,
  and the COID of an order that became terminal until three cycles after that
  ledger stage.
* Removals are waiting. Every position of a bucket (way 0 or 1, position 0 to
  3) is one RAM across all rows, which takes one write per cycle. When the COID
  of an order that becomes terminal must be removed from a RAM that a new
  entry is written to in the same cycle, the removal waits, and while four or
  more removals wait the gate can place new COIDs in the stash instead. A new
  order can then be refused when the stash is full, and an order whose COID is
  still held by a terminal order even when the stash has room. This case needs
  at least four orders of any session to have become terminal in the 256
  cycles before the order's ledger stage.

A new order or a replace that needs a new account-instrument entry is refused
with ``CAPACITY_POSITIONS`` only in one of these cases:

* The count rule of `Exposure`_ says so.
* At least eight other entries in use share a row with its pair.
* Removals are waiting. As in the COID table, the removal of a freed entry
  waits when a new entry is written to its RAM in the same cycle, and while
  five or more removals wait the gate can place new entries in the stash
  instead. The order can then be refused when the stash is full. This case
  needs at least five entries to have been freed, before the order's ledger
  stage, since the last run of 16 cycles in which no ledger stage freed or
  allocated an entry. With one session the table frees at most one entry in
  six cycles, and this case does not occur.

A fill that needs a new entry finds the table full only in one of these cases:

* Every one of the ``NUM_HANDLES`` entries is in use, which only fills can
  bring about because orders leave the last 64 to them.
* At least eight other entries in use share a row with its pair.
* Removals are waiting, under the same condition as for an order.

An entry counts as in use from the ledger stage that allocates it until three
cycles after the ledger stage that frees it, and the execution report of the
same slot comes first. A fill that finds the table full changes no
account-instrument entry and carries anomaly bit 6 (see `Audit record`_).

Reference prices
----------------

A reference price record completing at T_ref is stamped with ``ptp_time`` of
cycle T_ref+1. A record that is not dropped (see ``REF_DROP_COUNT``) is an
update, and it is written into the reference table in a cycle W in which no
order reads the table. The update waits from cycle T_ref+1 up to and including
cycle W. Each of the *k* other updates that wait in cycle T_ref delays it by up
to 9 cycles, so T_ref+1 < W <= T_ref+10+9\ *k*. An order completing at
T <= T_ref-5 sees the old price and an order completing at
T >= T_ref+7+9\ *k* sees the new one. An order in between may see either.
Under the s_ref hold rule, ``s_ref_tready`` is low after initialization in
every cycle in which two updates wait, and in no other cycle except under the
holds of `Record framing`_. A third update therefore never waits. The age check
compares ``ptp_time`` of the order's cycle S+4 with the stamp, modulo 2^64, so
a backward step of ``ptp_time`` makes a price stale.

Kill switch and mass cancel
---------------------------

A kill stops new risk on a target and cancels the target's open orders at the
venue. The target is every session (``KILL_GLOBAL``), one session
(``KILL_SESSION``) or one account (``KILL_CMD`` with ``KILL_ACCOUNT``). A kill
stays in force until you release it.

Boundary
~~~~~~~~

A kill or a release whose register write completes in cycle Tk governs every
record that completes at T >= Tk+8, the same rule as a commit, and Tk+8 is
called its boundary. A kill and a commit written in the same cycle share the
boundary, so a record is judged by both or by neither.

Cancel on disconnect is a session kill made by the gate. When bit 0 of the
session's ``SESSION_CONTROL`` is set, the first cycle in which ``link_up[s]``
is sampled low after having been high is the kill's Tk. Bit *s* of
``KILL_SESSION`` reads 1 from Tk+1 and you release the session by clearing it.
A falling ``link_up`` of a session whose ``KILL_SESSION`` bit is already set
does nothing, and rising ``link_up`` releases nothing. A global kill does not
count here, so under a global kill a falling ``link_up`` still kills its
session.

Decisions under a kill
~~~~~~~~~~~~~~~~~~~~~~

A new order or a replace that completes at or after the boundary of a kill in
force is rejected with ``KILLED`` when the kill is global, names the record's
session, or names the record's account. A lower reason code wins as usual. A
cancel is decided as usual, so you can still cancel your own orders. A replace
that completed before the boundary is decided as usual, and if it is accepted
its order is still live at the boundary and receives a gate cancel.

Gate cancels
~~~~~~~~~~~~

For every kill, the gate sends one gate cancel on ``m_ord`` of the order's
session for every order of the target that is live at the boundary, that is,
live after every record that completes before the boundary has taken effect.
No other order receives one. The gate finds these orders by sweeping an
ownership summary of every handle. The sweep starts at Tk+23, once every order
accepted before the boundary has been written, and reads 512 handles a cycle,
so it reads the large build's 65,536 handles in 128 cycles and the small
build's 8,192 in 16 cycles. Each session moves through the blocks of 512
handles on its own. Its matches in a block enter its match buffer one a cycle,
so every further match of the session in one block delays that session's sweep
by a cycle, and a full match buffer delays it for the cycles it stays full.
The summary also tracks whether each order has a cancel pending, and the sweep
passes over an order that has one when it reads the order's block, because its
gate cancel would be dropped at L. `Sweep reads`_ gives the cycle of each read
and the records that it sees. Such orders cost the sweep no slot and no
time. The sessions share the summary's read port. Sessions at the same block share
each read and sessions at different blocks take turns, so one session's matches
can slow another session's sweep but never stop it.

Each gate cancel then travels down the pipeline in a slot of its session in
which no order record is present and is checked at L against the order's state
after every earlier record, like a client cancel, but by handle and generation.
It is sent only when the order is still live, still has the generation that
the sweep saw and has no cancel pending. An accepted gate cancel sets cancel
pending exactly as an accepted client cancel does, so the venue's answer and
any later fill or reject are handled as for a client cancel. Otherwise it is
dropped without any output. It follows that:

* an order that goes terminal after the boundary, or whose handle is given to
  a new order, may or may not receive a gate cancel, depending on whether its
  gate cancel reached L first,
* an order that has a cancel pending (a client cancel or a gate cancel of an
  earlier kill) when the sweep reads its block, or when its gate cancel reaches
  L, receives none from the sweep, and if the venue refuses that cancel under
  the kill, it receives a gate cancel after the refused cancel (see below),
* two kills whose targets overlap never cancel an order twice,
* a client cancel of an order after its gate cancel is rejected with
  ``CANCEL_PENDING``.

A gate cancel is an order record with these fields, taken from the order's
state. Every other field is zero.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``msg_type``
     - 0x02
   * - ``session``, ``side``, ``coid``, ``account``, ``instrument``
     - Those of the order
   * - ``price``, ``quantity``
     - The order's current signed price and quantity (a pending replace is not applied)
   * - ``handle``, ``generation``
     - The order's handle and generation
   * - ``flags``
     - 0x01

Gate cancels after a refused cancel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An order that has a cancel pending when the sweep reads it or when its gate
cancel reaches L receives none, and if the venue then refuses that cancel, the
order would stay open under the kill. The gate therefore sends one further gate cancel for the order
when all of the following hold for an ``EXEC_CANCEL_REJECTED`` or
``EXEC_REPLACE_REJECTED`` report that reaches L:

* the report takes effect, that is, it is not flagged,
* the order is live after the report and has no cancel pending,
* a kill that covers the order (global, the order's session or the order's
  account) governs the report under the boundary rule, that is, the report
  completes at T >= Tk+8 of that kill and before the boundary of a release of
  that target.

This gate cancel has the form given above and travels like a sweep's. It takes
a slot of the order's session in which no order record is present, is checked
at L by handle and generation, is dropped there without output when the order
is no longer live, has a new generation or has a cancel pending, and is
audited when it is accepted. It does not belong to any kill's sweep, so it is
not counted among a kill's gate cancels for the bound in `Order and timing`_.
It holds ``s_ord`` of its session as `Waiting bits and the hold of s_ord`_
states.

The venue can refuse a gate cancel itself, and it can refuse the cancels of one
order again and again. Each refusal that meets the conditions above is answered
with exactly one gate cancel, and the gate never sends one on its own, so the
gate cancels after refused cancels of a session never outnumber the refusing
reports that its ``s_exe`` carried. An exchange with a venue that keeps refusing
lasts as long as the venue refuses and ends with the first answer that is not
a refusal (a venue cancel, a fill of the leaves or a venue reject), or with a
release of the kill. Such an exchange cannot stop a sweep: while a sweep match
of the session waits in its match buffer, at most eight gate cancels after
refused cancels take the session's slots in a row, and the next slot goes to
the sweep match.

Order and timing
~~~~~~~~~~~~~~~~

The gate cancels of one session leave in the order of the sweeps that found
them and, within one sweep, in ascending handle order. A gate cancel after a
refused cancel leaves ahead of every sweep gate cancel of its session that
takes a slot two or more cycles after the refusing report's L, except where
eight gate cancels after refused cancels have taken the session's slots in a
row while a sweep match waited, in which case that match takes the next slot.
Gate cancels after refused cancels of one session leave in the order of their
reports. Gate cancels of different sessions are independent. A gate cancel's
first beat comes at least ``SESSION_CANCEL_GAP`` cycles after the first beat of
the previous gate cancel of its session. It never interrupts another record on
``m_ord``, and it starts only when no accept of the session is due on ``m_ord``
within its six beats. A gate cancel therefore never delays a decision, and
every client record keeps its latency of 20 cycles. The exact cycle of each gate cancel is otherwise free. With
``m_ord`` ready, the first beat of the *n*-th gate cancel that a kill sends on a
session (counting from 1) comes no later than Tk + 320 + (*n* + *r*) times the
session's ``SESSION_CANCEL_GAP``, as long as no other kill is in progress.
*r* is the number of gate cancels after refused cancels of the session whose
first beat comes after Tk and before that of the *n*-th gate cancel. It is
zero when the venue refuses nothing, because each of them answers one refusing
report. At
the fastest gap of 6, the gate cancels of one session can leave back to back,
one record every 6 cycles.

With ``m_ord[s]`` and ``m_aud`` ready, the first beat of a gate cancel after a
refused cancel comes no later than T + 64 + (*j* + 5 + *k*) times the session's
``SESSION_CANCEL_GAP``, where T is the cycle in which the refusing report
completes, *j* is the number of gate cancels after refused cancels of the
session that wait ahead of it and *k* is the number of sweep matches that take
a slot of the session ahead of it under the rule of eight above, at most
*j*/8 + 1 rounded down.

A kill is in progress from its Tk until its sweep has ended and each order
that its sweep found has had its gate cancel start on ``m_ord`` or be dropped
at L, so a kill whose gate cancels still wait after its sweep has ended is
still in progress. When two kills are in progress at once, the bound covers
neither of them.

An order found by the sweeps of two kills belongs to the earlier kill. Its gate
cancel takes that kill's place in the order above and counts among that kill's
gate cancels for the bound, and the later kill sends none for it. The
``KILL_STATUS`` bits do not depend on which kill a gate cancel belongs to.

The sweep of a kill reads the last block for session *s* no later than

  Tk + 89 + (``NUM_SESSIONS`` + 1) (*B* + 1) + 4 *N* + (2 ``NUM_SESSIONS`` + 3) *n*\ :sub:`s` + max(0, *n*\ :sub:`s` - 12) *G*\ :sub:`s`

as long as no other kill is in progress and ``m_ord[s]`` and ``m_aud`` are
ready. *B* is the build's number of blocks of 512 handles (128 in the large
build, 16 in the small build), *n*\ :sub:`t` is the number of orders of
session *t* that are live at the kill's boundary and targeted by it, *N* is
the sum of *n*\ :sub:`t` over every session and *G*\ :sub:`s` is the
session's ``SESSION_CANCEL_GAP``. The last term is the time that the session's
own gate cancels need to leave once its match buffer and its four gate cancels
in flight are full. Together with the bound on the *n*-th gate cancel, this
bounds the cycle in which bit 8+\ *s* clears.

Sweep reads
~~~~~~~~~~~

The sweep reads the summary one block of 512 handles per cycle, where block
*b* holds the handles 512\ *b* to 512\ *b*\ +511. It starts in cycle *S*,
which is Tk+23 when no other kill is in progress and otherwise follows from
`Status and the interrupt`_, and reads block 0 in that cycle.

A read made in cycle *r* shows every order as it stands after each record whose
L is *r*-2 or earlier, and it shows no change made by a record whose L is
*r*-1 or later. The changes that a read can show are these:

* an order becomes live when it is accepted,
* its cancel pending is set when a client cancel or a gate cancel of it is
  accepted,
* its cancel pending is cleared when the venue refuses that cancel,
* it is no longer live when it goes terminal.

Each session of the sweep takes its matches in block *b* from one read of the
block, called the session's read of block *b* here. A match is an order of the
session that this read shows live, targeted by the sweep and without a cancel
pending. When no session of the sweep has a match in a block below *b*, every
session reads block *b* in cycle *S*\ +\ *b*. Otherwise the session's read of
block *b* comes no earlier than *S*\ +\ *b* and, under the conditions of that
bound, no later than the bound on the last block in `Order and timing`_. The
sweep can also read a block ahead for a session that still holds matches of an
earlier block, and such a read is not the session's read of the block.

The data of the session's read of block *b* made in cycle *r* is compared in
cycle *r*\ +1. Its matches enter the session's match buffer one per cycle from
*r*\ +2 on, in ascending handle order, while the buffer has room for them (it
holds 8). Once a read of another block has replaced the data of block *b*, the
block is read again before the session's next match in it enters the buffer. A
match enters in cycle *e* only when every read of block *b* that the sweep
makes, for any session, from cycle *r* up to *e*-2 still shows it as a match.
The sweep passes over a match that a later read no longer shows, at no cost.

It follows for an order of block *b* whose cancel pending is set, or that ends,
by a record at L:

* when L is *r*-2 or earlier, the sweep passes over it at no cost, and this is
  always so when L is *S*\ +\ *b*-2 or earlier,
* when L is *r*-1 or later, it can still enter the match buffer. Its gate
  cancel then takes a slot and is dropped at its own L, and until then it
  holds ``s_ord`` as `Waiting bits and the hold of s_ord`_ states.

An order whose cancel the venue refuses at L is a match when L is *r*-2 or
earlier, and otherwise the sweep passes over it. A refusing report whose L is
*r*-1 or later always completes at or after the kill's boundary, so the order
then receives a gate cancel after a refused cancel as
`Gate cancels after a refused cancel`_ states.

Waiting bits and the hold of s_ord
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A session whose ``m_ord`` carries back-to-back accepted orders leaves no window
for a gate cancel, so the gate holds the session's ``s_ord`` while it has gate
cancels waiting. Bit 8+\ *s* of ``KILL_STATUS`` shows this state, and
``s_ord_tready[s]`` is low in every cycle in which the bit reads 1. The records
already in flight still leave at T+20, so ``m_ord`` is free for gate cancels 20
cycles after ``tready`` drops. One session's gate cancels take at least
``SESSION_CANCEL_GAP`` times their number, and 1,000 gate cancels on one
session need at least 6,000 cycles of ``m_ord`` by themselves.

The sweep finishes session *s* in the later of two cycles: two cycles after
the session's read of its last block (the block of the highest handles, see
`Sweep reads`_), and the cycle after the session's last match enters its match
buffer. A match is in the buffer from the cycle after it enters until the cycle
in which its gate cancel takes a slot.

Bit 8+\ *s* reads 1 in cycle *t* exactly when one or more of these is true:

.. list-table::
   :header-rows: 1

   * - Cause
     - Reads 1 in cycle *t* when
   * - Sweep
     - A sweep that is running has put a match of session *s* into the match
       buffer before cycle *t*, and it has not finished session *s* by cycle *t*
   * - Match buffer
     - The session's match buffer holds a match in cycle *t*
   * - Gate cancel in flight
     - A gate cancel of session *s* took a slot before cycle *t*, has not
       presented its first beat on ``m_ord`` in a cycle up to and including *t*,
       and was not dropped at an L before cycle *t*
   * - Refused cancel
     - A report that owes a gate cancel after a refused cancel to session *s*
       reached its L before cycle *t*, and that gate cancel has not taken a slot
       before cycle *t*

It follows that:

* the bit rises in the cycle after the sweep puts the session's first match
  of a sweep into its buffer, and never before Tk+26 of the kill that started
  the sweep, or in the cycle after the L of a report that owes a gate cancel
  after a refused cancel,
* the bit stays at 1 from the first gate cancel of a sweep on the session to
  the last, whatever kill each of them belongs to, because a match is first in
  the buffer and then in flight with no cycle between,
* the bit clears in the cycle in which the last waiting gate cancel presents
  its first beat on ``m_ord``, or in the cycle after its L when it is dropped
  there, but not before the sweep has finished the session,
* between two sweeps, or between gate cancels after refused cancels, the bit
  can read 0, and ``s_ord`` then takes records as usual,
* a session of which no order is found by the sweep and to which no refusal
  owes a gate cancel is never held.

The bit does not depend on which kill a gate cancel belongs to, and a gate
cancel dropped at L or sent after a refused cancel counts exactly as the table
states.

A gate cancel dropped at L shows nothing at the ports, so its L follows from
this rule. A session has four credits, and a gate cancel holds one from the
cycle after it takes a slot up to the cycle before its first beat on
``m_ord``, or up to its L when it is dropped there. The gate cancel at the head of
a session's offer (the queue of gate cancels after refused cancels first, then
the match buffer, see `Order and timing`_) takes the first slot of its session
in which no order record is present, the audit hold is low, a credit is free
and no readback under the last-beat hold of `Record framing`_ takes the slot.
Its L is 10 cycles after that slot.

Status and the interrupt
~~~~~~~~~~~~~~~~~~~~~~~~

``KILL_STATUS`` bit 0 (busy) is set from Tk+1 of a kill until its sweep has
read every handle and buffered every match. You can write a new kill while
busy is set. Its kill and boundary take effect at once, and its sweep waits
for the running sweep to end. A cancel on disconnect is handled the same way.

A kill waits for its sweep from its Tk+1 up to and including the cycle in
which its sweep starts. One sweep runs at a time. The next one starts in the
first cycle in which no sweep runs and that is at least 23 cycles after the Tk
of every kill written so far. It takes every waiting global and session kill
and the oldest waiting account kill, so the account kills that wait are swept
one after another in the order in which they were written. An account kill
therefore starts its sweep no later than the cycle after the sweeps of the
account kills written before it have ended, or at Tk+23 of the latest kill,
whichever is later, and the bound on the last block above applies to each of
these sweeps with Tk replaced by its start less 23. ``KILL_STATUS`` bits 19:16
read the number of account kills waiting, from 0 to 8.

Two kinds of write are answered SLVERR and change nothing:

* while busy is set, a release, that is, a write that clears a set bit of
  ``KILL_GLOBAL`` or ``KILL_SESSION``, or a ``KILL_CMD`` write of 2, because a
  release must never let a new order of its target into a sweep,
* a ``KILL_CMD`` write of 1 in a cycle in which 8 account kills wait, because
  at most 8 account kills can wait for their sweeps.

A cancel on disconnect is never refused.

``KILL_STATUS`` bit 1 (done) is cleared at Tk+1 of a kill. It is set one
cycle after busy and every waiting bit are first all clear after the kill, and
in that cycle bit 1 of ``IRQ_STATUS`` is set too. ``irq`` is high while that bit
and bit 1 of ``IRQ_MASK`` are both set.

Special cases
~~~~~~~~~~~~~

* A release governs records from its own boundary on. Orders accepted after
  it are never cancelled by the kill it released. Gate cancels already found
  by the sweep are still sent.
* Writing 1 over 1 in ``KILL_GLOBAL`` or ``KILL_SESSION`` is not a new kill and
  starts no sweep. A ``KILL_CMD`` kill of an account that is already killed is
  a new kill and sweeps again, which sends gate cancels only to the account's
  live orders that have no cancel pending.
* A reset discards every kill, every release and every waiting gate cancel.
  After reset no target is killed and every kill register reads 0, and a gate
  cancel of a sweep that the reset interrupted never appears. The first access
  after reset is handled as in `Clock and reset`_.

Audit stream
------------

The gate writes an audit record (see `Audit record`_) for every decision,
every gate cancel, every flagged execution report and every commit, and sends
the records on ``m_aud`` in a single stream order. No record is ever dropped.

At its ledger stage L a slot yields up to two records: first the record of its
execution report if the report has an anomaly flag set, then the record of
its order's decision or of its gate cancel. The records of successive slots
follow in slot order, which is the serialization order of `The slot rule and
latency`_.

A commit written in cycle Tc yields one record. It is placed after the records
of the first slot with L >= Tc that yields at most one record, where a cycle in
which no slot reaches L counts as a slot that yields none. Commit records that
are placed after the same slot follow each other in commit order.

A commit record waits from its ``COMMIT`` write until the ``m_aud`` beat that
carries it is accepted, and up to 16 commit records can wait. In a cycle in
which fewer than 16 wait, a write to ``COMMIT`` is accepted like any other
register write, whatever ``m_aud_tready`` and the audit hold do, and it takes
effect at Tc+8. In a cycle in which 16 wait, a write to ``COMMIT`` is accepted
and answered SLVERR, and it changes nothing: the epoch does not advance and no
record is written. A record counts as waiting in cycle t when its ``COMMIT``
write was accepted before t and the beat that carries it was not accepted
before t. Refusing the write instead of holding it keeps the register
interface free for kill writes while ``m_aud`` stalls.

Each beat of ``m_aud`` carries one or two records. Record 0 is in
``tdata[511:0]`` and comes first in stream order, record 1 is in
``tdata[1023:512]``. ``tkeep[63:0]`` is all ones on every beat.
``tkeep[127:64]`` is all ones when the beat holds record 1, and otherwise it
is zero and so is ``tdata[1023:512]``. ``tlast`` is high on every beat. Whether
two records share a beat depends on timing, so you should read the stream as a
sequence of records and use ``audit_sequence`` to detect a gap.

The audit FIFO holds 128 records: 112 places for the records of slots and 16
for commit records. In every cycle that follows a cycle in which it holds 80 or
more records of slots, counting those whose slot has passed L and that are on
their way in but not those of the beat that ``m_aud`` presents, ``tready`` of
every ``s_ord`` and ``s_exe`` is low and no gate cancel starts. Commits are not
held. When this hold comes on, the FIFO holds at most 79 of the records that it
counts. A record whose last beat was accepted before the hold has its slot at
most four cycles later, so the records of at most 16 more slots, at most 32
records, can still arrive. The records of slots therefore never take more than
111 of their 112 places, and commit records never more than their 16, so the
FIFO never overflows however long ``m_aud_tready`` stays low. With
``m_aud_tready`` high the FIFO drains two records a cycle, as fast as the
pipeline can make them, so the hold is reached only while the sink stalls.

Flow control
------------

``s_ord`` and ``s_exe`` are never backpressured by well-formed traffic, except
in these cases, in which ``tready`` drops:

* during reset and the initialization sweep,
* on a ``tlast`` beat fewer than 6 cycles after the stream's previous completion, and after a short record (see `Record framing`_),
* on a beat that would complete a record, while a readback or instrument command has waited 32 cycles for the pipeline (see `Record framing`_),
* on ``s_ord`` only, when the egress buffer of a stalled ``m_ord`` or ``m_rsp`` of the session already holds 3 or more decisions (each buffer holds 5 decisions, and at most 3 can still be in flight when ``tready`` drops),
* on ``s_ord`` only, while its session has gate cancels waiting (see `Kill switch and mass cancel`_),
* on ``s_exe`` only, while its session has 4 or more gate cancels after refused cancels waiting for a slot, each counted from the cycle after its refusing report's L up to and including the cycle in which it takes a slot, as for bit 8+\ *s* of ``KILL_STATUS`` (see `Waiting bits and the hold of s_ord`_),
* while the audit FIFO holds 80 or more records of slots, which happens only while ``m_aud_tready`` is low (see `Audit stream`_).

``s_ref`` is backpressured while its table write waits for a free cycle.

The latency of 20 cycles holds while the sinks are ready. A stalled ``m_ord``
or ``m_rsp`` delays only the records of its own session, which then leave in
order as soon as the sink is ready. The ``m_ord`` and ``m_rsp`` of one session
stall independently.

Initialization
--------------

Every unit that owns a table clears it one row a cycle after reset, all of
them in parallel. The longest sweep is the hash tables' (``NUM_HANDLES`` + 4
cycles), so ``INIT_CYCLES`` is 65,540 in the large build and 8,196 in the small
build. While it runs every ``tready`` and the AXI4-Lite ready signals are low.

Registers
---------

All registers are 32 bits wide at byte offsets on the AXI4-Lite slave. The
slave takes the write address and write data together, and the cycle in which
both are accepted is the write's cycle (Tc for a commit). A read and a write
accepted in the same cycle see the read return the value from before the write.
Address bits 1:0 are ignored. Reads of undefined addresses and the following
writes are answered SLVERR and change nothing: a write strobe other than all
ones, an undefined address, a read-only register, a register of an engine that
is busy, a command value that is not listed, an epoch write after the first
record, and a ``COMMIT`` write while 16 commit records wait. The staging
engine's registers are ``STAGE_TABLE``, ``STAGE_INDEX``, ``STAGE_DATA`` and
``STAGE_CMD``, the instrument engine's ``INSTR_ID``, ``INSTR_INDEX`` and
``INSTR_CMD``, and the readback engine's ``READ_TABLE``, ``READ_INDEX``,
``READ_KEY`` and ``READ_CMD``.

A C header with these offsets and fields is in ``sw/szp_regs.h``.

.. list-table::
   :header-rows: 1
   :widths: 14 22 12 14 38

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x535A5031
     -
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     -
   * - 0x008
     - ``BUILD``
     - RO
     - per build
     - 7:0 sessions, 15:8 log2 accounts, 23:16 log2 instruments, 31:24 log2 handles
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - 0 busy (initialization), 1 a record has been received, set in the cycle after the first beat with ``tlast`` is accepted on any ``s_ord`` or ``s_exe``, whether its record is malformed or not (reference records do not count)
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 anomaly, 1 kill done. A new event in the cycle of the clearing write wins.
   * - 0x014
     - ``IRQ_MASK``
     - RW
     - 0
     - 0 anomaly, 1 kill done. ``irq`` is high while a status bit and its mask bit are both set.
   * - 0x018
     - ``SCRATCH``
     - RW
     - 0
     - 31:0
   * - 0x020, 0x024
     - ``EPOCH_LOW``, ``EPOCH_HIGH``
     - RW
     - 0
     - Committed epoch (increments in the cycle of the commit write). Writable, for testing the wrap, until the cycle in which the beat that sets ``STATUS`` bit 1 is accepted.
   * - 0x028
     - ``COMMIT``
     - WO
     -
     - Any value commits. Answered SLVERR while 16 commit records wait
   * - 0x100
     - ``STAGE_TABLE``
     - RW
     - 0
     - 0 account, 1 instrument, 2 session, 3 global
   * - 0x104
     - ``STAGE_INDEX``
     - RW
     - 0
     - Entry index (0 for the global table)
   * - 0x108
     - ``STAGE_CMD``
     - WO
     -
     - 1 write the staged entry, 2 read an entry back
   * - 0x10C
     - ``STAGE_STATUS``
     - RO
     - 0
     - 0 busy, 7:4 error (0 none, 1 index out of range, 2 tick constants inconsistent, 3 bad table)
   * - 0x140-0x17C
     - ``STAGE_DATA[16]``
     - RW
     - 0
     - Word *n* holds entry bits 32n+31:32n
   * - 0x200
     - ``INSTR_ID``
     - RW
     - 0
     - Instrument ID
   * - 0x204
     - ``INSTR_INDEX``
     - RW
     - 0
     - 15:0 index
   * - 0x208
     - ``INSTR_CMD``
     - WO
     -
     - 1 insert, 2 delete, 3 find
   * - 0x20C
     - ``INSTR_STATUS``
     - RO
     - 0
     - 0 busy, 6:4 result (0 success, 1 duplicate, 2 full, 3 not found, 4 bad index), 31:16 index found
   * - 0x300
     - ``KILL_GLOBAL``
     - RW
     - 0
     - 0 every session killed
   * - 0x304
     - ``KILL_SESSION``
     - RW
     - 0
     - Bit *s* session *s* killed, for *s* below ``NUM_SESSIONS``
   * - 0x308
     - ``KILL_ACCOUNT``
     - RW
     - 0
     - 15:0 account for ``KILL_CMD``
   * - 0x30C
     - ``KILL_CMD``
     - WO
     -
     - 1 kill the account in ``KILL_ACCOUNT``, 2 release it. An account not below ``NUM_ACCOUNTS`` is answered SLVERR
   * - 0x310
     - ``KILL_STATUS``
     - RO
     - 0
     - 0 busy (sweep pending or running), 1 done, 8+\ *s* session *s* has gate cancels waiting, 19:16 account kills waiting for their sweeps (0 to 8)
   * - 0x400 + 0x10 *s*
     - ``SESSION_CONTROL``
     - RW
     - 0
     - 0 cancel on disconnect
   * - 0x404 + 0x10 *s*
     - ``SESSION_CANCEL_GAP``
     - RW
     - 6
     - 15:0 least interval between the first beats of two gate cancels, in cycles, values below 6 stored as 6
   * - 0x408 + 0x10 *s*
     - ``SESSION_ORDER_SEQ``
     - RO
     - 1
     - Expected sequence number of ``s_ord[s]``
   * - 0x40C + 0x10 *s*
     - ``SESSION_EXEC_SEQ``
     - RO
     - 1
     - Expected sequence number of ``s_exe[s]``
   * - 0x500
     - ``READ_TABLE``
     - RW
     - 0
     - 0 account ledger, 1 account-instrument ledger, 2 order state, 3 per-account counters. A write above 3 is answered SLVERR and changes nothing.
   * - 0x504
     - ``READ_INDEX``
     - RW
     - 0
     - Account, or handle
   * - 0x508
     - ``READ_KEY``
     - RW
     - 0
     - Instrument ID for the account-instrument ledger
   * - 0x50C
     - ``READ_CMD``
     - WO
     -
     - 1 start, 2 start and clear (per-account counters only)
   * - 0x510
     - ``READ_STATUS``
     - RO
     - 0
     - 0 busy, 1 hit
   * - 0x540-0x57C
     - ``READ_DATA[16]``
     - RO
     - 0
     - Word *n* holds bits 32n+31:32n of the row read
   * - 0x600
     - ``ANOMALY_COUNT``
     - RO
     - 0
     - Cycles with an anomaly flagged
   * - 0x604
     - ``REF_DROP_COUNT``
     - RO
     - 0
     - Reference records dropped (malformed, or index out of range)

After reset every limit entry is zero, so every account is disabled and every
instrument rejects every order (``max_quantity`` 0) until you stage and commit
limits.

Corner cases
~~~~~~~~~~~~

These accesses are legal, and each has exactly the outcome given here.

* ``KILL_SESSION`` keeps only its bits below ``NUM_SESSIONS``. The bits at and
  above it are ignored by a write, read as 0 and kill nothing. A write takes
  effect through its bits below ``NUM_SESSIONS`` alone, as if the others were
  0, and only those bits count for the release rule of `Status and the
  interrupt`_.
* A read of a write-only register (``COMMIT``, ``STAGE_CMD``, ``INSTR_CMD``,
  ``KILL_CMD`` and ``READ_CMD``) is answered OKAY with data 0 and has no side
  effect.
* ``STAGE_TABLE`` stores the whole word written. The global table has one
  entry, so a ``STAGE_CMD`` of 1 or 2 with ``STAGE_TABLE`` = 3 and
  ``STAGE_INDEX`` other than 0 ends with error 1. A staging command that ends
  with an error writes no table and leaves ``STAGE_DATA`` unchanged.
* Where several staging errors apply, error 3 (``STAGE_TABLE`` above 3) wins
  over error 1, and error 1 wins over error 2. Error 2 is checked only for a
  write (``STAGE_CMD`` 1) to the instrument table. The error field keeps its
  value until the next ``STAGE_CMD`` write is accepted, which clears it.
* The hit bit of ``READ_STATUS`` and ``READ_DATA`` hold the result of the last
  readback that completed, until the next readback completes. Writes of
  ``READ_TABLE``, ``READ_INDEX`` and ``READ_KEY`` leave them unchanged, and so
  does a ``READ_CMD`` write, while busy is set.
* Bit 0 of ``STATUS`` is set during initialization, when the AXI4-Lite port
  accepts no access, so every read that is accepted returns it as 0. A read
  presented during initialization waits and is accepted in the first cycle
  after initialization ends.

Readback
~~~~~~~~

A readback travels through the pipeline in a slot with no order, so it returns
the row as it stands after every record of earlier slots. Write ``READ_TABLE``,
``READ_INDEX`` and, for the account-instrument ledger, ``READ_KEY``, then write
1 to ``READ_CMD`` and poll ``READ_STATUS`` until busy clears. Busy clears no
later than 128 cycles after the ``READ_CMD`` write is accepted, whatever the
clients, the venue and a kill sweep do. Hit is 0 when the account of the
account ledger is out of range, or the pair has no entry. For the order state,
hit is 1 for every handle below ``NUM_HANDLES`` and 0 for any other index.

.. list-table::
   :header-rows: 1

   * - Table
     - Bits
     - Field
   * - account ledger
     - 127:0
     - AB, open buy notional
   * - account ledger
     - 255:128
     - AS, open sell notional
   * - account ledger
     - 383:256
     - NET, signed
   * - account ledger
     - 511:384
     - G, gross position
   * - account-instrument ledger
     - 63:0
     - P, signed position
   * - account-instrument ledger
     - 127:64
     - OB, open buy quantity
   * - account-instrument ledger
     - 191:128
     - OS, open sell quantity
   * - account-instrument ledger
     - 383:256
     - Entry net notional, signed
   * - order state
     - 7:0
     - Flags: 0 allocated (the handle has held an order since reset), 1 live, 2 sell, 3 replace pending, 4 cancel pending
   * - order state
     - 15:8
     - Generation
   * - order state
     - 23:16
     - Session
   * - order state
     - 39:24
     - Account
   * - order state
     - 71:40
     - Instrument ID
   * - order state
     - 135:72
     - COID
   * - order state
     - 231:136
     - Current terms, \|price\| in 199:136 and quantity in 231:200
   * - order state
     - 327:232
     - Pending replace terms, same layout
   * - order state
     - 359:328
     - Cumulative filled quantity
   * - order state
     - 455:360
     - R
   * - order state
     - 487:456
     - Q

When the order of a handle is not live, its row keeps the order's generation,
session, account, instrument and COID, and R and Q read 0. The other fields,
apart from the allocated and live flags, have no defined value.

Per-account counters
~~~~~~~~~~~~~~~~~~~~

The gate counts, for every account below ``NUM_ACCOUNTS``, the order records
decided and the execution reports received under that account number. A record
is counted under its ``account`` field as received, a missing beat of a short
record reading as zero, so malformed records are counted too. Each counter is
32 bits wide and wraps. Counters are cleared by reset and by the
initialization sweep.

Read the counters with ``READ_TABLE`` = 3 and the account in ``READ_INDEX``.
Writing 1 to ``READ_CMD`` reads them. Writing 2 reads them in the same way and
clears them in the same step. The values returned count every record of
earlier slots and the execution report of the readback's own slot, and after a
clear the records of later slots count from zero, so an update that meets a
clear is never lost or counted twice. Hit is 0 and the data zero when the
account is out of range, and nothing is cleared then. A write of 2 to
``READ_CMD`` with any other table is answered SLVERR.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Counter
   * - 0
     - Order records decided
   * - 1
     - Accepted
   * - 2
     - Rejected for framing (reasons 1 to 6)
   * - 3
     - Rejected with ``UNKNOWN_ACCOUNT`` (7)
   * - 4
     - Rejected by a rate limit (8, 9, 26 and 27)
   * - 5
     - Rejected with ``KILLED`` (10)
   * - 6
     - Rejected by the instrument and order checks (11 to 17)
   * - 7
     - Rejected by the static checks (18 to 25)
   * - 8
     - Rejected by an exposure limit (28 to 34)
   * - 9
     - Rejected for capacity (35 to 37)
   * - 10
     - Execution reports received
   * - 11
     - Fills (``EXEC_PARTIAL_FILL`` and ``EXEC_FILL`` reports that are not malformed)
   * - 12
     - Flagged reports (any anomaly flag set)
   * - 13 to 15
     - Zero

Gate cancels and readbacks are not counted.
