Formal proofs
=============

Five units carry properties that random simulation reaches only rarely: the
weighted deficit arbiter (``sph_wdrr_arb``), the index sort and coalesce
network (``sph_isc``), the reorder buffer of one context (``sph_ctu_rob``),
the rename unit's free lists and maps (``sph_issue_rename``) and the
memory-order queue of one context (``sph_lsq_moq``). Each is proved with
SymbiYosys on a proof harness in ``formal/``. The harness instantiates the
unit unchanged, drives every input freely apart from the stated assumptions,
keeps a small model of what must come out, and checks the unit against it
with one-expression immediate assertions. Where an induction needs it, the
harness also ties its model to the unit's own registers, and those
assertions are proved as well.

Running the proofs
------------------

You run every proof with::

    make formal JOBS=4

``formal/run.sh`` runs the proofs in parallel (``JOBS`` sets how many) and
prints one line per proof with its verdict, its wall time, its CPU time and
its limit. Each proof has a limit on CPU time, set in ``formal/run.sh``, so
that a proof fails on its own cost and not on the load of a shared host.
``FORMAL_WALL`` (900 seconds by default) stops a proof that hangs. A failed,
undecided, timed-out or missing proof counts as a failure, and so does a
proof past its CPU limit or a missing tool (``sby``, ``yosys``,
``yosys-smtbmc``, ``bitwuzla`` or ``yices-smt2``). The pass and fail counts
go to ``build/results/formal.txt``, which ``dv/summary.py`` adds to the CI
total. Work folders, logs and counterexample traces go to
``build/formal/``.

CI runs ``make formal`` after the mutants, three proofs at a time. The CPU
limits add up to 38 minutes, so three jobs finish within 13 minutes even if
every proof uses its whole limit. The whole target is meant to take under 5 minutes with four
jobs, which has not been measured on an idle host (see Results).

Sizes
-----

The rename unit and the memory-order queue take their sizes from
``sph_pkg``, not from parameters. For their proofs, ``formal/run.sh`` copies
``rtl/sph_pkg.sv`` to ``build/formal/sizes/`` and changes only the constants
below, and the proof reads that copy in place of the shipped package. The
script fails if a constant is not found exactly once. Every other proof
reads the shipped package of the small build, or sets the arbiter's
parameters.

.. list-table::
   :header-rows: 1

   * - Proof
     - Constant
     - Build value
     - Proof value
   * - Rename
     - ``PrivRegsPerCtx``
     - 40
     - 6
   * - Rename
     - ``NumSharedRegs``
     - 32
     - 4
   * - Rename
     - ``NumArchRegs``
     - 32
     - 4
   * - Memory-order queue
     - ``MoqEntries``
     - 32
     - 4

At these sizes rename has 16 physical registers, two private registers per
context beyond its committed map and a shared pool of four, so both
contexts can run out of private registers and contend for the pool within a
few cycles.

Results
-------

Times are wall times on this eight-core host, which was shared with other
jobs at load averages of 30 to 60, so they are several times those of an
idle host. Most come from one run of ``make formal JOBS=4`` with a wall-clock
limit per proof. In that run the sorter order proof and both rename tasks
were stopped at their limits (248 s, 121 s and 180 s), so the rename times
come from runs of each task alone (the proof at a load near 5, the cover at
a load near 30, where it used 28 s of CPU time). A later run with the CPU
limits of ``formal/run.sh`` met a load average near 60, and every long proof
reached the 900 s wall-clock limit before finishing, so no run of the whole
target has passed on this host yet, and the CPU times per proof were not
measured.

