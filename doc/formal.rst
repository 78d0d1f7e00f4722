Formal proofs
=============

Four units carry properties that random simulation reaches only rarely: the
weighted deficit arbiter (``sph_wdrr_arb``), the index sort and coalesce
network (``sph_isc``), the reorder buffer of one context (``sph_ctu_rob``)
and the rename unit's free lists and maps (``sph_issue_rename``). Each is
proved with SymbiYosys on a proof harness in ``formal/``. The harness instantiates the unit unchanged, drives every input
freely apart from the stated assumptions, keeps a small reference model of
what must come out, and checks the unit against it with one-expression
immediate assertions. Where an induction needs it, the harness also ties its
model to the unit's own registers, and those assertions are proved as well.

You run every proof with::

    make formal JOBS=4

``formal/run.sh`` runs the proofs in parallel (``JOBS`` sets how many),
prints one line per proof with its verdict and wall time, and exits with an
error unless every proof passes. Each proof is stopped after
``FORMAL_LIMIT`` seconds (600 by default). A failed, undecided, timed-out or
missing proof counts as a failure. Work folders, logs and counterexample
traces go to ``build/formal/``.

The same properties are written as concurrent SVA in bound checkers, so the
simulator checks them in every test. The sorter and reorder buffer checkers
in ``rtl/check/`` already hold part of them, and the rest are in
``formal/sph_wdrr_arb_props.sv``, ``formal/sph_isc_props.sv``,
``formal/sph_ctu_rob_props.sv`` and ``formal/sph_issue_rename_props.sv``,
which ``rtl/sph_check.f`` binds into every test.

Results
-------

Run times are wall times of ``make formal JOBS=4`` on this release's RTL.
The whole run took 5 minutes 33 seconds. The eight-core host was shared with
other jobs at a load average near 37, so the times are several times those
of an idle host, and the rename proof sets the total.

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
     - Proved (2 s at N = 2, 19 s at N = 4)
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
     - Proved (85 s)
   * - Arbiter, N = 2, CreditW 3
     - A wait of exactly the bound is reachable
     - Cover, depth 40, yices
     - Reached in step 35 (11 s)
   * - Sorter, small build
     - Every accepted group comes out unless its context is flushed or its
       epoch is stale, and nothing else comes out
     - k-induction, depth 1, bitwuzla
     - Proved (44 s)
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
     - Passed to depth 16 (80 s)
   * - Reorder buffer, small build, one context
     - Micro-ops commit in allocation order, and nothing allocated before a
       flush commits after it
     - k-induction, depth 2, bitwuzla
     - Proved (114 s)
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
   * - Rename, small build (112 physical registers), context 0 active and
       context 1 idle, 9 destinations in flight, architectural registers 0
       to 3 renamed
     - Every physical register is held by exactly one of: a free list, one
       entry of one context's committed map, or one destination in flight
     - BMC, depth 11, bitwuzla
     - Passed to depth 11 (333 s)
   * - Same
     - A context holds no private register of another context
     - Same
     - Same
   * - Same
     - The speculative map is the committed map plus the destinations in
       flight, the committed map follows commits, a flush restores the
       speculative map from it, and ``old_vd`` of every allocation is the
       current mapping
     - Same
     - Same
   * - Same
     - A context never holds more shared registers than its cap
     - Same
     - Same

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
   * - Register ownership
     - ``a_one_owner`` and ``a_private_own`` in ``sph_issue_rename_props``
   * - Rename maps
     - ``a_old_vd_current``, ``a_commit_oldest`` and ``a_maps_follow`` in
       ``sph_issue_rename_props``
   * - Shared register cap
     - ``a_shared_cap`` in ``sph_issue_rename_props``, against the cap
       written two cycles before the allocation reaches the ROB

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
  micro-ops in ``vd`` and instructions in ``tag`` to follow them. A
  fault-only-first micro-op that is not the closing ``vset`` entry keeps its
  instruction's tag open.
* Rename: micro-ops rename architectural registers 0 to 3 only, and the
  other 28 of each context keep their reset mapping. Context 1 sends,
  commits and flushes nothing. The harness stands in for the ROB with a ring
  of the renamed destinations of each context, asserts
  ``ctu_issue_rob_full_i`` when the ring and the dispatch stage hold 9, and
  commits the oldest destination in any cycle. Its commit carries the
  committed mapping of ``arch_vd`` as ``old_vd``. That equals the ``old_vd`` given at allocation, because the
  allocation check ties it to the speculative map, every older micro-op has
  committed by then, and the reorder buffer proof shows that a commit
  returns its entry unchanged. Commits of micro-ops without a destination
  and flushes come at any time, also in the cycle of a commit or a
  dispatch. The configuration is held constant after reset, and every other
  input is free.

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
* Rename ownership is bounded to depth 11 with one active context. That
  covers the cycles up to the first shared register that the context takes
  after its 8 free private ones, with flushes and commits at any time before.
  The same harness in k-induction (``sph_issue_rename.sby prove``) held
  every assertion in the base case, but its induction step was still
  undecided after 15 minutes with bitwuzla (10 destinations in flight, one
  or two active contexts), so it is not part of ``make formal``. Two active contexts at
  depth 12 did not finish within the time limit. Exclusive ownership of
  shared registers between two contexts is therefore checked only in
  simulation. The bound uses 9 destinations in flight instead of the ROB's
  32. The source registers of a micro-op (``vs1``, ``vs2``, ``v0``) are
  read from the same map as ``old_vd`` but are not checked.
* Progress within a bound for the minimum shares of the store data buffer
  and of tracker allocation is not proved. The fairness and isolation
  measurements and the ``iso_min_share_*`` tests cover them in simulation.
* Fairness between weights and the arbiters' use inside the issue, RS, LSQ
  and cross-lane units are measured in simulation only.
