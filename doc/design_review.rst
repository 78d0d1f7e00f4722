Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and again later from the plan alone. Each
finding below has a failing case worked through the plan, its severity, the
fix or the reason for none, and the test or run that covers it. "Not covered
yet" means that the part is not built or that no test exercises the case so
far, and the case is in the test plan (doc/test_plan.rst).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 9 30 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Two or four contexts run SpMV with LMUL 8 loads behind a gather.
       Early loads take every read tracker, and the gather finds none,
       because its reserve lived in the shared pool.
     - Serious, deadlock
     - Read-tracker minimum of at least 8 per port for an enabled context.
       Early loads never take the last 8 of their own minimum, and a
       dispatched request beats an early one within a context.
     - ``early_dispatched_deadlock``, ``early_dispatched_deadlock_two`` and
       ``mem_spmv_two_ctx``.
   * - 2
     - ``vsetvli e64,m8``, a gather faulting at element 100, and a younger
       ``vsetvli e32,m1`` already decoded. After the flush decode kept
       e32/m1 and a stale vstart.
     - Serious, wrong data
     - vsetvl forms take ROB entries and update a committed vtype, vl and
       vill, which a flush copies back to decode. Decode clears vstart once
       the instruction that used it is cracked.
     - ``fault_with_younger_vset`` covers the same sequence with a
       unit-stride load faulting on its window, and ``gather_fault_resume``
       and ``mem_gather_fault`` the gather form.
   * - 3
     - A committed ``vse64`` waits for B, an illegal instruction traps, and
       a ``vle64`` of the same address follows the trap-acknowledge. The
       flush had cleared the store's order entry, so the load read stale
       memory.
     - Serious, ordering
     - A flush clears only uncommitted order entries. Committed stores keep
       their entries and byte holds until the last B response.
     - ``flush_keeps_committed_store``. The Murphi message model
       (``make model``) checks the same rule.
   * - 4
     - ``vsoxei64`` with index 3 equal to index 20, or all 64 indices equal.
       The groups' writes left on different IDs with no hold.
     - Serious, last-wins invariant
     - Every write burst waits for the B of any earlier write of its context
       with overlapping bytes on that port.
     - ``drain_independent`` (a second store held behind the first one's
       B), ``scatter_chunk_overlap`` (16 equal indices) and
       ``scatter_indexed`` (repeated indices across groups), and
       ``mem_scatter_dups`` across micro-ops at LMUL 8.
   * - 5
     - ``vle64ff`` with vl 512 where element 200 on returns DECERR trapped
       instead of trimming vl.
     - Moderate, wrong result
     - Decode waits until every line of the load has returned or been cut,
       then trims vl, and traps only at element 0.
     - ``mem_fof`` and ``fof_bus_error`` (SLVERR and DECERR in the middle
       and at element 0), ``mem_fof_window_add``.
   * - 6
     - Three gathering contexts stretch a victim's 16 beats per port to 64
       cycles, and memory queueing adds about 20, for about 1.6 times the
       unloaded latency.
     - Serious, target
     - Trackers are allocated only as AR or AW issue, and deficit
       arbitration keeps a bounded burst credit for an idle context.
     - ``make isolation``.
   * - 7
     - ``vle32 v4``, ``vsll.vi v4`` at e32/m4, then ``vluxei32`` at e64/m8.
       Micro-op 1 reads rows 2 and 3 of v4 but was woken by rows 0 and 1.
     - Serious, wrong data
     - Rename records the index tags, first row and row count, and each
       step checks exactly the rows it reads.
     - ``mem_index_rows`` and ``gather_forms``.
   * - 8
     - ``vmv8r.v v8, v16`` with vl 37 dropped micro-ops 1 to 7.
     - Moderate, wrong data
     - Whole-register moves, loads and stores use n x VLEN / EEW elements
       whatever vl is. vstart still applies.
     - ``xlu_mask_moves`` (``vmv<n>r.v``), ``whole_reg_loads``,
       ``mem_whole_mask`` and ``mem_whole_store_vl1`` (``vs<n>r.v``).
   * - 9
     - ``vsuxei64`` at SEW 64 needs 512 bytes of data and 512 of indices in
       one slot of 512 bytes.
     - Serious, overflow
     - An indexed store reserves 1 plus its index span (2 or 3 slots), and
       every enabled context's minimum is at least 3 slots.
     - ``scatter_indexed`` at both SEWs and index EEWs, and
       ``mem_scatter_slots``. The store data buffer checkers assert that a
       store is taken only into free slots and that the credit never
       promises more than the free slots.
   * - 10
     - At weights 1:1:2:4 a SEW 32 context does twice the element-operations
       per row of a SEW 64 one.
     - Moderate, fairness with mixed kernels
     - None in the arbiters. Costs stay in each resource's own unit, because
       element costs would give gathers eight times a unit-stride victim's
       bandwidth. The target is measured on like kernels and mixed kernels
       are reported.
     - ``make fairness``, mixed SEW report. The gather report waits for
       gathers.
   * - 11
     - Contexts at weights 4 and 1 running the throughput loop split the
       shared RS entries about 67:33, because the loser of a freed entry left
       arbitration without credit.
     - Serious, fairness
     - A context whose head waits only on a shared resource stays a
       requester and keeps gaining credit, and a freed shared resource goes
       to the waiting context with the most credit.
     - ``make fairness``, which misses the target.
   * - 12
     - A SEW 32 gather whose elements 0 and 1 return 120 cycles apart needs
       a half-word write, and the register-file macros have no write mask.
     - Moderate, buildability
     - Half-word writes are read-modify-write in the lane group with
       forwarding, and a load row's old-destination copy runs after its
       active elements land. Splitting each bank into two 32-bit macros was
       not taken, because it doubles the macro count for a case the
       throughput loop never hits.
     - ``lg_memory`` and ``lg_random`` of the lane group testbench
       (``make test-lane-group``): SEW 32 words split between load writes
       cycles apart, and partly delivered rows copied from the old
       destination. ``gather_forms`` runs SEW 32 gathers at the top level.
   * - 13
     - Two compare-exchange layers per sorter stage take about 2.8 ns at the
       slow corner.
     - Moderate, timing
     - One layer per stage, ten stages plus the merge stages.
     - Synthesis of the sorter alone (``make synth-units``) meets 400 MHz
       at the slow corner with 15 ps of setup slack before layout.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 9 30 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - ``vsuxei64`` fed by a slow FMA, then ``vluxei64`` on the same table,
       both at LMUL 8. The gather's sorted groups cannot request lines past
       the scatter, fill the sorter and its output, and the scatter's drain
       then waits behind them. Every context's indexed and strided work
       stops.
     - Serious, deadlock
     - Sorted groups wait in per-context load and store buffers behind the
       sorter. A group enters the sorter only when its buffer has room, and
       store drains pass blocked loads.
     - The Murphi pipeline model (``make model``) finds the deadlock when
       the admission rule is removed and none with it. Strided loads follow
       the admission rule (``strided``, ``random_stream``). The gather and
       scatter case has no simulation test yet (indexed accesses are not
       built).
   * - 15
     - ``vredsum.vs v10, v8, v1`` at LMUL 4 reads v8 to v11, but micro-op 0
       renames v10 before micro-op 2 reads it. Masked compares and
       reductions writing v0 trapped as illegal.
     - Serious, wrong data
     - Reductions and compares capture every source and mask tag before the
       destination is renamed, and free the old destination when the last
       micro-op commits. Decode allows vd = v0 for masked compares and
       reductions.
     - ``xlu_reduce`` and ``xlu_compare``.
   * - 16
     - With vl = 0, ``vmv.x.s`` was dropped with every other micro-op past
       vl, and the core got a stale scalar with good status.
     - Serious, wrong data
     - A micro-op that returns a scalar is never dropped. ``vmv.x.s`` and
       ``vfmv.f.s`` ignore vl and vstart, ``vcpop.m`` returns 0 and
       ``vfirst.m`` returns -1 at vl = 0.
     - ``mv_x_s_vl0`` and ``xlu_scalar``.
   * - 17
     - One context's FP32 ``vfredosum`` holds the cross-lane unit for about
       192 cycles a step, so another context's masked LMUL 8 ``vadd.vv``
       waits about 1,500 cycles for its mask steps.
     - Serious, isolation
     - The cross-lane unit arbitrates every cycle and keeps an ordered sum's
       row and accumulator per context, so other contexts use it while an
       add is in flight.
     - ``xlu_redsum_latency`` and ``xlu_directed_osum_neighbour``.
   * - 18
     - Four contexts enabled, three idle. Each idle one keeps its minimum of
       3 store slots, so the active one holds 7 of 16, and its LMUL 8 loop
       reaches about 70% of the throughput target.
     - Serious, target
     - The large build's store data buffer has 32 slots, so one active
       context holds at least 23 beside three minimums.
     - ``make throughput``, second run with the other contexts enabled and
       idle.
   * - 19
     - Three contexts fill the shared register pool with architectural state
       and go idle. A fourth context's LMUL 8 loop then reaches at most 76%,
       although an idle context's share should go to the others.
     - Serious, isolation
     - Rename moves architectural state from shared registers into free
       private registers of the same context with copy micro-ops, also
       while the context is idle, and returns the shared registers.
     - ``iso_shared_return`` and ``make throughput`` with
       ``shared_holders``. The test is a known issue, because it fails
       before its check, and the measurement was not run.

