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
``wready`` and ``arready`` are low, every ``tvalid``, ``bvalid`` and
``rvalid`` is low, and ``irq`` is low. A reset discards every record in flight
without a decision, clears every control register and every register-map field
to its reset value, sets the epoch to 0, and restarts the session sequence
numbers and the handle allocator. RAM contents are never assumed. After reset
the block runs an initialization sweep that writes every valid bit, free list
and ledger row. The sweep lasts ``INIT_CYCLES`` cycles (see `Initialization`_)
and while it runs the block accepts no transfer on any port, as in reset.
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
     - 0 buy, 1 sell (used for an unattributed fill)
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
one that software gave the instrument when it inserted it.

Audit record
~~~~~~~~~~~~

The audit record is 512 bits, laid out as ``audit_rec_t`` with the timestamp
in bits 63:0. The audit stream is not implemented in this release:
``m_aud_tvalid`` stays low.

Record framing
--------------

Each order, execution and reference stream has its own framer. A beat is
accepted when ``tvalid`` and ``tready`` are both high. Let T be the cycle in
which the last beat of a record (the beat with ``tlast``, or the sixth beat of
a record that is too long) is accepted.

The framer holds ``tready`` low on a beat that would complete a record fewer
than 6 cycles after the stream's previous completion. The last beat of the
discarded tail of a record that was too long counts as a completion for this
rule. After a record that ends
short, it also holds ``tready`` low until 6 cycles have passed since that
record's first beat. Well-formed back-to-back records never meet either hold.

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
including ``tlast`` without another decision. The missing beats of a short
record read as zero in its reject.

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
matched order for a cancel or replace (zero otherwise).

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
     - Reserved for the message-rate buckets, never produced in this release
   * - 9
     - ``ACCOUNT_MSG_RATE``
     - Reserved, never produced in this release
   * - 10
     - ``KILLED``
     - Reserved for the kill switch, never produced in this release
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
     - New and replace. The reference price is older than the maximum age
   * - 24
     - ``PRICE_COLLAR``
     - New and replace. The price is outside the collar around the reference price
   * - 25
     - ``MAX_NOTIONAL``
     - New and replace. \|price\| times quantity exceeds the instrument's maximum order notional
   * - 26, 27
     - order rate
     - Reserved, never produced in this release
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

A cancel is judged only by framing, ``UNKNOWN_ACCOUNT`` and the order-matching
and pending rules (codes 13 to 15). It skips every static and exposure check,
so a halt, a tightened quantity limit or a stale reference price never traps an
open order.

Orders and their reservations
-----------------------------

The gate keeps, for every live order, its quantity *q*, price *p*,
cumulative filled quantity *c*, a pending replace (*q'*, *p'*) if one awaits
the venue, and whether a cancel awaits the venue. Leaves are *q* - *c*.

The reserved notional R and reserved quantity Q of a live order are

