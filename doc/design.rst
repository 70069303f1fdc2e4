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
    s_ref    --> szp_framer --+        |         szp_static       |
                                       |         szp_order_table  +--> szp_decision
                                       |         szp_exec         |
                                       |         szp_exposure ----+
    s_axil   --> szp_config (registers, versioned limit tables, epochs, readback)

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
records that touch one order always come from the same session, so they are
at least 4 slots apart. Two records of one account can be in consecutive
slots.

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

Where an order and an execution report of one slot both change a quantity, the
quantity is held in two fields, one written by each lane: the order lane
accumulates reserved notional and the execution lane accumulates released
notional, and the exposure is their difference. Readers of the other lane's
field take forwarding from its writes in flight.

RAMs
----

Every RAM sits behind one of three wrappers: ``szp_ram_1rw``,
``szp_ram_1r1w`` and ``szp_ram_2r1w``. Each has a read latency of one cycle and
no write mask, and a read of the row being written returns the old data. The
behavioural models are used in simulation. For synthesis, arrays over 4,096
bits are tiled from the ASAP7 fakeram and fakeregfile macros.
