Formal proofs
=============

Three units carry properties that random simulation reaches only rarely: the
weighted deficit arbiter (``sph_wdrr_arb``), the index sort and coalesce
network (``sph_isc``) and the reorder buffer of one context
(``sph_ctu_rob``). Each is proved with SymbiYosys on a proof harness in
``formal/``. The harness instantiates the unit unchanged, drives every input
freely apart from the stated assumptions, keeps a small reference model of
what must come out, and checks the unit against it with one-expression
immediate assertions. Where an induction needs it, the harness also ties its
model to the unit's own registers, and those assertions are proved as well.

You run every proof with::

    formal/run.sh

The script runs the proofs in parallel (``JOBS`` sets how many), prints one
line per proof with its verdict and wall time, and exits with an error unless
every proof passes. A failed, undecided or missing proof counts as a failure.
Work folders, logs and counterexample traces go to ``build/formal/``.

The same properties are written as concurrent SVA in bound checkers, so the
simulator checks them in every test. The sorter and reorder buffer checkers
in ``rtl/check/`` already hold part of them, and the rest are in
``formal/sph_wdrr_arb_props.sv``, ``formal/sph_isc_props.sv`` and
``formal/sph_ctu_rob_props.sv``.

Results
-------

Run times are wall times on an eight-core host with all proofs running at
once, which takes under a minute.

.. list-table::
   :header-rows: 1

   * - Unit and size
     - Property
     - Method
     - Result
   * - Arbiter, N = 2 and 4, WeightW 2, CostW 2, CreditW 3
     - At most one grant, and ``grant_valid_o`` and ``grant_idx_o`` agree
       with it
     - k-induction, depth 2, yices
     - Proved (2 s at N = 2, 9 s at N = 4)
   * - Same
     - A grant goes only to a requester
     - Same
     - Proved
   * - Same
     - A held request waits at most the progress bound
     - Same
     - Proved
   * - Arbiter, N = 4, WeightW 4, CostW 3, CreditW 8 (as used in the design)
     - All three above
     - k-induction, depth 2, yices
     - Proved (50 s)
   * - Arbiter, N = 2, CreditW 3
     - A wait of exactly the bound is reachable
     - Cover, depth 40, yices
     - Reached in step 35 (8 s)
   * - Sorter, small build
     - Every accepted group comes out unless its context is flushed or its
       epoch is stale, and nothing else comes out
     - k-induction, depth 1, bitwuzla
     - Proved (25 s)
   * - Same
     - A group keeps its context, epoch, tag, store and EEW flags
     - Same
     - Proved
   * - Same
     - ``line_head`` marks exactly the first slot of every 64-byte line, and
       every kept slot is in the ``line_members`` of exactly one head
     - Same
     - Proved
   * - Sorter, small build, three sort keys
     - Valid slots come first, in ascending (address, element) order
     - BMC, depth 16, bitwuzla
     - Passed to depth 16 (40 s)
   * - Reorder buffer, small build, one context
     - Micro-ops commit in allocation order, and nothing allocated before a
       flush commits after it
     - k-induction, depth 2, bitwuzla
     - Proved (42 s)
   * - Same
     - The ROB never holds more than 32 entries, and ``rob_issue_full_o`` and
       ``rob_issue_tail_o`` follow its occupancy plus the allocation on the
       dispatch stage
     - Same
     - Proved
   * - Same
     - A flush empties the ROB
     - Same
     - Proved
   * - Same
     - An entry allocated as illegal never commits
     - Same
     - Proved
   * - Same
     - Every instruction gets exactly one response, in order, with the trap
       flag set only on a flush
     - Same
     - Proved

Simulation checks
-----------------