* R = max(\|p\| (q - c), \|p'\| max(q' - c, 0)) while a replace is pending, and \|p\| (q - c) otherwise,
* Q = max(q - c, max(q' - c, 0)) while a replace is pending, and q - c otherwise,

with negative leaves counted as zero. A terminal order has R = Q = 0. The
gate keeps notional sums in 104 bits and quantity sums in 66 bits, so every
comparison in this document is exact. Every
event that changes an order's state changes its account's open notional on the
order's side by exactly the change in R, and its account-instrument entry's
open quantity on that side by exactly the change in Q. This single rule covers
fills during a pending replace, the race between a fill and a replace answer,
and the release of whatever remains at the terminal transition.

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
COID, account, instrument and session equal the report's, and whose new order
reached the ledger stage in an earlier slot. A report whose handle has been
given to a new order by the time the report reaches the ledger stage matches
nothing. ``EXEC_REPLACED``, ``EXEC_REPLACE_REJECTED`` and
``EXEC_CANCEL_REJECTED`` take effect only when the request they answer was
decided at least 8 slots before the report, and are flagged as unexpected
otherwise (a venue cannot answer that fast). A report is applied at L whatever
it says, and the following are flagged as anomalies (counted, and they raise
the anomaly interrupt):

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
     - The fill reaches the position and net notional of the account and instrument named in the report (using its ``side``). No order or reservation changes.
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
value of each entry's net notional). For every account-instrument pair with
an entry, the gate keeps the position P (signed sum of fill quantities,
positive for buys), the open buy quantity OB and open sell quantity OS (sums of
Q) and the entry's net notional.

An entry is allocated by the first accepted order or the first fill of its
pair. It is freed when an execution report leaves P, OB and OS all zero. At that moment its net
notional leaves G and restarts from zero when the pair is allocated again,
while NET keeps its value. Orders cannot take the last 64 free entries, so a
fill always finds one.

Exposure limits
~~~~~~~~~~~~~~~

For a new order or a replace, N is the increase of the order's R and D the
increase of its Q if it is accepted (zero when the replace lowers them). A
buy is risk-reducing when P + OB + D is at most 0, and a sell when P - OS - D
is at least 0. Every comparison is exact.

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

A replace with N = 0 and D = 0 and every cancel pass all exposure limits.
The net limits are never skipped, because an order that reduces one
instrument's position can still move the account's net further from zero.
A limit lowered below the current exposure therefore blocks risk-increasing
orders while cancels and risk-reducing orders keep flowing.

Static checks
~~~~~~~~~~~~~

Static checks apply to new orders and replaces, on the record's price and
quantity, with the instrument's limits of the record's epoch.

* The tick is ``tick_odd`` times 2 to the power ``tick_shift``. When
  ``tick_odd`` is not zero, a price passes when the low ``tick_shift`` bits of
  \|price\| are zero and the low 64 bits of (\|price\| >> ``tick_shift``) times
  ``tick_inverse`` do not exceed ``tick_bound``.
* An instrument whose ``NEEDS_REFERENCE`` flag is set must have a reference
  price. It is stale when ``ptp_time`` minus the ``ptp_time`` of its last
  update exceeds the global ``max_reference_age`` (in nanoseconds, 0 never
  stale).
* With a reference price r and ``collar_bps`` not zero, the price fails the
  collar when \|price - r\| times 10,000 exceeds ``collar_bps`` times \|r\|.
  With r = 0 every nonzero price fails.
* The order notional \|price\| times quantity is exact in 96 bits.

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
exactly one epoch, the one stamped at its completion, for every table. A commit
never waits for traffic and traffic never waits for a commit. A staging write
that arrives within 32 cycles after a commit boundary is held (``STAGE_STATUS``
busy) until that window ends, because records in flight may still read the
version it would overwrite.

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
     - message and order rate settings (reserved for the rate buckets)
   * - global
     - 31:0
     - ``max_reference_age`` in nanoseconds
   * - global
     - 95:32
     - account rate settings (reserved for the rate buckets)

Instruments
-----------

Software maps each instrument ID to an index below ``NUM_INSTRUMENTS`` of its
choice. Write ``INSTR_ID`` and ``INSTR_INDEX`` and then ``INSTR_CMD`` (1 insert,
2 delete, 3 find). ``INSTR_STATUS`` reads busy until the command ends and then
its result: success, duplicate (insert of a present ID), full (the table could
not take it), not found, or bad index.

An instrument insert or delete meets orders in flight. An order whose slot
comes before the command takes effect sees the old table, an order whose slot
comes after sees the new one, and an order whose slot falls in between may see
either.

Reference prices
----------------

A reference price record completing at T_ref is stamped with ``ptp_time`` of
cycle T_ref+1 and written into the reference table in a cycle W with
T_ref+1 < W <= T_ref+10, in which no order reads the table. An order completing
at T <= T_ref-5 sees the old price and an order completing at T >= T_ref+7 sees
the new one. An order in between may see either. Each update already waiting
delays the next by up to 9 cycles, and ``s_ref`` is held off while two updates
wait. The age check compares ``ptp_time`` of the order's cycle S+4 with the
stamp, modulo 2^64, so a backward step of ``ptp_time`` makes a price stale.

Kill switch and mass cancel
---------------------------

The kill switch is not implemented in this release, and its registers only
store what you write. When it is, it will follow these rules. A kill written
in cycle Tk governs every record that completes at T >= Tk+8: new orders and
replaces of the target are rejected with ``KILLED`` while cancels are decided
as usual. The gate then sends a cancel (``flags`` bit 0 set) on ``m_ord`` for
every order of the target that was live at the boundary, in windows that no
decision needs, paced by the session's ``SESSION_CANCEL_GAP``. The ownership
summary is swept in 16 banks in parallel, so the sweep of the large build's
65,536 handles takes 128 cycles wherever the live handles sit. 1,000 cancels on
one session need 6,000 cycles of ``m_ord`` by themselves, so the mass-cancel
target of 6,000 cycles can only be met when the target's orders are spread over
two or more sessions.

Flow control
------------

``s_ord`` and ``s_exe`` are never backpressured by well-formed traffic, except
in these cases, in which ``tready`` drops:

* during reset and the initialization sweep,
* on a ``tlast`` beat fewer than 6 cycles after the stream's previous completion, and after a short record (see `Record framing`_),
* on ``s_ord`` only, when the egress buffer of a stalled ``m_ord`` or ``m_rsp`` of the session already holds 3 or more decisions (each buffer holds 5 decisions, and at most 3 can still be in flight when ``tready`` drops).

``s_ref`` is backpressured while its table write waits for a free cycle.

The latency of 20 cycles holds while the sinks are ready. A stalled ``m_ord``
or ``m_rsp`` delays only the records of its own session, which then leave in
order as soon as the sink is ready.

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
accepted in the same cycle see the read return the value from before the
write. Reads of undefined addresses and the following writes are answered
SLVERR and change nothing: a write strobe other than all ones, an undefined
address, a read-only register, a register of an engine that is busy, a command
value that is not listed, and an epoch write after the first record.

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
     - 0 busy (initialization), 1 a record has been received
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 anomaly. A new anomaly in the cycle of the clearing write wins.
   * - 0x014
     - ``IRQ_MASK``
     - RW
     - 0
     - 0 anomaly. ``irq`` is high while a status bit and its mask bit are both set.
   * - 0x018
     - ``SCRATCH``
     - RW
     - 0
     - 31:0
   * - 0x020, 0x024
     - ``EPOCH_LOW``, ``EPOCH_HIGH``
     - RW
     - 0
     - Committed epoch (increments in the cycle of the commit write). Writable only until the first record's last beat is accepted after reset, for testing the wrap.
   * - 0x028
     - ``COMMIT``
     - WO
     -
     - Any value commits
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
   * - 0x300-0x30C
     - ``KILL_GLOBAL``, ``KILL_SESSION``, ``KILL_ACCOUNT``, ``KILL_CMD``
     - RW
     - 0
     - Stored and read back. The kill switch is not implemented in this release.
   * - 0x310
     - ``KILL_STATUS``
     - RO
     - 0
     -
   * - 0x400 + 0x10 *s*
     - ``SESSION_CONTROL``
     - RW
     - 0
     - 0 cancel on disconnect (stored only in this release)
   * - 0x404 + 0x10 *s*
     - ``SESSION_CANCEL_GAP``
     - RW
     - 6
     - 15:0 gate-cancel interval in cycles, values below 6 stored as 6 (stored only)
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
     - 0 account ledger, 1 account-instrument ledger, 2 order state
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
     - 1 start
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

Readback
~~~~~~~~

A readback travels through the pipeline in a slot with no order, so it
returns the row as it stands after every record of earlier slots. Write
``READ_TABLE``, ``READ_INDEX`` and, for the account-instrument ledger,
``READ_KEY``, then write 1 to ``READ_CMD`` and poll ``READ_STATUS`` until busy
clears. Hit is 0 when the account is out of range or the pair has no entry.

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
     - Flags: 0 allocated, 1 live, 2 sell, 3 replace pending, 4 cancel pending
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
     - R (0 when not live)
   * - order state
     - 487:456
     - Q