.. list-table::
   :header-rows: 1

   * - Task
     - Unit and size
     - Property
     - Engine and depth
     - Result
   * - ``sph_wdrr_arb n2_prove``, ``n4_prove``
     - Arbiter, N = 2 and 4, WeightW 2, CostW 2, CreditW 3
     - At most one grant, ``grant_valid_o`` and ``grant_idx_o`` agree with
       it, a grant goes only to a requester, and a held request waits at
       most the cycle bound below
     - k-induction, depth 2, yices
     - Unbounded, 5 s and 32 s
   * - ``sph_wdrr_arb n4_wide_prove``
     - Arbiter, N = 4, WeightW 4, CostW 3, CreditW 8 (as in the design)
     - Same
     - k-induction, depth 2, yices
     - Unbounded, 152 s
   * - ``sph_wdrr_arb n2_cover``
     - Arbiter, N = 2, CreditW 3
     - A wait of exactly the cycle bound is reachable
     - Cover, depth 40, yices
     - Reached, 21 s
   * - ``sph_wdrr_arb n2_grants``, ``n4_grants``
     - Arbiter, N = 2 and 4, WeightW 2, CreditW 3, every cost 1
     - A requester inside its minimum is granted within the grant bound
       below, and a grant is made in every cycle with a request
     - k-induction, depth 2, bitwuzla
     - Unbounded, 7 s and 114 s
   * - ``sph_isc prove``
     - Sorter, small build
     - Every accepted group comes out unless it is a load group whose
       context is flushed or whose epoch is stale (store groups of committed
       stores outlive a flush), and nothing else comes out. A group keeps its
       context, epoch, tag, store and EEW flags. ``line_head`` marks
       exactly the first slot of every 64-byte line, and every kept slot is
       in the ``line_members`` of exactly one head.
     - k-induction, depth 1, bitwuzla
     - Unbounded, 83 s
   * - ``sph_isc order``
     - Sorter, small build, three sort keys
     - Valid slots come first, in ascending (address, element) order
     - BMC, bitwuzla
     - Depth 16, not finished in 248 s
   * - ``sph_ctu_rob``
     - Reorder buffer, small build, one context
     - Micro-ops commit in allocation order, and nothing allocated before a
       flush commits after it. Allocations carry the current epoch (the ROB
       drops any other). The ROB never holds more than 32 entries, and
       ``rob_issue_full_o`` and ``rob_issue_tail_o`` follow its occupancy
       plus the allocation on the dispatch stage. A flush empties the ROB.
       An entry allocated as illegal never commits. Every instruction gets
       exactly one response, in order, with the trap flag set only on a
       flush.
     - k-induction, depth 2, bitwuzla
     - Unbounded, 182 s
   * - ``sph_issue_rename prove``
     - Rename, small build (two contexts, both active) at the sizes above,
       up to 8 destinations in flight per context
     - Every physical register is held by exactly one of: a free list, one
       entry of one context's committed map, or one destination in flight.
       A context holds no private register of another context. The
       speculative map is the committed map plus the destinations in
       flight, the committed map follows commits, a flush restores the
       speculative map from it, and ``old_vd`` of every allocation is the
       current mapping. A context never holds more shared registers than its
       cap.
     - k-induction, depth 2, bitwuzla
     - Unbounded, 26 s alone
   * - ``sph_issue_rename cover``
     - Same
     - Both contexts hold shared registers while the pool is empty, and a
       context is flushed with every register it can hold in flight
     - Cover, depth 16, bitwuzla
     - Reached, 92 s alone
   * - ``sph_lsq_moq prove``
     - Memory-order queue, small build, 4 entries
     - The block row of a ready load holds every older ready fence, and
       every older ready store whose range meets the load's or either range
       is unknown. The load is blocked while such a fence or store is
       unfinished or has a burst waiting for its B. An entry outside the
       queue has no burst waiting for its B. A fence completes only when no
       older entry is an unfinished store or has a burst waiting.
     - k-induction, depth 3, bitwuzla
     - Unbounded, 24 s alone (25 s CPU)
   * - ``sph_lsq_moq cover``
     - Same
     - A load waits on an older store whose burst waits for its B, and a
       fence completes with a younger entry behind it
     - Cover, depth 12, bitwuzla
     - Reached at steps 6 and 4, 31 s alone (27 s CPU)

Grant bound
-----------

This is the arbiter's part of the progress rule in the interface
specification (section "Progress within the minimums"). With every cost at
1, as at the rename and select arbiters, fixed weights ``w[c]`` and burst
credits ``B[c]``, a requester ``v`` that holds its request is granted
before the others have taken more than

.. math::

   R = N - 1 + \sum_{c \ne v} C[c]

grants, where ``C[c]`` is ``max(B[c], 4 w[c]) + 4 w[c]`` for a requester that
has not asserted ``wait_i`` since reset, and the accumulator's limit
(:math:`2^{CreditW+2} - 1`, 1023 in the design) for one that has. The proof
carries two facts that give the bound. A requester that has never waited
holds at most ``max(B[c], 4 w[c])`` credit. Before ``v`` has credit, the
others can spend only what they hold, and once it has, the round robin lets
each of them pass at most once more. Because a grant is made in every cycle
with a request, ``R`` is also the wait in cycles at rename, where
``advance_i`` is the grant itself.

Cycle bound
-----------

A requester that keeps ``req_i`` asserted and its cost unchanged is granted,
and the grant taken, within the following number of cycles, not counting
cycles in which a grant is offered and ``advance_i`` is low:

.. math::

   B = (N - 1) \cdot 2^{CreditW + 2}

The bound holds whatever the other requesters do, provided that every weight
and every other requester's cost is nonzero and the held cost is at most
``Quantum`` (4). It is reached when the other requesters enter with
saturated credit, so it is exact. At N = 4 and CreditW 8 it is 3,072 cycles.
A requester with a cost of 0 is always eligible and never pays for a grant,
so it can starve the others. No user of the arbiter sets a cost of 0.