.. list-table::
   :header-rows: 1

   * - Property
     - Concurrent assertions
   * - Arbiter grant
     - ``a_grant_onehot``, ``a_grant_valid`` and ``a_grant_requested`` in
       ``sph_wdrr_arb_props``
   * - Arbiter progress bound
     - ``a_wait_bound`` in ``sph_wdrr_arb_props``, counted only while the
       assumptions below hold
   * - Sorter groups and contexts
     - ``a_group_kept`` and ``a_group_context`` in ``sph_isc_props``, and the
       per-layer context check of ``sph_isc_check``
   * - Sorter elements
     - ``a_group_elements`` in ``sph_isc_props``, and the per-layer element
       count of ``sph_isc_check``
   * - Sorter order
     - The output order check of ``sph_isc_check``
   * - Sorter line marks
     - ``a_line_head_exact`` in ``sph_isc_props``, and the line membership
       check of ``sph_isc_check``
   * - ROB commit order
     - ``a_commit_allocated_entry`` in ``sph_ctu_rob_props``, and
       ``a_commit_in_order`` in ``sph_ctu_check``
   * - ROB occupancy
     - ``a_rob_never_overflows`` and ``a_rob_tail`` in ``sph_ctu_rob_props``,
       and ``a_alloc_not_full`` in ``sph_ctu_check``
   * - ROB flush
     - ``a_flush_empties`` in ``sph_ctu_rob_props``
   * - ROB illegal entries
     - ``a_commit_legal`` in ``sph_ctu_rob_props``, and ``a_commit_no_trap``
       in ``sph_ctu_check``
   * - ROB responses
     - ``a_resp_pending`` and ``a_resp_in_order`` in ``sph_ctu_rob_props``

Arbiter progress bound
----------------------

A requester that keeps ``req_i`` asserted and its cost unchanged is granted,
and the grant taken, within the following number of cycles, not counting
cycles in which a grant is offered and ``advance_i`` is low:

.. math::

   B = (N - 1) \cdot 2^{CreditW + 2}

The bound holds whatever the other requesters do, provided that every weight
and every other requester's cost is nonzero and the held cost is at most
``Quantum`` (4). It is reached when the other requesters enter with saturated
credit, so it is exact. At N = 4 and CreditW 8 it is 3,072 cycles. The
reason is that a requester that waits on ``wait_i`` keeps collecting credit
up to the accumulator's limit, and the held request is not served until that
credit is spent.

A requester with a cost of 0 is always eligible and never pays for a grant,
so it can starve the others. No user of the arbiter sets a cost of 0.

Assumptions
-----------

Every harness starts in reset. Reset may be asserted again at any time.

* Arbiter: the watched requester holds its request and cost until the grant
  is taken, its cost is at most ``Quantum``, every weight is nonzero (the
  configuration turns a written 0 into 1) and every cost is nonzero.
* Sorter: the order proof limits every element to valid or not, address 0
  or 1 and element number 0. The layers are compare-exchange steps on the
  whole sort key, so by the 0-1 principle a network that sorts every such
  input sorts every input.
* Reorder buffer: the issue side never allocates while ``rob_issue_full_o``
  is asserted, an illegal micro-op never waits for the LSQ, and the LSQ
  reports once, to a live entry that waits for it. The harness numbers
  micro-ops in ``vd`` and instructions in ``tag`` to follow them.

Not proved
----------

* That a sorted group holds exactly the valid (address, element) pairs of
  its input group is not proved. A harness that followed one watched pair
  through every stage did not finish with bitwuzla or yices within several
  minutes, by induction or by BMC past five steps, even with the
  compare-exchange decisions cut free. The sorter checker in ``rtl/check/`` keeps the element count and the
  context at every layer in simulation, and ``a_group_elements`` in
  ``formal/sph_isc_props.sv`` compares every output group with its input
  group.
* Sorter order is bounded to depth 16, so it covers the groups that reach
  the output within 16 cycles of reset. The sorter is 13 stages deep.
* Sorter ``dup_drop`` (the last element wins on a duplicate store address),
  ``min_addr`` and ``max_addr`` are checked only in simulation by the bound
  checker.
* The reorder buffer's data path (flags, scalar results, ``vstart`` and the
  committed vtype) is not modelled, and completion of an entry is not
  proved, only safety.
* Fairness between weights and the arbiters' use inside the issue, RS, LSQ
  and cross-lane units are measured in simulation only.