Third review
------------

The changes made since the second review were reviewed from the documents
alone: the registered dispatch stage, claims on shared pools, the stale-epoch
rule, the lane group's load-row path and operand collector, both sides of the
load-store queue and the cross-lane unit. The stale-epoch rule, the claims,
the readiness counting of RS entries, ROB entries and cross-lane jobs on the
dispatch stage, the order of index transfers against stores and the sorter's
buffer admission rule were worked through without a fault.

.. list-table::
   :header-rows: 1
   :widths: 4 30 9 30 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 20
     - A context has 4 free store data slots. Rename grants micro-op 0 of a
       ``vsuxei64`` at SEW 32 (3 slots), and in the next cycle the credit
       counts it as one slot, so micro-op 1 (3 more) is granted as well.
     - Serious, overflow
     - The store data buffer counts the store on the dispatch stage as 1
       plus its index slots, and rename grants a store only when the credit
       covers all of its slots.
     - The store data credit checker (``sph_lsq_sdb_credit_check``), with
       the indexed store tests.
   * - 21
     - ``vle64.v v8`` with vl 64. The burst of rows 2 and 3 returns first
       and both rows are posted. Line 1 of the other burst then returns
       SLVERR, a fault at element 8, and rows 2 and 3 still hold loaded
       elements past vstart.
     - Serious, wrong data
     - Fixed without repair posts. The load-store queue posts no row of a
       load micro-op until every line of the micro-op has returned or been
       cut, so the fault is known before the first post. Each post delivers
       only the halves below the fault, and the lane group merges every
       other half from the old destination. Rows of a load therefore wait
       for its last line instead of chaining as each row arrives.
     - ``mem_load_error_late``, which holds line 0 of ``vle64.v`` (vl 64)
       until every other line has returned, answers line 1 with SLVERR, and
       stores the elements from vstart, which must keep their old values.
   * - 22
     - The throughput loop needs about 120 lines in flight per port, but
       early loads may not take the last 8 trackers of the minimum, so at
       reset values a context holds at most 104 lines per port, about
       85% of the bandwidth with no margin.
     - Serious, target
     - Fixed for a context that runs alone. The interface specification
       gives it a read-tracker cap of 120, so early loads may hold 120 lines
       per port. At reset values a context still holds at most 96 early
       lines per port, and the loop reaches 12.05 FMAs a cycle there
       against 12.94 with the single-tenant caps (both below 13.6).
     - ``make throughput``, which runs both.
   * - 23
     - ``vfmacc.vv`` with vs1, vs2 and vd on even registers, beside a
       ``vse64`` of an even register. The FMA rows need three reads of one
       bank in four cycles, a store transfer row takes one of them, and the
       oldest-first collector then slips a cycle on every store row.
     - Moderate, target
     - Fixed. A transfer row reads only a bank that the collector leaves
       idle, and after 8 cycles of waiting it goes ahead of the collector
       once. Write-back per bank write port is unchanged.
     - ``lane_rate_fmacc``, whose second batch interleaves each
       ``vfmacc.vv`` at LMUL 8 with a ``vse64`` at LMUL 4 of one of its
       sources and needs 0.95 FMA rows a cycle in every lane group.
   * - 24
     - A masked ``vadd`` of a context inside its minimums waits for its mask
       step behind three contexts that hold their cross-lane credit, about
       110 cycles that the stated commit bound leaves out.
     - Moderate, stated bound
     - The bound in the interface guide (section "Progress within the
       minimums") now carries a cross-lane term of two cycles per read grant
       the XLU can give before the mask read, from its weighted arbitration
       at row-step granularity and the other contexts' credit, plus 6. At
       reset values a masked micro-op commits within 454 cycles.
     - ``iso_min_share_xlu``, which checks a masked ``vadd.vv`` against the
       restated bound beside three contexts running register gathers.

Fourth review
-------------

The changes made since the third review were reviewed from the documents
alone: fault-only-first loads, mask loads and stores and whole-register
stores, the window check of strided and indexed stores before commit, load
posts after every line of the micro-op, the arbiters' credit refill and
shared tracker claims, the weighted store data buffer read port, the store
drain's port buffers and the write port's copy register, the cross-lane
pipeline stages, the cross-lane term of the commit bound and the dropped
writes of flushed lines. The commit bound's arithmetic, the throughput
loop's store data buffer budget and the write port's tracker check were
worked through without a fault. Findings 28, 30, 31 and 32 were fixed
afterwards. The answers to 25, 26, 27 and 29 come from reading the RTL, not from a new
test.

.. list-table::
   :header-rows: 1
   :widths: 4 30 9 30 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 25
     - On port 0, context A waits on the shared read trackers with credit
       40, which are held by context B's early lines. B's dispatched
       single-beat read inside its minimum has no credit. If no refill
       happens while A holds credit, B is never granted, and A's burst
       never fits.
     - Serious, deadlock
     - No change. The arbiter refills when a context that can be granted
       requests and none of those has the credit, and a context that waits
       on a pool comes in on the wait input, so A neither starts nor blocks
       the refill and B gets credit. B's dispatched read also takes one of
       the 8 trackers of its minimum that early loads may not take, so A's
       claim on the shared pool never holds it. The document now says that
       only requesters decide a refill.
     - Not covered by a test that forces the case.
   * - 26
     - 15 older instructions wait at rename and an unmasked ``vle64ff.v``
       starts early. If the LSQ answered before the load's micro-ops left
       the full instruction queue, decode would have no room for the
       closing ``vset`` entry.
     - Serious, hang
     - No change. The LSQ answers only after its walker has left the load's
       last micro-op, and the walker takes a micro-op only after dispatch,
       so the load has left the queue. The issue checker asserts room at the
       push.
     - The assertion in ``sph_issue_ctx_check``, with ``mem_fof`` and
       ``mem_fof_window_add``.
   * - 27
     - ``vle64ff.v`` at LMUL 2, vl 128. Every line of micro-op 1 returns
       first, then line 5 of micro-op 0 returns SLVERR, so vl becomes 40.
       If micro-op 1 had been posted as delivered, its register would
       commit loaded data past the new vl.
     - Moderate, wrong data
     - No change. The walker posts the micro-ops of a load in order, so
       micro-op 1 is posted only after every line of micro-op 0 has
       returned, when the trimmed vl is known.
     - ``fof_bus_error``.
   * - 28
     - ``vle64.v v8`` and a dependent ``vfmacc``. Line 0 returns at cycle
       40 and the last line at cycle 300. Because posts wait for every line
       of the micro-op, the FMA on row 0 starts at cycle 300, while the
       requirements ask for chaining on the first returned beats.
     - Moderate, requirement
     - Fixed. Row ``r`` of a load micro-op is posted once address
       generation has passed the micro-op, every line counted at or below
       row ``r`` has returned and the earlier micro-ops are posted. A line
       is counted under the lowest row that it writes, so a read error
       found later lies above every posted row and no repair from
       ``old_vd`` is needed.
     - ``chain_fmacc`` and the load tests, with the LSQ checker's
       assertions on post order, on writes after a post and on lines
       returned after their row was posted.
   * - 29
     - An older ``vle64`` traps while a ``vle64ff.v`` behind it waits. A
       flush clears decode's hold and a later answer outside a hold is
       dropped, but an answer for the flushed load that arrives after a new
       fault-only-first load was accepted would be taken, because
       ``fof_done_t`` carries no epoch.
     - Moderate, wrong vl
     - No change. A waiting fault-only-first load is not committed, so a
       flush moves the memory-order queue's walker past it and its answer is
       never formed. The LSQ also drops a pending answer at the context's
       flush and sends none in the flush cycle, and decode drops an answer
       in the flush cycle. Carrying the epoch in ``fof_done_t`` would make
       the rule local to decode.
     - ``mem_fof_window_add`` (an older load traps while a ``vle64ff.v``
       waits behind it).
   * - 30
     - A ``vs8r.v`` faults at byte 3,000. The fault element and vstart hold
       at most the largest element index at SEW 32 (1,023 on the large
       build), so the reported vstart is wrong and the store cannot be
       resumed.
     - Moderate, wrong vstart
     - vstart is log2(VLEN) bits (12 on the large build, 10 on the small
       build) in decode, the ROB's next and committed vstart, the flush,
       the completion response and the fault element of ``lsq_done_t``.
     - ``mem_whole_store_far_fault``, a ``vs8r.v`` faulting at byte 3,000
       and a ``vs4r.v`` at byte 1,540 on the large build, both resumed from
       vstart, and ``mem_whole_store_vstart``.
   * - 31
     - A ``vsuxei64`` passes its window check, then an APB write lowers the
       window bound before the store drains. The drain drops the elements
       now outside the window without an error, while a ``vse64`` in the
       same position writes past the new bound.
     - Moderate, stated rule
     - Stores are checked before commit only. The drain no longer reads the
       window and writes every element that passed, and the interface guide
       (section "Registers") and the memory ordering guide state the rule.
     - ``mem_store_window_after_check`` and ``mem_store_window_lowered``,
       which lower the bound by APB after a ``vsuxei64``, a ``vsse64`` and a
       ``vse64`` have committed and before they drain.
   * - 32
     - The rename and RS select bounds let each other context spend a full
       refill before the victim, while the cross-lane term allows one more
       grant each. Counted the same way, the masked bound is 478 cycles at
       reset values, not 454.
     - Minor, stated bound
     - The cross-lane term counts a refill per other context, as the rename
       and select bounds do, and the guide notes that the arbiter passes the
       grant round robin after every grant. The masked bound at reset values
       is 478 cycles.
     - ``iso_min_share_xlu``, against the restated bound. It measures 23
       cycles.

Fifth review
------------

The plan of five changes was reviewed from the documents before it was
built: load rows posted as their lines arrive, vstart wide enough for
whole-register accesses, stores checked once before commit, ``vlm.v`` from
any byte address and the restated cross-lane term of the commit bound. The
widths and the commit bound were recomputed without a fault (478 cycles at
reset values, 3,439 with the shared-pool case). A ``vle64.v`` at LMUL 2 with
SLVERR on a line that both micro-ops share, after rows 0 to 2 were posted,
was worked through without a fault, because row 3 cannot be posted before
that line returns.

.. list-table::
   :header-rows: 1
   :widths: 4 30 9 30 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 33
     - Small build, masked ``vle64.v v8`` with vl 16 and v0 = 0x00F0 from a
       line-aligned base. Line 0 serves elements 4 to 7 only, so it is
       counted under row 1. Row 0 holds no active element, is posted and
       merged from ``old_vd``, and then line 0's write enables the halves of
       the masked-off elements 0 to 3 in row 0, so memory data lands in
       masked-off elements.
     - Serious, wrong data
     - Each line is counted under the lowest row that its write touches, and
       that row travels with the request and its read tracker, so no write
       reaches a posted row. The LSQ checker asserts this for every load
       write.
     - The checker's assertion in every load test, and the load path
       testbench's masked loads.
   * - 34
     - An early ``vle64.v`` in memory-order entry 5 sends line 0, an older
       illegal instruction flushes the context and the load is decoded
       again into entry 5. The dropped R of the old line then decrements
       entry 5's count, so row 0 is posted before the new line is written.
     - Moderate, wrong data
     - A line is done only after its writes were accepted in every lane
       group. A line whose read tracker was dropped by a flush is neither
       written nor reported, whatever its epoch, and a new entry starts with
       its counts at zero.
     - ``iso_flush_early_reads`` and the checker's assertion that no line
       returns after its counted row was posted.
   * - 35
     - The host moves a window from [0x8000_0000, 0xC000_0000) to
       [0x1000_0000, 0x2000_0000) and writes WIN_BASE_LO first. Until the
       bound is written the window is [0x1000_0000, 0xC000_0000), and a
       ``vsuxei64`` element at 0x5000_0000 passes its check in that gap.
     - Moderate, isolation
     - Writes to WIN_BASE_LO, WIN_BASE_HI and WIN_BOUND_LO are staged, and
       the write to WIN_BOUND_HI moves all four into use in one cycle. Every
       window check latches base and bound together.
     - ``iso_window_move``
   * - 36
     - The host lowers context 1's bound and gives the freed memory to
       context 2. A store of context 1, checked under the old window and
       waiting behind a held B, writes into context 2's memory later, and
       no register shows when context 1's accesses are over.
     - Moderate, stated rule
     - STATUS (0x4C) bit 0 is set while the context has memory-order
       entries or holds read trackers. The interface guide tells you to wait
       for it to clear before reusing the old window's memory, and says that
       instructions in flight at the write may see either window, element by
       element.
     - ``iso_mem_busy``
   * - 37
     - ``vlm.v`` from 0x103E with vl 64 takes register bytes 0 to 3 from
       lines 0x1000 and 0x1040. Load writes work in 32-bit halves, so the
       second line's write overwrites the first line's bytes, and SLVERR on
       line 0x1040 (fault at byte 2) cannot be delivered.
     - Serious, wrong data
     - Load writes carry byte enables (``keep_bytes``) for the words at each
       end of a line, and a mask load's posts carry the end of the delivered
       body, which cuts the row's byte bounds. The window is checked byte by
       byte for ``vlm.v``.
     - ``mem_vlm_offsets`` (offset 61, SLVERR on the second line, trap at
       byte 3)

Review for closure
------------------

The changes planned for closure (the flush distributed through boundary
registers, FP reductions at row rate, a weighted index path, copy
micro-ops, a streaming store drain and a deeper memory-order queue) were
reviewed from the plan alone, and the plan carries the fixes of C1 to C6.

.. list-table::
   :header-rows: 1
   :widths: 4 30 9 30 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A weight-1 context's scatter line waits at the sorter's exit for an
       earlier group's B, and every other context's gathers stop behind it.
       An early strided load enters the sorter ahead of an older indexed
       store whose range is still unknown and blocks the store's groups.
     - Serious, isolation and deadlock
     - A group enters the sorter only with its place reserved in its own
       context's buffer after the sorter (loads and stores apart), and a
       load group only once its ordering lets it request lines.
     - ``sorter_store_strided`` (an indexed store, then an early strided
       load of the same context, beside three gathering contexts, under
       the cycle watchdog) and ``sorter_hold_rate`` (gathers keep their AR
       rate beside a scatter held on a byte hold).
   * - C2
     - A ``vsuxei64`` whose last group touches a histogram bin, then a
       ``vse64`` of zeros over the histogram. The cutter's burst reaches
       staging before the scatter's line leaves the sorter and goes first.
     - Serious, wrong data
     - A cutter burst waits while an older store of its context has groups
       in the sorter or the store group buffer.
     - ``scatter_zero_fill``, memory checked against the reference model.
   * - C3
     - Rename renames a micro-op in the cycle the CTU decides a flush, and
       decode sends a younger load's descriptor. Wiped, the register
       leaks; kept, a ROB entry never completes.
     - Serious, register leak or hang
     - Every transfer carries its epoch, receivers drop stale ones, the ROB
       drops an allocation of an old epoch, and rename rebuilds its maps
       and free lists from the committed copies.
     - ``flush_busy_front`` (traps while rename, decode and dispatch are
       busy, past the private list's spare count, with the ownership
       checker on) and ``nine_traps``.
   * - C4
     - A ``vse64`` faults at element 37. If the flush clears uncommitted
       stores before the commit, elements 0 to 36 are lost, and if the RAT
       is restored first, a register has two owners.
     - Serious, wrong data
     - The CTU commits the faulting micro-op one cycle before it flushes,
       and commits and flushes reach every unit through the same depth.
     - ``fault_mid_vector`` (store and load faults mid-vector beside other
       contexts, memory checked against the reference model) and the
       checkers' ownership assertions.
   * - C5
     - Spike adds ``vfredusum`` in element order, so a program test whose
       expected value comes from a tree-ordered sum could differ.
     - Moderate, test oracle
     - The reference model reduces ``vfredusum`` in the tree order that
       the microarchitecture guide specifies. No program test takes an
       expected value from a ``vfredusum`` (see the test plan).
     - The program tests, with the test plan's note, and ``fred_order``
       against the model.
   * - C6
     - A full 16-entry memory-order queue at half the throughput rate
       follows from decode running ahead of a slower stage, so the queue
       depth alone does not show which stage was slow. The slow stage was
       the report walker, which posted no load row while an older store of
       the context waited for its data.
     - Moderate, target
     - The memory-order queue has 32 entries in both builds, loads and
       stores have walkers of their own, and ``make throughput`` prints
       each queue's idle FMA cycles while it is full.
     - ``make throughput``, not run on this RTL.

Review of the closure changes as built
--------------------------------------

The plan's text for copy micro-ops, unordered FP reductions, the streaming
store drain, the distributed flush and the transfer rows was reviewed from
the documents alone, by a reviewer who read no RTL. The review ran while
the RTL of these changes was being written, not before it. No fault was
shown in the transfer row change.

.. list-table::
   :header-rows: 1
   :widths: 4 30 9 30 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A committed ``vsoxei64`` drains when a younger load of its context
       traps. The drain's rule keeps the store's groups in the sorter, but
       the flush's rule drops every transfer of an old epoch, so the groups
       would be lost and the store would never finish.
     - Serious, wrong data and hang
     - The RTL as built already exempts the drain. No receiver of drain
       reads, sorter store groups, the store group buffer, offer queues or
       staging compares an epoch, and the LSQ raises no stale indication
       for them. The rule is now a row of the flush table in the
       microarchitecture guide and is stated in the drain section of the
       memory-ordering guide.
     - ``make test-store`` flushes the drain's context 8 times while
       scatter groups are in the drain and the sorter, and memory must
       match the reference. A copy whose sorter drops store groups on a
       flush fails it. ``flush_keeps_committed_store`` covers a unit-stride
       store at the top level, and ``flush_during_scatter`` traps a younger
       load while a long scatter of its context drains, though at the
       ports it can only show that some of the scatter's lines were sent
       before the trap, not that a group sat in the sorter.
   * - R2
     - A ``vsuxei64`` of one group, then a ``vle64`` of the same line. The
       store counts as drained once its group is read, but its burst is
       counted only when it reaches an offer queue about 16 cycles later,
       so the load can pass it.
     - Serious, wrong data
     - The RTL as built counts a strided or indexed micro-op as drained
       only when the line poster has retired its last group, that is when
       every line of it has entered an offer queue. The document text that
       said "once its last group has been read" is corrected, and the rule
       and its effect at the ports are stated in the drain section.
     - ``sph_lsq_drain_check`` asserts in every top-level test that a
       store counted as finished has no group between its drain read and
       the offer queues. ``store_then_load_line`` runs the directed case
       with an indexed and a strided store and a fence at the shortest
       memory latency.
   * - R3
     - A weight-1 drain beside three weight-8 strided load streams. The
       drain may read until 16 groups are unposted, but only 4 fit in its
       queue in front of the sorter.
     - Serious, wrong data
     - The RTL as built withholds the read while stages 1 and 2 and the
       queue hold 4 groups, beside the 16-group credit. The rule is now in
       the drain section.
     - ``sph_lsq_drain_grp_check`` asserts that the queue never overflows
       and that no group is read without room. ``make test-store`` drains
       16 weight-1 scatters beside weight-8 load groups at the intake and
       checks that the queue fills. A copy without the withhold fails it.
       ``drain_weighted_intake`` runs the case at the top level.
   * - R4
     - An indexed load group that waits at the shared index reader's output
       for its context's intake turn holds the reader for every context.
     - Moderate, isolation
     - Not fixed in this release. One output register per context would
       free the reader.
     - Not covered yet.
   * - R5
     - The drain rate tests include the pipeline fill in their window, and
       a scatter of distinct lines holds one write tracker per line for its
       B latency, so 90% needs a short memory latency and lines that
       alternate ports.
     - Moderate, target
     - Not fixed. The rate tests should measure steady state at a stated
       latency.
     - ``scatter_rate``, ``scatter_lines_rate`` and ``strided_store_rate``
       (see the known issues).
   * - R6
     - A 512-element ``vfredusum`` whose micro-op jobs each wait for their
       rows to leave the tree takes about 400 cycles against the 200-cycle
       bound.
     - Moderate, target
     - A micro-op other than the last pops once its rows are in the tree,
       and only the last one waits for the tree and the final chain. The
       200 cycles count from the later of the last source row being ready
       and the first micro-op heading its context's queue with no older job
       of its context.
     - ``xlu_fredusum_latency``, with sources ready before issue, loaded
       just ahead, and ready behind an older ``vfredosum``.
   * - R7
     - A ``vle64`` at LMUL 1 faulting at element 5. Committing the faulting
       micro-op one cycle before its trap could send an ordinary response
       and then the trap response.
     - Moderate, stated rule
     - The commit of a faulting micro-op sends no response; only the trap
       response goes with the flush.
     - ``window_fault``, ``fault_mid_vector`` and the core models, which
       fail on an unexpected response.
   * - R8
     - Two contexts keep rename busy every cycle with ``vsetvli``, and an
       idle context never gets a cycle for its copy micro-ops.
     - Moderate, stated rule and isolation
     - A ready copy goes ahead of cracked micro-ops in one rename cycle in
       eight, the contexts with copies taking turns. The microarchitecture
       guide states the bound on the return of ``S`` shared registers.
     - An issue checker assertion fails when a ready copy waits 8 cycles
       for each context of the build. ``copy_under_busy_rename`` keeps
       rename busy with a ``vsetvli`` a cycle beside an idle context that
       holds shared registers, against the stated bound, and
       ``iso_shared_return`` times the return behind a loop.
   * - R9
     - A disabled context's copy micro-op takes an RS entry inside an
       enabled context's unused minimum.
     - Moderate, isolation
     - A disabled context sends no copies and keeps its shared registers
       until it is enabled again.
     - An issue checker assertion fails on a copy of a disabled context.
       ``copy_disabled_ctx`` disables a context that holds shared
       registers and checks that no other context waits for an RS entry.
   * - R10
     - The reduction latency test asks the small build for 512 elements at
       SEW 64 and LMUL 8, past its VLMAX of 128.
     - Minor, target
     - The small build's case is VLMAX at LMUL 8 (128 elements at SEW 64
       and 256 at SEW 32), with the same bound.
     - ``xlu_fredusum_latency`` on the small build.