Assumptions
-----------

Every harness starts in reset. Reset may be asserted again at any time.

* Arbiter: the watched requester holds its request and cost until the grant
  is taken, its cost is at most ``Quantum``, every weight is nonzero (the
  configuration turns a written 0 into 1) and every cost is nonzero. The
  grant bound also holds every cost at 1 and every weight and burst credit
  constant after reset.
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
* Rename: micro-ops name only the architectural registers of the map. The
  harness stands in for the ROB with a queue of the renamed destinations of
  each context, asserts ``ctu_issue_rob_full_i`` when the queue and the
  dispatch stage hold 8, and commits the oldest destination in any cycle.
  Its commit carries the committed mapping of ``arch_vd`` as ``old_vd``.
  That equals the ``old_vd`` given at allocation, because the allocation
  check ties it to the speculative map and every older micro-op has
  committed by then. Commits of micro-ops without a destination and flushes
  come at any time, also in the cycle of a commit or a dispatch. The
  configuration is held constant after reset, with shared caps of at most
  the pool's size, and every other input is free.
* Memory-order queue: a memory micro-op commits only for a ready entry that
  its walker has reached (the store walker for stores, the load walker for
  loads and fences), and the last one of an entry only after both walkers
  have left it. An entry takes at most 8 store commits. The store
  drain opens a burst only for a ready, unfinished store in the queue that
  is committed or has committed store micro-ops, with at most 3 bursts open
  per entry, and every B closes an open burst. Descriptors, flushes,
  dispatch, address generation, the sorter, returned lines and faults are
  free.

Rename harness
--------------

The rename harness connects these ports of ``sph_issue_rename``:
``cfg_all_ctx_i`` (only ``preg_shared_cap`` is checked), ``crack_valid_i``
and ``crack_i``, ``ctu_issue_rob_full_i``, ``issue_ctu_alloc_o`` (``valid``,
``ctx``, ``vd_valid``, ``arch_vd``, ``vd`` and ``old_vd``),
``ctu_all_commit_i`` (``valid``, ``vd_valid``, ``arch_vd``, ``vd`` and
``old_vd``) and ``flush_i``. Every other input is free and every other
output is left open. The induction reads these registers of the unit:
``rat_q``, ``commit_rat_q``, ``priv_free_q``, ``shared_free_q``,
``commit_priv_q``, ``commit_shared_q``, ``own_shared_q``,
``shared_count_q``, ``commit_shared_count_q`` and ``shared_cap_q``. A change
of rename that adds a kind of micro-op or moves the flush must keep these
ports and registers, or change the harness to match.

Memory-order queue harness
--------------------------

The queue's harness checks these ports of ``sph_lsq_moq``: ``head_o``,
``tail_o``, ``commit_o``, ``ent_desc_o``, ``ent_ready_o``, ``ent_block_o``,
``ent_blocked_o``, ``ent_unfinished_o``, ``ent_lo_o`` and ``ent_hi_o``, with
``desc_valid_i``, ``desc_ready_o``, ``moq_tail_o``, ``commit_i``,
``burst_inc_i``, ``burst_inc_moq_i``, ``burst_dec_i``, ``burst_dec_moq_i``,
``rpt_valid_o``, ``rpt_done_o`` and ``rpt_grant_i``. It reads the pointer
``wk_q`` of both walkers (``u_load_walk`` and ``u_store_walk``) to place the
commits, and the load walker's ``load_grant`` to tell a fence's report from a
store's. For the induction it also reads ``valid_q``, ``ready_q``,
``committed_q``, ``keep_q``, ``cuops_q``, ``bursts_q``, ``wk_state_q`` of
both walkers and the descriptor pipeline (``b_valid_q``, ``b_idx_q``,
``c_valid_q`` and ``c_idx_q``).

