Formal proofs
=============

The formal harnesses in ``formal/`` prove properties of single units with
SymbiYosys and show that two surviving mutants are equivalent to the tree. A
harness drives the unit's inputs freely, constrained only by what the
interface specification guarantees, keeps shadow state (an occupancy counter,
a reference queue, a serial ledger or one tracked entry) and states its
properties as immediate assertions, because Yosys does not take implications
or sequences. The properties of the exposure and epoch proofs are also
written as concurrent assertions in ``szp_exposure_proof_chk`` and
``szp_epoch_proof_chk``, which are bound into every top-level simulation.

Running the proofs
------------------

``make formal`` runs ``formal/run_formal.py`` on two cores. Each proof has its
own time limit (300 s unless the table in ``run_formal.py`` gives more), and
the target fails on a failed, undecided or timed-out proof and on a tool that
cannot be run. You can run single proofs with ``--only``, for example
``python3 formal/run_formal.py --build-dir build/formal --only epoch_stamp``. The summary gives each proof's outcome, its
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
     - 3 s and 8 s
   * - ``fifo_ram_4``, ``fifo_ram_5``
     - ``szp_fifo`` with the RAM and the two-entry output stage, ``DEPTH`` 4
       and 5, ``WIDTH`` 4
     - ``abc pdr``, unbounded
     - 4 s and 6 s
   * - ``order_free_list_4``
     - ``szp_order_free_list`` with ``NUM_HANDLES`` 4
     - ``abc pdr``, unbounded
     - 30 s
   * - ``M020_equivalent``
     - ``szp_config_regs`` with the mutant against the tree, small build
     - eqy, ``smtbmc`` with yices, k-induction of depth 2
     - 78 s
   * - ``M027_equivalent``
     - ``szp_exec_view`` with the mutant against the tree, and two copies of
       ``szp_exec_release``
     - ``abc pdr`` on a combinational miter, unbounded
     - 73 s

The times are from one run of ``make formal`` on a shared 8-core machine, 114 s
in all. They vary with the load, and a run under heavy load took 157 s.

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

The audit FIFO, the egress queue and the lookup free list have no proof yet.
A first audit FIFO harness did not converge with ``abc pdr`` within 500 s,
either with the specification's sizes or with 8-entry banks, and it was left
out.