The properties take a store's state from ``ent_unfinished_o`` and from the
bursts opened and closed on ``burst_inc_i`` and ``burst_dec_i``, never from
the queue's own test of a finished store. A change to when a store counts as
finished (for example, a strided or indexed store held until its last
group's lines reach an offer queue) keeps them as they are, although the
induction may then need the new state tied to the model as well.

Simulation checks
-----------------

The properties below are also written as concurrent SVA in bound checkers,
which ``rtl/sph_check.f`` binds into every top-level test. The checkers of the
grant bound and of the memory-order queue have run with the tests of
``dv/tests/list_mem.txt`` on the small build in the simulator
(``make test-sim-small``), where none fired, but not yet in Verilator or on
the large build.

.. list-table::
   :header-rows: 1

   * - Property
     - Concurrent assertions
   * - Arbiter grant
     - ``a_grant_onehot``, ``a_grant_valid`` and ``a_grant_requested`` in
       ``formal/sph_wdrr_arb_props.sv``
   * - Arbiter cycle bound
     - ``a_wait_bound`` in ``sph_wdrr_arb_props``, counted only while the
       assumptions above hold
   * - Arbiter grant bound
     - ``a_grant_bound`` and ``a_grant_each_cycle`` in ``sph_wdrr_arb_props``,
       counted only while every requester asks at cost 1 with a nonzero
       weight (see below)
   * - Memory-order queue
     - ``a_load_block_row``, ``a_load_held``, ``a_burst_in_queue`` and
       ``a_fence_after_b`` in ``rtl/check/sph_lsq_moq_order_check.sv``
   * - Sorter groups and contexts
     - ``a_group_kept`` and ``a_group_context`` in
       ``formal/sph_isc_props.sv``, and the per-layer context check of
       ``sph_isc_check``
   * - Sorter elements
     - ``a_group_elements`` in ``sph_isc_props``, and the per-layer element
       count of ``sph_isc_check``
   * - Sorter order
     - The output order check of ``sph_isc_check``
   * - Sorter line marks
     - ``a_line_head_exact`` in ``sph_isc_props``, and the line membership
       check of ``sph_isc_check``
   * - ROB commit order
     - ``a_commit_allocated_entry`` in ``formal/sph_ctu_rob_props.sv``, and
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
     - ``a_one_owner`` and ``a_private_own`` in
       ``formal/sph_issue_rename_props.sv``
   * - Rename maps
     - ``a_old_vd_current``, ``a_commit_oldest`` and ``a_maps_follow`` in
       ``sph_issue_rename_props``
   * - Shared register cap
     - ``a_shared_cap`` in ``sph_issue_rename_props``, against the cap
       written two cycles before the allocation reaches the ROB

Not proved
----------

* That a sorted group holds exactly the valid (address, element) pairs of
  its input group is not proved. A harness that followed one watched pair
  through every stage did not finish with bitwuzla or yices within several
  minutes, by induction or by BMC past five steps, even with the
  compare-exchange decisions cut free. The sorter checker in ``rtl/check/``
  keeps the element count and the context at every layer in simulation, and
  ``a_group_elements`` in ``formal/sph_isc_props.sv`` compares every output
  group with its input group.
* Sorter order is bounded to depth 16, so it covers the groups that reach
  the output within 16 cycles of reset. The sorter is 13 stages deep.
* Sorter ``dup_drop`` (the last element wins on a duplicate store address),
  ``min_addr`` and ``max_addr`` are checked only in simulation by the bound
  checker.
* The reorder buffer's data path (flags, scalar results, ``vstart`` and the
  committed vtype) is not modelled, and completion of an entry is not
  proved, only safety.
* Rename is proved at the reduced sizes above, not at 40 private and 32
  shared registers. The source registers of a micro-op (``vs1``, ``vs2``,
  ``v0``) are read from the same map as ``old_vd`` but are not checked.
* The queue's ranges (``ent_lo_o`` and ``ent_hi_o``) are taken as the queue
  computes them, and their arithmetic is not proved. The proof ends at the
  queue's outputs. Address generation (which holds unit-stride and mask
  loads on ``ent_blocked_o``) and the read sorter (which holds strided and
  indexed groups on ``ent_block_o`` and ``ent_unfinished_o``) are not part
  of it, and neither is the store drain's own order of bursts and micro-op
  completions, which the proof assumes.
* The grant bound is proved for one grant of the watched requester. The
  select bound of the specification counts four grants (one per row), and
  the rename and select units around the arbiter (the claims on shared
  pools, the registered weights) are not part of the proof. The grant bound
  of a requester that has waited uses the accumulator's limit, not its
  credit when the wait began.
* The memory-order queue's proof assumes that both walkers have left an
  entry before its last commit. Only its own walker's report is a rule of
  the neighbours. The other walker steps over an entry of the other kind in
  one cycle, and commits come at most one a cycle, so it follows from that
  rule, but an attempt to prove it as an assertion instead of an assumption
  was not inductive at depth 3 and was not pursued.
* In simulation the grant bound counts a requester ``c`` at ``max(B[c],
  4 w[c]) + 4 w[c]`` only while its credit has stayed within ``max(B[c],
  4 w[c])`` since the wait began, with no ``wait_i``, no other cost and no
  change of weight or burst credit. Every other requester is counted at the
  accumulator's limit. The configuration writes the weights after reset, so
  a top-level test often checks the looser bound. The rename, select and
  return crossbar arbiters ask at cost 1. The arbiters with a fixed cost of
  7 never meet the condition, and the read port's request arbiter meets it
  only while every request is a single beat.
* Progress within a bound for the minimum shares of the store data buffer
  and of tracker allocation is not proved. The fairness and isolation
  measurements and the ``iso_min_share_*`` tests cover them in simulation.
