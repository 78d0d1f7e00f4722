Test plan
=========

The block is verified at the top level by a SystemVerilog testbench of plain
classes. Four core models drive the issue channels and check every
completion response in order, an AXI4 memory model per port serves memory
with 40 to 300 cycles of latency, out-of-order responses, backpressure on
every channel and injected SLVERR and DECERR, and an APB host configures the
block. A transaction-level reference model, written from this documentation
alone, executes every accepted instruction in program order and predicts
each response and the final memory image. Vector registers are checked by
storing them to memory at the end of a test. FP results of the model come
from the host's IEEE arithmetic, independent of the design. The model's FP
reductions are themselves checked against SoftFloat by ``make test-model``
(see "Reference model check" below).

Every test runs on both builds, in the simulator and in Verilator, from a
random register state, with assertions on, and ends under a cycle watchdog.
``make test`` runs the lists ``dv/tests/list*.txt`` on seed 1. The
cross-lane tests (``dv/tests/list_xlu.txt``) predict the results of the
instructions that the reference model does not cover yet from the model's
register state, through the test's ``predict`` hook.

Tests that are known to fail are listed with their reason in
``dv/tests/known_issues.txt`` and in the README. Each line gives the test,
the build it fails on (``build=large``, ``build=small`` or ``build=both``)
and, where one rate target is missed, the check that misses it
(``check=intake_rate``). A test that misses a rate records the miss and
runs on, so its memory, register and other checks still decide, and then
ends with one failure line per miss that names the check, for example
``TEST FAILED: scatter_rate: check intake_rate: ...``. The rate checks are
``intake_rate`` (``scatter_rate``), ``w_rate`` (``scatter_lines_rate`` and
``strided_store_rate``) and ``gather_rate`` (``sorter_hold_rate``). A
failure counts as known, and does not fail the target, only when its test,
build and check match a line and no other check, assertion, time-out or
crash was reported. Every run of ``dv/run_tests.py`` is told its build
(``--variant``). A listed test that passes is reported as passing. Mutant
and coverage rows of the file give no build or check.

Directed tests
--------------

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``main_e64_m1``, ``main_e64_m8``, ``main_e32_m1``, ``main_e32_m8``
     - vsetvli, vle issued early, vadd.vv, vfadd.vv, vse at LMUL 1 and 8,
       SEW 64 and 32
   * - ``alu_forms``
     - Every integer and FP operation of the subset in every form
   * - ``partial_vl``
     - vl below VLMAX and not a multiple of a row, tail undisturbed
   * - ``strided``
     - vlse64 with positive, negative and zero stride
   * - ``mv_x_s``, ``mv_x_s_vl0``
     - vmv.x.s to the core, also with vl = 0
   * - ``masked_add``
     - A masked vadd.vv with v0 loaded from memory
   * - ``vector_csr``
     - Reads of vl, vtype, vlenb and a vstart write used by the next
       instruction
   * - ``illegal_trap``
     - Illegal instruction, discarded younger instructions,
       trap-acknowledge, continue
   * - ``window_fault``
     - vle64 faulting mid-vector on the window, resumed from vstart
   * - ``load_bus_error``
     - SLVERR and DECERR on R in the middle of a unit-stride and a strided
       load, trap at the lowest element of the line, resumed
   * - ``mem_load_error_late``
     - vle64.v with vl 64 whose line 0 is held until every other line has
       returned and whose line 1 returns SLVERR. The trap must come at
       element 8, a store from vstart must find the old values, and the load
       is then resumed from vstart
   * - ``mem_store_window``
     - Strided stores (``vsse32``, ``vsse64``, one masked) and indexed
       stores (``vsuxei``, ``vsoxei``, index EEW 32 and 64, SEW 32 and 64,
       LMUL 1 and 8, masked and not, with a masked-off index far outside the
       window) faulting on the window part way through, and one misaligned
       indexed store. At each trap vstart must be the faulting element, the
       active elements below it must have been written and no byte at or
       above it, before the handler grows the window and the core resumes
       from vstart. Seeds 1 to 3
   * - ``mem_mask_offsets``
     - ``vlm.v`` from line offsets 0 to 3 and 60 to 63 with vl not a
       multiple of 8, half of them from a vstart above 0, each followed by a
       dependent ``vmand.mm`` and a ``vsm.v`` from the same offset. Two of
       them get SLVERR on their second line and two fault on the window
       inside the body. Each trap must report the faulting byte in vstart,
       and the load is resumed from it. The bytes of every mask register
       outside the body must keep their old values. Seeds 1 to 3
   * - ``mem_whole_store_vstart``
     - ``vs4r.v`` and two ``vs8r.v`` faulting on the window past byte 1,023
       (large build) or 255 (small build). The response and a ``csrr`` of
       vstart must give the faulting byte, the bytes below it must be
       written and none above it before the core issues the store again,
       and that store must write each remaining byte exactly once. Seeds 1
       to 3
   * - ``mem_store_window_lowered``
     - A ``vsuxei64.v``, a ``vsse64.v`` and a ``vse64.v`` commit while AW is
       held low, then the window bound is lowered below part of each, and AW
       is released. Every element must be written, with no trap and no
       imprecise error. A ``vsuxei64.v`` issued after the window write must
       trap at its first element past the new bound. Seeds 1 to 3
   * - ``mem_load_error_rows``
     - ``vle64.v`` at LMUL 1 and 8, each followed by a dependent
       ``vfmacc.vv``. Every line of the load is held until all are
       requested, the memory model then returns them from the highest down,
       and a line of a lower row returns SLVERR last. The load must trap at
       the lowest element of that line with the elements below it loaded and
       the rest of the destination unchanged. The ``vfmacc.vv`` must get no
       response and leave its destination unchanged. Seeds 1 and 2
   * - ``fault_with_younger_vset``
     - A load faulting at element 100 with a younger vsetvli already
       accepted, resumed with the vtype the trap left
   * - ``multi_ctx_window_faults``
     - Every context faults once at a different element while the others
       keep running
   * - ``stale_read_two_flushes``
     - An early read held on AXI across two flushes of its context, then a
       store and a reload of the same line
   * - ``flush_keeps_committed_store``
     - A committed store waiting for a long B survives a flush, a later load
       sees its data, and a FENCE completes only after the B
   * - ``store_slverr``
     - SLVERR on B after commit: error output, error status and store_err
   * - ``store_err_two_ports``
     - With every context enabled and its interrupt on, a one-element
       ``vse64.v`` of the last context on port 0 and one of context 0 on the
       last port get SLVERR and DECERR, and their B responses are held and
       then handshaken on the same edge (back to back on the small build's
       one port). Twelve cycles later both contexts must show ERR_STATUS,
       ERR_ADDR at the burst's line, ``vpu_core_error_o``, their IRQ_STATUS
       bits and ``store_err`` on the next ``csrr``. Two rounds, with the
       responses swapped
   * - ``rs_limit_lowered``
     - Twelve ``vfmacc.vv`` at SEW 64 and LMUL 8 on context 0, with its RS
       limit written to minimum 2 and cap 0 four cycles after the first is
       accepted. Every result must match the reference model, with no
       assertion
   * - ``rs_limits_random``
     - Every context runs random loads, stores and ``vfmacc.vv`` at LMUL 1
       to 8 while RS minimums and caps are lowered and raised at random
       times, with every result checked. Seeds 1 and 2
   * - ``gather_one_line_ei64``, ``gather_one_line_ei32``
     - A ``vluxei64.v`` and a ``vluxei32.v`` at SEW 64 and vl 16 whose
       indices all fall in one 64-byte line, with 80 cycles of memory
       latency, must make exactly one AR request and load the model's data
   * - ``all_ctx``
     - Every context runs the main path at once on disjoint windows
   * - ``random_stream``
     - Random streams of the supported subset on every context against the
       reference model
   * - ``reset_idle``, ``reset_mid_traffic``
     - Reset alone and in the middle of traffic on every interface, every
       ready and valid output low during reset, an access on every port in
       the first cycle after reset
   * - ``disabled_ctx``
     - A disabled context never accepts an instruction
   * - ``xlu_compare``, ``xlu_fcompare``
     - Integer and FP compares in every form at SEW 32 and 64, LMUL 1 to 8,
       masked and not, vl below VLMAX, the destination on a source and on
       v0, NaNs and signed zeros, invalid flags
   * - ``xlu_reduce``, ``xlu_freduce``
     - Every integer and FP reduction at SEW 32 and 64 and LMUL 1 to 8,
       masked and not, vl below VLMAX and 0, the destination on a source and
       on v0, every rounding mode
   * - ``xlu_scalar``
     - ``vcpop.m``, ``vfirst.m`` (masked, empty mask, vl = 0),
       ``vfmv.f.s``, ``vmv.s.x`` and ``vfmv.s.f`` (with an unboxed FP32
       scalar and vl = 0)
   * - ``xlu_mask_logic``
     - The eight mask-register operations with vl below VLMAX, and
       ``vmv<n>r.v`` for every n with vl below VLMAX
   * - ``xlu_merge``
     - ``vmerge`` in every form and ``vfmerge.vfm`` at SEW 32 and 64, LMUL
       1 to 8, vl below VLMAX, with vd on vs1, on vs2 and on both
   * - ``xlu_gather``
     - ``vrgather`` in every form at SEW 32 and 64, LMUL 1 to 8, masked and
       not, vl below VLMAX, indices and a scalar past VLMAX
   * - ``xlu_all_ctx``
     - Reductions, compares and mask counts on every context at once
   * - ``xlu_osum_neighbour``
     - Short reductions of one context beside long ``vfredosum`` of
       another, against the latency bound of the microarchitecture guide
   * - ``regmap``
     - Every register's reset value, read and write with byte strobes,
       RW1C, and PSLVERR on unmapped addresses and refused writes
   * - ``dispatch_fill``
     - Every context fills the RS banks, its ROB and the store data buffer
       behind held loads, with random weights, minimums and caps, and row
       events arriving in the cycle after dispatch
   * - ``nine_traps``
     - Nine traps in a row on one context while a dropped read of its first
       epoch is held for 300 cycles, then a store and a reload of the line
   * - ``csr_vstart_trap``
     - vstart written by each CSR form, an illegal instruction, the
       acknowledge, then a read of vstart and a load that starts from it
   * - ``lane_rate_fmacc``
     - 16 ``vfmacc.vv`` at SEW 64 and LMUL 8 on loaded operands. A probe
       bound into each lane group counts the accepted FMA row steps from the
       first to the last, and the test fails below 0.95 per cycle in any
       lane group
   * - ``mem_mask_store_tail``
     - ``vsm.v`` at byte offsets into filled memory with vl not a multiple
       of 8 or 32, at vl 0 and with vstart inside a word. The bytes past
       ceil(vl / 8) and below vstart must keep their old values
   * - ``mem_mask_load_vadd``
     - ``vlm.v`` into v0 with vl not a multiple of 8, each followed at once
       by a ``vadd.vv`` under v0, at SEW 32 and 64 and LMUL 1 to 8, and
       once with vstart inside a word. The bytes of v0 past the load keep
       their old values
   * - ``mem_vlm_offsets``
     - ``vlm.v`` from byte offsets 1, 2, 3, 61 and 63 of a line with vl not
       a multiple of 8 and vstart 0 or above, each followed at once by a
       ``vmand.mm`` and a ``vadd.vv`` under v0. One load meets the window
       bound at its byte 7 and one meets SLVERR on its second line at its
       byte 3. Both must trap at that byte, and each resumes from there
   * - ``mem_whole_store_vl1``
     - ``vs1r.v``, ``vs2r.v``, ``vs4r.v`` and ``vs8r.v`` with vl 1 at SEW 32,
       every byte of each group stored
   * - ``mem_whole_store_fault``
     - ``vs8r.v`` crossing the window bound in its second register, with
       B responses slow. The bytes below the bound are written, and after
       the bound moves the store resumes from the byte vstart. Then a
       ``vs4r.v`` with vstart 6 faults at byte 6 and is skipped
   * - ``mem_whole_store_far_fault``
     - ``vs8r.v`` faulting at byte 3 x VLEN / 4 - 72 (3,000 on the large
       build) and ``vs4r.v`` at byte 3 x VLEN / 8 + 4 (1,540), both past the
       largest SEW 32 element index on the large build. The response must
       carry the byte as vstart, and each store resumes from it once the
       bound moves
   * - ``mem_store_window_after_check``
     - A ``vsuxei64``, a ``vsse64`` and a ``vse64`` at LMUL 1, half of whose
       elements lie past a later bound, commit while memory is stalled
       behind a strided store of one burst per element. The bound is then
       lowered by APB before they drain. Every element must be written and
       ERR_STATUS must stay clear. Seeds 1 and 2
   * - ``load_merge_policies``
     - Loads whose vl or vstart falls inside a row, and masked loads, at
       SEW 32 and 64 under the undisturbed and the agnostic tail and mask
       policies. Every element outside the body or masked off must keep its
       old value, which the reference model gives
   * - ``mem_fof``, ``fof_bus_error``
     - ``vle32ff.v`` and ``vle64ff.v`` cut by the window, by SLVERR and by
       DECERR in the middle of the group, which trims vl, and at element 0,
       which traps and is resumed. A masked load whose element 0 is masked
       off trims vl to 1 on an error at element 1, and a read error past a
       window fault is never requested
   * - ``mem_fof_window_add``
     - Fault-only-first loads at SEW 32 and 64, LMUL 2 to 8, masked and not,
       cut by the window at an element past the first row and off every row
       boundary, followed by a ``vadd.vv`` on the loaded group, a read of vl
       and a store at the trimmed vl. Both groups are then stored whole, so
       the tails are compared as well. Last, a ``vle64`` traps on the window
       with a ``vle64ff`` already accepted behind it, and both run again
       after the window grows
   * - ``mem_fof_two_ctx``
     - Context 0 runs six fault-only-first loads at LMUL 8, cut by the
       window, by SLVERR or not at all, while context 1 streams 400 loads.
       The test fails unless context 1 accepts and completes instructions
       while each of context 0's loads is open, and unless it is still
       running when context 0's last load completes

The register header is checked against the register table of the
interface guide by ``dv/tests/check_regs_header.py``.

Memory tests
------------

These tests run from ``dv/tests/list_mem.txt``, ``list_gather.txt`` and
``list_scatter.txt``. Every store is checked in the final memory image, and
the scatter tests also watch every write burst on the AXI write channel.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``mem_gather_forms``, ``mem_scatter_forms``, ``gather_forms``
     - Every indexed load or store form at both index EEWs, both SEWs and
       LMUL 1 to 8, ordered and unordered
   * - ``scatter_strided``, ``scatter_masked``, ``scatter_indexed``
     - Strided, masked and indexed stores at both SEWs
   * - ``mem_strided_store``
     - Strided stores with positive, negative, zero and line-sized strides
   * - ``masked_loads``, ``mem_masked``
     - Masked unit-stride, strided and indexed loads, and for
       ``mem_masked`` masked stores and fault-only-first loads as well
   * - ``whole_reg_loads``
     - Whole-register loads ignore vl and vtype while vstart still applies
   * - ``mem_whole_mask``
     - Whole-register and mask loads and stores with vl below VLMAX
   * - ``mem_fof``, ``fof_bus_error``
     - Fault-only-first loads trimmed by the window and by SLVERR
       mid-vector, and trapping at element 0
   * - ``mem_gather_fault``, ``gather_fault_resume``
     - A gather at LMUL 8 faulting mid-vector with younger work (a
       ``vsetvli`` among it) decoded before the trap, resumed from vstart
   * - ``mem_index_rows``
     - Index rows written by an arithmetic step just before the gather
       that reads them
   * - ``index_rows_racing``
     - 24 rounds (8 on the large build) on context 0 at LMUL 8 and a random
       vl. A ``vle64.v`` loads element numbers, a ``vsll.vi`` scales them to
       byte offsets row by row
       as the load data returns, and after 0 to 3 ``vadd.vi`` a
       ``vluxei64.v`` or ``vsuxei64.v`` takes them as its index. The indexed
       micro-ops thus enter the RS bank while their index register is still
       being written. Seeds 1 and 2
   * - ``mem_scatter_slots``
     - Indexed stores at every store data slot span while another context
       holds the shared slots
   * - ``mem_scatter_dups``, ``scatter_chunk_overlap``
     - A 16-way identical-index scatter, duplicates across sorter groups and
       micro-ops at LMUL 8 with writes completed out of order, and a scatter
       over four interleave chunks with several writes open. Each element
       must be written once and the highest element must win
   * - ``scatter_rate``, ``scatter_lines_rate``, ``strided_store_rate``
     - Drain rates measured by probes in the testbench: a ``vsuxei64.v``
       and a ``vsoxei64.v`` at LMUL 8 whose groups each fall in one or two
       lines keep the sorter's intake busy in at least 90% of the drain's
       cycles, and a scatter of distinct lines and a strided store of one
       line per element keep each W channel busy in at least 90% of them
   * - ``mem_masked_off_store``
     - Stores whose every element is masked off, which must make no request
   * - ``mem_scatter_hold``, ``drain_independent``
     - A scatter held on its B keeps its own context's gather waiting and
       no other context's loads or drain
   * - ``mem_overlap``, ``mem_overlap_unit``, ``loads_after_stores``
     - Loads and stores of one context on the same bytes in every order with
       slow B, unit-stride stores against loads on windows that meet inside
       an interleave chunk, and gathers and strided loads behind older
       stores
   * - ``mem_store_b_error``
     - SLVERR and DECERR on the B of committed scatters and strided stores,
       raising the context's imprecise error
   * - ``mem_spmv_two_ctx``
     - Two contexts run SpMV gathers on adjacent windows with small tracker
       minimums under full early issue
   * - ``early_dispatched_deadlock``, ``early_dispatched_deadlock_two``
     - SpMV-like loops behind gathers on four and on two contexts with the
       read trackers contended, which must finish under the watchdog
   * - ``rate_gather_strided``
     - The sorter's input rate for a gather and a strided load with every
       ready held high
   * - ``mem_random``
     - Random streams over every load and store form on every context
   * - ``chain_first_beats``
     - A ``vle64.v`` into v8 with a dependent ``vfmacc.vv`` reading v8,
       first at LMUL 1 with the read burst that holds the load's last line
       answered 300 cycles after its request and every other burst after 40,
       then at LMUL 8 with the bursts of the last micro-op held the same
       way. Probes
       on each RS bank's ``lsq_rs_post`` and ``rs_lg_op`` must see the
       load's first post and the FMA's first row step before the last R
       beat of the held lines, and the stored result must match the
       reference model

``chain_first_beats`` fails at LMUL 1 and is listed as a known issue, because
the queue posts the rows of a load micro-op only after every line of the
micro-op has returned. On the large build in the simulator the first post
comes 6 cycles after the last R beat of the held burst, and the FMA's first
row step 11 cycles after it. At LMUL 8 the FMA starts 277 cycles before the
held burst returns, because the earlier micro-ops are posted on their own
lines. The small build gives 7 and 12 cycles after, and 265 before. The
stored results match the reference model in both cases. The load's address
is chosen so that its last line starts a 256-byte chunk, which keeps that
line out of the read burst of the first line.

``index_rows_racing`` passes in the simulator on both builds and in Verilator
on the small build (seeds 1 and 2 each). Against mutant M40, whose bank marks
the other rows of the index register ready when a row event meets the
allocation, the first gather never issued with 24 rounds on the large build,
and the watchdog ended the run. The large build now runs 8 rounds, and on
this release's RTL the test kills M40 with those too (seed 1).

Cross-lane tests
----------------

The tests of ``dv/tests/list_xlu_directed.txt`` are checked against the
reference model, and those of ``dv/tests/list_xlu.txt`` through the
``predict`` hook described above.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``xlu_directed_compare``, ``xlu_directed_fcompare``
     - Integer compares in every form, masked and not, with partial vl and
       vd on a source and on v0, and FP compares with NaNs, zeros of both
       signs and equal values
   * - ``xlu_directed_reduce``, ``xlu_directed_freduce``
     - Every integer reduction at both SEWs and several LMULs, and FP
       reductions, ordered and not, in every rounding mode, masked and not
   * - ``xlu_directed_scalar``, ``xlu_scalar``
     - Scalar moves and mask counts, with vl 0 among the lengths
   * - ``xlu_directed_mask_logic``, ``xlu_mask_moves``
     - Mask-register logic, ``vmv.s.x``, ``vfmv.s.f`` and whole-register
       moves below VLMAX
   * - ``xlu_directed_merge``
     - Merges in every form with vd on vs1, on vs2 and on both
   * - ``xlu_directed_gather``, ``xlu_compress``
     - Register gathers in every form with indices past VLMAX, and
       ``vcompress.vm`` after a gather
   * - ``xlu_directed_all_ctx``
     - Every context reduces and compares at once
   * - ``xlu_directed_osum_neighbour``, ``xlu_redsum_latency``
     - Short reductions of one context beside long ordered sums of another
   * - ``xlu_fredosum_exact``
     - ``vfredosum`` against sequential SoftFloat sums, bit for bit
   * - ``xlu_fredusum_exact``
     - ``vfredusum`` against SoftFloat sums in the tree order of the build,
       bit for bit with their flags, from ``dv/tests/gen_xlu_vectors.py``.
       The reference model's prediction of each sum and of its read-back is
       not used, because the model still adds in element order
   * - ``xlu_fredusum_latency``
     - ``vfredusum``, ``vfredmin`` and ``vfredmax`` at LMUL 8 and VLMAX
       (512 and 1,024 elements in the large build, 128 and 256 in the small
       build) complete within 200 cycles of the later of the last source row
       being ready and the first micro-op heading its context's queue. The
       sources are ready before issue, loaded just ahead, or ready behind an
       older ``vfredosum`` of the same context. A probe times both events.
   * - ``xlu_illegal``
     - Every illegal class traps with cause 2 and the context goes on
   * - ``xlu_random``, ``xlu_random_no_compress``
     - Random streams over the whole subset on every context, with and
       without ``vcompress.vm``

Arithmetic and program tests
----------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``int_ops``, ``fp_ops``
     - Every integer and multiply instruction in every form, and every FP
       instruction in every rounding mode with corner operands
   * - ``chain_fmacc``
     - ``vle``, ``vfmacc.vv`` and ``vse`` chained at every LMUL and both
       SEWs, then dependent chains across the arithmetic classes
   * - ``random_arith``
     - Random streams of the arithmetic subset on every context
   * - ``prog_spmv_csr``, ``prog_spmv_ell``, ``prog_sptrsv``,
       ``prog_histogram``
     - Each RVV program, built with the RISC-V GCC and traced by Spike at
       the build's VLEN, replayed by one core model
   * - ``prog_all``
     - The four programs replayed together, one per context

Program tests and vfredusum
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A program test compares its stores and scalar results with Spike's trace,
and Spike adds ``vfredusum`` in element order, which is not the order of the
cross-lane unit. You can trust such a test only where no expected value comes
from a ``vfredusum``. The table gives, for each program, the reductions its
source (``dv/tests/cases/rvv``) and both traces contain.

.. list-table::
   :header-rows: 1

   * - Test
     - FP reductions in the program
     - Expected values from a ``vfredusum``
   * - ``prog_spmv_csr``
     - ``vfredosum.vs`` of each row's products, 40 in each trace
     - None. The row sums are ordered sums, which Spike adds in the same
       element order as the block
   * - ``prog_spmv_ell``
     - None. Rows are summed by ``vfmacc.vv`` across columns
     - None
   * - ``prog_sptrsv``
     - ``vfredosum.vs`` of each row's products, 28 in each trace
     - None, as for ``prog_spmv_csr``
   * - ``prog_histogram``
     - None. The program counts with integer gathers and scatters
     - None
   * - ``prog_all``
     - The four programs above, one per context
     - None

No program takes an expected value from a ``vfredusum``, so every expected
value in the program tests comes from Spike, and the replay's own model run
agrees with it. A program that uses ``vfredusum`` must take that value from
the reference model, which follows the tree order of the cross-lane unit, or
use data whose sums are exact in any order (integers well inside the
significand, for example), and it must be added to this table with the choice
made.

Reduction, counter and review tests
-----------------------------------

These tests run from ``dv/tests/list_review.txt``. Every response, register
and memory byte is predicted by the reference model. The model reduces
``vfredusum``, ``vfredmin`` and ``vfredmax`` in the tree order of the
microarchitecture guide ("Unordered FP reductions") and ``vfredosum`` in
element order, bit for bit with the flags of every add or compare. C1 to C4
name the findings of the review of the
changes after the first complete landing (the sorter's entry rule, the
streaming store drain, the flush through boundary registers and a commit
meeting its own flush).

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``fred_random``
     - ``vfredusum.vs``, ``vfredmin.vs`` and ``vfredmax.vs`` at SEW 32 and
       64 and LMUL 1 to 8, masked and not, each read back by ``vfmv.f.s``,
       with random vl (VLMAX, 1 to 3 and 0 among them), every rounding mode
       and scalars from any of eight registers. The sources are drawn in four
       kinds: moderate values, values of three magnitudes 60 binades apart
       (28 at SEW 32) so that the grouping changes the sum, values of which
       30% are zeros, infinities, quiet and signaling NaNs, subnormals and
       extremes, and values of which 60% are subnormal. The masks are all
       set, all clear, random and sparse, so rounds without an active
       element return the scalar unchanged. Seeds 1 to 3
   * - ``fred_two_ctx``
     - Contexts 0 and 1 run the reductions of ``fred_random`` while context
       2 runs six ``vfredosum.vs`` at LMUL 8 that started first. On the small
       build context 0 reduces and context 1 alternates ordered and
       unordered sums. The test fails unless context 0's unordered
       reductions were in flight beside an ordered sum and, on the large
       build, beside context 1's unordered reductions, counted in cycles
       from acceptance to response. Seeds 1 and 2
   * - ``merge_elemops``
     - Six merges (``vmerge.vvm`` with vd apart, on vs1 and on vs2,
       ``vmerge.vxm``, ``vmerge.vim`` and ``vfmerge.vfm``) at SEW 32 and 64
       and LMUL 1 to 8 with vl below and at VLMAX. ELEMOPS is read over APB
       before and after each set, and its increase must be the body of each
       merge counted once, as the model counts it
   * - ``elemops_carry``
     - Six rounds in which the low half of context 0's ELEMOPS is preset, in
       a quiet cycle, to 2^32 minus less than the element count of 2 to 6
       ``vadd.vv`` at a random LMUL and vl that follow. ELEMOPS is read as a
       pair after the preset and after the adds. Between those two pair
       reads ELEMOPS_LO is written and ELEMOPS_HI read alone, which must
       return the high half latched by the last read of ELEMOPS_LO, because
       a write to a read-only register is ignored. The preset forces the
       counter flop through ``dv/tests/sph_elemops_probe.sv``, because no
       register write can load or clear the counter. Seeds 1 and 2
   * - ``whole_store_bytes``
     - ``vs1r.v``, ``vs2r.v``, ``vs4r.v`` and ``vs8r.v`` whose window bound
       lies 1, 2 or 3 bytes past a word boundary. Each must trap with vstart
       at that byte, with every byte below it written and none from it on,
       and then resumes from vstart once the bound moves. Seeds 1 and 2
   * - ``ctx_disable``
     - Context 0 is disabled by a CTRL write while its committed store waits
       for a held B and its load for a held R. STATUS busy must read 1, then
       clear within 3,000 cycles of the release, and no read or write of
       context 0 may appear in the 1,500 cycles after it clears. Issue ready
       must stay low until the context is enabled again and finishes.
       Context 1 runs meanwhile. Seeds 1 and 2
   * - ``window_staged``
     - The window moves from a high range to a disjoint low one with a gap
       between. Indexed, strided and unit-stride loads and stores whose
       elements lie in the old window, the gap and the new window run
       after each of the WIN_BASE_LO, WIN_BASE_HI and WIN_BOUND_LO writes,
       and must trap as the old window alone says, never as the new base with
       the old bound. Jobs that start in the gap are in flight at the
       WIN_BOUND_HI write, and jobs after it follow the new window
   * - ``sorter_store_strided``
     - C1. Context 0 repeats a ``vsuxei64.v`` at LMUL 8 into a 32 KiB table
       followed at once by an early ``vlse64.v`` over the same table, while
       every other context runs ``vluxei64.v`` gathers. Context 0 must finish
       within 150,000 cycles, and the watchdog limit is 400,000. Seeds 1
       and 2
   * - ``sorter_hold_rate``
     - C1. The other contexts gather with a fixed memory latency of 100
       cycles and no backpressure, and their AR rate is counted at the AXI
       ports over 2,000 cycles. Context 0 then runs a ``vsoxei64.v`` with a
       duplicate address in sorter groups 0 and 2 whose first write's B is
       held, so the second waits on its byte hold. Over 2,000 cycles of that
       wait the gathers' AR rate must stay at or above 75% of the rate
       without the scatter
   * - ``scatter_zero_fill``
     - C2. On every context, six rounds of a ``vsuxei64.v`` at LMUL 1 to 8
       whose last sorter group holds one or two histogram bins, followed at
       once by a ``vse64.v`` of zeros over the 512-byte histogram, each round
       on a histogram of its own. Every bin must end at zero. Seeds 1 to 3
   * - ``flush_busy_front``
     - C3. Context 0 traps twelve times, alternately on an illegal
       instruction behind a load and an FMA and on a ``vle64.v`` at LMUL 8
       faulting on the window at a random element. Each trap is followed by
       14 independent instructions offered back to back, and the core offers
       8 to 14 of them into the trap shadow, so decode, rename and dispatch
       are busy in the flush cycle. Context 0's shared-register cap is 0, so
       a private register lost to a flush would hang the LMUL 8 chain at the
       end under the watchdog. The other contexts run the main path. The
       rename ownership assertions (``a_one_owner``, ``a_private_own``) are
       bound in every run. Seeds 1 and 2
   * - ``fault_mid_vector``
     - C4. Ten rounds on context 0 of a ``vse64.v`` (LMUL 8, and LMUL 1 in
       every fourth round) or a ``vle64.v`` at LMUL 8 faulting on the window
       at a random element, some masked. After a store trap the elements
       below vstart must reach memory, a load of them follows, and a load
       trap is followed by an FMA and a store of the whole group. The other
       contexts gather or run the main path. Seeds 1 and 2

On this release's RTL the small build in the simulator (seed 1) passes
``window_staged``, ``whole_store_bytes``, ``fred_random``, ``fred_two_ctx``,
``sorter_store_strided``, ``scatter_zero_fill``, ``flush_busy_front`` and
``fault_mid_vector``. ``merge_elemops`` passes in the simulator on both
builds (seed 1), now that the second micro-op of each merge counts nothing
in ELEMOPS. ``sorter_hold_rate`` passes on the large build in the
simulator (1.654 AR per cycle beside the held scatter, 98.4% of the rate
alone) and misses its ``gather_rate`` check on the small build (53.3% in
Verilator), a listed known issue. The large build
and the other seeds run in CI.
The ``fred_random`` and ``fred_two_ctx`` results above were taken while the
model added ``vfredusum`` in element order, before the tree order, and have
not been repeated against the tree-ordered model.

``elemops_carry`` passes in the simulator on both builds and in Verilator on
the small build (seeds 1 and 2 each). Against mutant M54, which latches the
high half on a write to ELEMOPS_LO as well, ELEMOPS_HI returns the new high
half after the crossing in every round (1 instead of 0 in the first), on the
large build in the simulator.

Unordered FP reduction tests
----------------------------

These tests run from ``dv/tests/list_fred.txt`` on context 0. Each round
loads a source group into v8 to v15, a mask into v0 and a scalar into v16,
and every reduction is read back by ``vfmv.f.s``, so that its value and its
flags are checked in the completion responses against the reference model.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``fred_order``
     - 32 rounds over both SEWs and LMUL 1 to 8, each with two
       ``vfredusum.vs`` in different rounding modes, a ``vfredmin.vs``, a
       ``vfredmax.vs`` and, every fourth round, a ``vfredosum.vs``. The data
       are drawn so that the grouping decides the result: powers of two just
       past the precision beside small values they absorb or cancel, ones
       beside a power of two so that sums land on ties, values and their
       negations so that partial sums are exact zeros of either sign,
       specials with overflow, and subnormals. vl is VLMAX, one short of it,
       at or one off a row boundary, 1 to 3, or 0. The masks are all set,
       all clear, random, one element a row, or only the rows that fold into
       one of the eight partial values. Scalars include signed zeros and
       NaNs with payloads. Seeds 1 to 3
   * - ``fred_corners``
     - At both SEWs and in every rounding mode, masked and not: no active
       element (all masked off, or tail past vl) with a quiet NaN with
       payload, a signaling NaN and -0 as the scalar, which must come back
       unchanged without a flag, and vl = 0, which leaves vd as it was; exact zeros from 1 + -1 and signed zeros, whose sign
       depends on the rounding mode; signaling NaNs masked off or in the
       tail, which raise nothing, and active ones, which raise invalid;
       infinities of both signs, overflow of the largest value, and ties
       against a power of two

Reference model check
~~~~~~~~~~~~~~~~~~~~~

``make test-model`` builds the reference model alone with a small driver
(``dv/model/sph_ref_fred_tb.sv``) for each build, runs 4,000 random FP
reductions (``vfredusum``, ``vfredosum``, ``vfredmin`` and ``vfredmax`` at
both SEWs, LMUL 1 to 8, every rounding mode, masked and not, with specials,
subnormals and data whose grouping matters), and recomputes every result and
its flags with SoftFloat in ``dv/model/check_fred.py``, which implements the
tree order of the microarchitecture guide on its own. The check fails on any
difference and when no case is read.

Store drain and copy micro-op tests
-----------------------------------

These tests run from ``dv/tests/list_drain_copy.txt`` and cover findings R1
to R3, R8 and R9 of the review of the closure changes as built (see the
design review). Memory and every register are checked against the reference
model. The order of handshakes is taken at the AXI ports, and shared
registers are counted by the rename probe in ``dv/tests/sph_iso_probe.sv``.
Where a test holds copy micro-ops off, it sets the context's RS minimum to 0,
because a context with an RS minimum of 0 sends no copies.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``store_then_load_line``
     - R2. Sixteen rounds on context 0, each on a line X of its own. A
       ``vsuxei64.v`` of 8 elements that fill X in random order, or a
       ``vsse64.v`` of 8 elements over X with a stride of 8 or -8 bytes, is
       followed by a ``vle64.v`` of X and a store of what it read. Every
       second pair of rounds has a FENCE between the store and the load. Reads
       and B responses come after exactly 40 cycles, with no backpressure, and
       the core offers back to back. The load must return the stored data, its
       read of X must be accepted after the store's last B on X, and a fence
       must answer after that B. Seeds 1 and 2
   * - ``flush_during_scatter``
     - R1. Ten rounds on context 0 of a ``vsuxei64.v`` at LMUL 8 and VLMAX
       over a 64 KiB table, followed by 0 to 24 independent adds and a
       ``vle64.v`` or ``vlse64.v`` that crosses the window bound at a random
       element, and then a FENCE. Context 0 has weight 1, and the other
       contexts keep the sorter intake busy at weight 8 with the strided loads
       of ``drain_weighted_intake``, so the scatter's groups trickle through
       the sorter over many cycles. A load that faults past element 0 waits
       for the scatter like any younger load, so its trap comes after the
       drain. When none of the ten traps lands mid-drain, the test runs up to
       12 more rounds with a ``vlse64.v`` faulting at element 0, offered a
       delay after the scatter is accepted. The delay starts at 600 cycles
       and is halved toward the drain, up after a trap before the scatter's
       first AW and down after one behind its last. Each fence must answer
       within 20,000 cycles of the trap and after the last B of the
       scatter's lines, and memory must match. A line counts as written when
       the round's own scatter has sent its AW, counted from the scatter's
       acceptance. The test fails unless at least one trap is answered while
       the scatter has written some but not all of its lines. Seeds 1 and 2
   * - ``drain_weighted_intake``
     - R3. Context 0 at weight 1 runs four ``vsuxei64.v`` at LMUL 8 while the
       other contexts at weight 8 keep ``vlse64.v`` at LMUL 8 with a stride of
       8 or 16 bytes queued, so that each of their sorter groups takes one or
       two lines and they offer a group at the intake in most cycles. Memory
       and every register must match. The finding's case has three loading
       contexts, so only the large build runs it in full. The small build has
       one loading context beside context 0.
   * - ``copy_under_busy_rename``
     - R8. Context 0 renames v1 to v31 behind a load whose line the memory
       holds, with copies held off, and goes idle holding shared registers.
       Contexts 1 and 2 (context 1 alone on the small build) meanwhile keep
       a ``vsetvli`` offered in every cycle. Context 0's RS minimum is then
       set back to 2, and its shared count must reach 0 within the bound of
       the microarchitecture guide (section Copy micro-ops), ``8 S + 64``
       cycles for ``S`` shared registers, counted from two cycles after the
       RS write because copies could not start earlier. The test reports how
       many ``vsetvli`` were accepted meanwhile.
   * - ``copy_disabled_ctx``
     - R9. The last context renames v1 to v31 with copies held off, goes
       idle holding shared registers, and is disabled. Its RS minimum is then
       set to 2, which the sum check accepts because it counts only enabled
       contexts, after contexts 0 and 1 raised theirs to 8 (context 0 to 16
       on the small build). Context 1 keeps the lane groups busy with FMAs at
       weight 15. Context 0 then dispatches exactly its minimum of micro-ops
       behind a held load. The disabled context's shared count must not
       change, and context 0 must never wait at rename for an RS entry
       (the rename probe's RS causes stay at 0). The context is then enabled
       again and every register is checked. On the small build no context
       keeps the lane groups busy, so a copy would leave its RS entry sooner.

On this release's RTL the small build in Verilator passes
``store_then_load_line`` (seeds 1 and 2), ``drain_weighted_intake`` and
``copy_disabled_ctx`` (seed 1). In
``copy_disabled_ctx`` the disabled context kept all 23 of its shared
registers. ``copy_under_busy_rename`` fails and is listed as a known issue,
because context 0 returned none of its 23 shared registers in 1,000 cycles
against the bound of 250, while context 1 had 1,004 ``vsetvli`` accepted. The
large build and the simulator have not run these tests yet.

``flush_during_scatter`` passes in the simulator on both builds and in
Verilator on the small build (seeds 1 and 2 each). An earlier version counted
a line as written once any round had written it, so a later round could pass
without a write of its own before the trap. In the simulator none of the first
ten traps lands mid-drain in these runs. The retries found the drain after
two rounds on the small build, with 32 of 111 and 30 of 107 lines written at
the trap, and after one round on the large build, with 7 of 375 and 26 of 365.
In Verilator, seed 1 met the drain in round 1 (18 of 112 lines written) and
seed 2 after two retries.

Lane group testbench
--------------------

The lane group has a testbench of its own in ``dv/unit/lane_group``, which
``make test-lane-group`` runs on both builds, in the simulator and in
Verilator, as part of ``make test``. It instantiates one ``sph_lane_group``
with a random ``lg_id`` strap and drives its ports as the RS bank, the LSQ,
the XLU and the CTU would. A row model written from the microarchitecture
guide predicts every output. Integer results come from the model. FP results
and flags come from SoftFloat vectors, which
``dv/unit/lane_group/gen_vectors.py`` writes into
``build/lane_group_tb/vectors`` at build time with the operand shapes of the
FP unit vectors.

Every micro-op is planned together with its sources. A source is either an
older result of the same context or a new register, filled by cross-lane
writes or by a load that delivers every half, often slowly, so that FP and
integer steps chain on load rows that are still landing. A step is offered
only when the rows it reads are ready, an offer is held or changed at random
while the lane group refuses it, and every port has random idle cycles. Each
micro-op is unmasked, randomly masked, cut by a tail, or active in one row
only, so that its reported flags are those of that row. The simulator starts
the lane group from a random state, and Verilator from random register
values.

The testbench checks the following:

* Every written row, read back through the cross-lane read port after its row
  event, and every known row once more at the end of the test.
* ``lg_all_ready`` in every cycle, against the allocations and row events.
* Exactly one row event for each written row, none for a compare, and none
  for a flushed micro-op after the flush cycle.
* One completion for each micro-op after its rows have landed, with the
  accrued flags of its active elements.
* Compare bits, transfer rows and cross-lane read data, field by field.
* A completion, compare row or transfer row of an older epoch comes only
  while ``lg_ctu_stale`` is raised for its context, and ``lg_ctu_stale``
  falls within 300 cycles of the context's last flush.
* Every ready and valid output is low in reset while junk is offered on every
  input.

A test fails on any mismatch, on a stall of 4,000 cycles, after 600,000
cycles, and when it misses the case it is written for.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``lg_fp_fma``
     - Every FMA vector: the eight multiply-add forms, ``vfadd``, ``vfsub``,
       ``vfrsub`` and ``vfmul``, ``.vv`` and ``.vf``, FP32 and FP64, all five
       rounding modes, with FP64 subnormal results, overflow, underflow,
       signed zeros and NaN payloads
   * - ``lg_fp_misc``
     - Every FP misc vector: min/max, sign injection, classify, the six
       converts and the FP compares, whose bits go to the XLU
   * - ``lg_int``
     - Integer ALU and multiplier operations, integer compares, ``vmerge``,
       ``vmv.v.*`` and ``vid.v`` at SEW 32 and 64
   * - ``lg_memory``
     - Loads whose rows are partly delivered in one to three writes, with
       SEW 32 words split between writes and the rest copied from the old
       destination, store, index and mask transfer rows, and FP and integer
       steps on load rows in progress
   * - ``lg_flush``
     - Contexts 0 and 1 run FMA micro-ops and context 0 is flushed at random.
       Context 1's results must stay exact, and the test fails unless three
       flushes land while context 1 has FMA rows in flight
   * - ``lg_random``
     - All of the above on every context with random flushes, then a reset
       in the middle of traffic and an access on every port in the first
       cycle after it
   * - ``lg_stress``
     - The mix of ``lg_random`` with up to 40 micro-ops in flight, no idle
       cycles, no withdrawn offers and cross-lane reads of random rows, then
       integer micro-ops on older results only, which keep the arithmetic
       path busy in nearly every cycle

The ports do not show whether a row written in the flush cycle itself
was written before or after the flush, because the row event comes in the
cycle of the write. The lane group checker asserts that rule.

Unit testbenches
----------------

The sorter and the load path of the load-store queue have testbenches of
their own, written from the interface and microarchitecture guides. ``make
test-isc`` and ``make test-lsq-load`` build each on both builds and run its
list (``dv/unit/isc/list.txt``, ``dv/unit/lsq_load/list.txt``) in Verilator
and in the simulator. ``make test`` runs both, and a failure listed in
``dv/tests/known_issues.txt`` for that test and build does not fail the
target.

The sorter testbench (``dv/unit/isc``) drives ``sph_isc`` alone. Its model
sorts each group by address, keeps only the highest element of a duplicate
address in a store group, gives each line one head whose members are the
kept slots of that line, builds the byte strobes that those members give,
and takes the lowest and highest address.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``isc_groups``
     - 400 groups back to back with the output always ready. Then, on every
       context, a store group and a load group of 16 equal addresses and an
       all-masked group. Then 3,000 random groups of both kinds, both EEWs
       and six address patterns on random contexts, with the output ready
       in 60% of the cycles and a flush of a random context about every 100
       groups. Last, a reset in mid-traffic and a group in the first cycle
       after it.
     - Every group leaves in order and matches the model. The sorter takes a
       group every cycle while its output is ready. Only groups of a flushed
       epoch may be missing, and none of them leaves later than two cycles
       after its flush. A waiting output holds steady, and no output is
       valid during reset.

The load path testbench (``dv/unit/lsq_load``) connects ``sph_lsq`` and
``sph_isc`` and plays decode, rename, the reservation stations, the
cross-lane unit, the CTU and the lane groups around them. It sends the
descriptors and micro-ops, the index rows of indexed loads and the mask bits
of masked ones, commits a micro-op once the queue has reported it and posted
every row, and flushes the context at a reported fault. Its AXI4 read slave
answers after 40 to 300 cycles in random order across IDs, holds AR ready
low in 30% of the cycles, and answers SLVERR on chosen lines. Each context
has its own window and each load its own 64 KiB region in it, so that every
AR line can be traced to the loads that may ask for it. Memory holds a hash
of each word's address, which changes under a flushed context in
``lsq_load_flush``. These checks run on every transfer:

* Every AR lies inside one context's window, and each of its lines holds an
  active element of a load below that load's first window or alignment
  fault.
* Every AR is an INCR burst of 1 to 4 64-byte beats inside one 256-byte
  chunk, on the port of that chunk, with the specified cache and prot
  values and an ID that no other read in flight on the port has.
* The beats on AXI never exceed a port's trackers, a context's minimum plus
  cap, or the shared pool beyond the minimums.
* Every write to a lane group carries the memory's data for its element
  position, once, and never for an inactive element or one at or past a
  window fault.
* Each micro-op gets one post per row and lane group, after the row's last
  write, and the post's halves are exactly those written below the load's
  first fault and those the load must deliver. A bus error does not allow a
  second post.
* In each lane group, row ``r`` of a micro-op is posted only after its rows
  below ``r`` and every row of the load's earlier micro-ops, once every line
  holding an active element of the micro-op has been requested, and once
  every line holding an active element of its rows 0 to ``r`` has
  returned.
* A reported fault names the load's first faulting element and its cause.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``lsq_load_forms``
     - 12 random loads per context (16 on the small build) on every context
       at once: unit-stride, strided with negative and zero strides, and
       ordered and unordered indexed with index EEW 32 and 64, at SEW 32
       and 64, LMUL 1 to 4, with random vl and vstart, unmasked.
     - The checks above, and every load completes.
   * - ``lsq_load_masked``
     - The same with 60% of the loads masked, a tenth of those all-masked,
       and the second load of every context a masked unit-stride load with
       every element masked off.
     - The same, so the all-masked loads make no AR.
   * - ``lsq_load_faults``
     - 9 loads per context (12 on the small build). A third fault on the
       window or alignment at a random element past the first third of vl
       (unit-stride and strided loads run into the window's bound, gathers
       get one index past it or misaligned), and a third get SLVERR on the
       line of a random active element. The younger loads are sent again
       after each trap.
     - Each faulting load traps at its first faulting element with its
       cause, and the elements below it are delivered.
   * - ``lsq_load_stale``
     - The stimulus of ``lsq_load_faults``.
     - A write of a flushed epoch reaches a lane group only while the queue
       raises the context's stale output, or within three cycles of the
       flush. The other tests count these writes without failing.
   * - ``lsq_load_flush``
     - Context 0 sends 12 ``vle64.v`` at LMUL 8, issued early, with rename
       held and 250 to 300 cycles of latency. After 200 cycles the context
       is flushed with the reads still on AXI, memory changes under them,
       and the same loads are sent again.
     - No port passes the context's minimum plus cap less the early-load
       reserve, and one port reaches it both before and after the flush
       while every port gets more than half of it after the flush, so the
       dropped trackers came back. No write of the flushed epoch reaches a
       lane group, and the loads return the new memory.

Both testbenches pass on both builds in Verilator and in the simulator,
except ``lsq_load_masked``, which is listed as a known issue. The queue
reads the lines of masked unit-stride loads whose elements are all masked
off, against the load path guide, which says that masked-off elements take
no line. In the large build's seed 1 in the simulator, context 1's
all-masked ``vle64.v`` of 6 elements at ``0x1_0010_028028`` is dispatched at
cycle 2,250 and gets its mask bits at 2,650, and the queue still reads its
two lines at 7,650. Context 0's all-masked load of the same run reads all its lines
before its micro-ops are dispatched, although a masked load never issues
early. Before the second load of each context was made all-masked, the test
failed only in the simulator, because the two simulators draw different
random streams from the same seed and only the simulator's seed 1 drew an
all-masked unit-stride load. A write of a unit-stride or strided line may
enable the halves of masked-off elements, which the guide allows because
they stay outside the delivered set, so the testbench counts those halves
without failing. ``lsq_load_stale`` passes since the read ports drop
the writes of a flushed line from the flush cycle on.

Every trap of ``lsq_load_faults`` comes at the expected element with the
expected cause on both builds. In ``lsq_load_flush`` the context's stale
output stays low for about 120 cycles while dropped reads of the flushed
epoch are still on AXI. The guides allow that, because a dropped tracker
discards its data.

The guides do not say how ``lsq_rs_idx_free`` counts. The testbench takes
each cycle in which it is high as one index slot returned, starts every
context with ``IdxJobSlots`` slots, and gives a context all of them back at
its flush. A write, post or report of a flushed epoch is accepted only while
the queue raises the context's stale output or within three cycles of the
flush. Requests of one context reach the ports in program order, so a port
can stop short of the early-load limit behind a request of the other port.

Isolation tests
---------------

These tests run in the suite from ``dv/tests/list_iso.txt``. They check the
isolation rules from the ports alone, with the reference model predicting
every response, register and memory byte.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``iso_min_share_commit``
     - Context 0 issues a vle64, a vfadd.vv and a vse64 at LMUL 1, one at a
       time, so it stays inside every minimum. Each instruction's latency
       from acceptance to response is measured alone and then beside the
       other contexts running the throughput loop, with a memory latency of
       100 cycles. The loaded worst case must not exceed the bound below.
   * - ``iso_min_share_strided``
     - The same, with the other contexts running strided loads that touch
       one line per element.
   * - ``iso_min_share_xlu``
     - The same, with the other contexts running ``vrgather.vv`` at LMUL 8
       on registers and their shared-register caps set to 0, and context 0
       also issuing a masked ``vadd.vv`` at LMUL 1, whose mask step goes
       through the cross-lane unit. The masked add's latency must not exceed
       the commit bound of the interface guide (section "Progress within the
       minimums") with its cross-lane term, worked out from the weights and
       burst credits that the test configures. Six more rounds then force
       the worst case of that term. The other contexts go idle with their
       gathers waiting on a held index line, while context 0 runs five
       ``vrgather.vv`` alone, so that their cross-lane credits fill to the
       burst credit and its own runs out. Its mask is then loaded from a
       held line and the masked add queued behind it. The other contexts'
       lines are released first and context 0's four cycles later, so its
       mask read waits beside three contexts with full credit and read work
       in every cycle they can offer one. The add's latency from the
       release of its mask must not exceed the same bound.
   * - ``iso_reg_owner``
     - Every context loads its own data into all 32 registers and then keeps
       many LMUL 8 destinations renamed at once, while the shared-register
       caps (PREG) move between 0 and 32 under traffic. Context 0 runs on
       after the others go idle with whatever they hold. Every register of
       every context is stored and compared at the end, so a register read
       by two owners shows as wrong data, and a register never returned
       shows as a hang under the watchdog.
   * - ``iso_shared_return``
     - Every other context renames v1 to v31 behind a load whose line the
       memory holds, with its RS minimum at 0 so that it sends no copies.
       Once its spare private registers are taken, the later moves land in
       shared registers and stay there as architectural state, and the
       context goes idle. The test fails unless the idle contexts committed
       more shared registers than the pool can spare beside context 0's cap of
       24, and unless they keep them for 500 cycles while copies are held off.
       Their RS minimums are then set back to 2, and they must hold no shared
       register within ``8 S + 64`` cycles for the ``S`` registers they hold
       together (the bound of the microarchitecture guide, section Copy
       micro-ops). Context 0 then renames v0 to v31 behind a held load and
       must hold exactly its cap of shared registers. Every register of every
       context is stored and compared at the end, so a copy micro-op that
       moved the wrong data shows as wrong data.
   * - ``iso_flush_beside_chain``
     - Contexts 1 to 3 run vle64 followed by a vfmacc.vv that chains on the
       load rows, at LMUL 8. Context 0 runs the same chain with younger work
       in flight and is flushed eight times, alternately by an illegal
       instruction and by a window fault partway through a load. The test
       fails unless some flush lands while another context has an FMA
       accepted and not yet committed.
   * - ``iso_flush_xlu_flags``
     - Context 0 runs six rounds of a load held on AXI for 150 cycles, an
       illegal instruction behind it, and a ``vfredosum.vs`` and a
       ``vfredusum.vs`` at LMUL 1 whose sums overflow, decoded before the
       trap. Context 1 meanwhile runs 30 such sums of small values, which
       are exact. Every response must carry the flags of the reference
       model, every flush must land while a sum of context 1 is accepted
       and not yet answered, and the cross-lane unit must raise context 0's
       stale output, which shows that flushed adds were in flight.
   * - ``iso_trap_beside_gather``
     - Six rounds on context 0 alone of a ``vle64.v`` at LMUL 8 with one
       line held on AXI for 120 cycles, an illegal instruction behind it, and
       a ``vrgather.vv`` at LMUL 8 that the core offers in the trap's shadow,
       so that the gather reads rows while the illegal instruction waits. The
       trap must be answered within ``T`` of the progress bound of the
       interface guide (section Progress within the minimums) after the
       load's response, which is when the illegal instruction becomes the
       oldest micro-op. The trap counts as the instruction's commit. The
       gather must have been accepted at least 60 cycles before that
       response. Until the first held load answers, context 0 has never
       been flushed, so the cross-lane unit must not raise
       ``xlu_ctu_stale[0]``, which the probe in ``dv/tests/sph_iso_probe.sv``
       counts. Seeds 1 and 2
   * - ``iso_flush_early_reads``
     - A committed vse64 whose write bursts wait for B, early loads held on
       AR, and an illegal instruction that then traps, so the flush meets
       both. After the resume a load of the stored area must see the store,
       and the other contexts' traffic must be untouched.
   * - ``iso_reset_under_load``
     - Reset while every interface is busy: weights and limits moved from
       their reset values, all contexts saturating, reads and writes open on
       AXI, an offer on the issue channel, a response held on context 0's
       completion channel and an APB write in its access phase. In the
       first cycle after reset every context offers, every AXI address and
       data channel is ready, and APB reads a register. Every limit and
       counter must read its reset value before the contexts run again.
   * - ``iso_window_move``
     - Context 0 runs indexed stores while its window moves from
       [0x8000_0000, 0xC000_0000) to [0x1000_0000, 0x2000_0000) by four
       writes, base first, with stores checked between them. Every element
       addressed between the two windows (0x5000_0000 among them) must fault
       and never be written, and each window must see some stores written.
   * - ``iso_mem_busy``
     - STATUS of context 0 reads 1 while a committed vse64 waits for its held
       B and while an early read of a flushed load is held on R, and clears
       within 16 cycles of the last response. STATUS of the idle context 1
       reads 0 throughout.

For the load, the add and the store, the three ``iso_min_share`` tests take
the instruction's worst unloaded latency, multiply it by the sum of the
active weights over the context's own weight, and add one memory latency.
That is the latency the instruction would have if every arbitrated step gave
it only its weighted share, plus one round trip queued behind the other
contexts. The masked add of ``iso_min_share_xlu`` is checked against the
stated bound itself.

On the large build in the simulator (seed 1), the forced rounds of
``iso_min_share_xlu`` give the masked add 247 cycles in the first round and
31 to 46 cycles in the five after it, against the stated 454. The first
round is the only one that comes near the worst case, so the test does not
yet show that every forced round reaches it. ``iso_flush_xlu_flags`` passes
with all six flushes beside a sum of context 1, and the cross-lane unit
holds flushed work in 5 cycles over the six flushes.

``iso_trap_beside_gather`` passes in the simulator on both builds and in
Verilator on the small build (seeds 1 and 2 each). Every trap is answered 1
cycle after the held load's response, against ``T`` of 94 cycles on the small
build and 248 on the large one, and the cross-lane unit raises no stale cycle
before the first flush. Mutant M42, which reports the unit's live reads of the
current epoch as stale, stays far inside the bound (its traps came 4 to 7
cycles after the load's response on the large build), and the test kills it
because the unit reported context 0 stale in 40 cycles before any flush.

Planned tests
-------------

.. list-table::
   :header-rows: 1

   * - Area
     - Case
   * - Ordering
     - Scatter fed by a slow FMA followed by a gather of the same table at
       LMUL 8, beside another context's strided loads, which must not stall
   * - Registers
     - vredsum.vs with vd inside the vs2 group at LMUL 4, masked compares
       and reductions writing v0
   * - Isolation
     - A context's FP32 vfredosum beside another context's masked LMUL 8
       vadd.vv, whose latency is checked against the stated bound

Targets
-------

The measurements run on the large build in the simulator, outside CI,
because each takes minutes. ``make coalescing`` runs the small build after
the large one. Each prints one line that starts with the target's name
and fails when the target is missed.

.. list-table::
   :header-rows: 1

   * - Make target
     - Test
     - Memory
     - Figure
   * - ``make throughput``
     - ``perf_throughput``
     - 100 cycles fixed, no backpressure
     - FP64 FMAs committed per cycle, against 13.6 (85% of 16)
   * - ``make fairness``
     - ``perf_fairness``, ``perf_mixed_sew``, ``perf_mixed_gather``
     - 100 cycles fixed, no backpressure
     - Largest deviation of a context's share from its weight, against 10%
   * - ``make isolation``
     - ``perf_isolation``
     - 80 cycles fixed, no backpressure
     - 99th percentile over unloaded latency, against 1.5
   * - ``make coalescing``
     - ``mem_coalescing``
     - 80 cycles fixed, no backpressure
     - Gather requests over distinct 64-byte lines per group, against 1.05

**Throughput.** Context 0 runs ``vsetvli`` at SEW 64, LMUL 8 and VLMAX
(512 elements), loads a multiplier into v24 and an accumulator into v16, and
then repeats vle64 v8, vfmacc.vv v16, v24, v8 and vse64 v16 over four source
and four destination buffers. FMAs are counted at commit, from the
completion responses: the window runs from the response of the 16th
vfmacc.vv to that of the 112th, so it holds 96 x 512 FMAs, and the figure is
that count over the window's cycles. The other contexts are disabled, and
context 0 has the single-tenant caps of the interface specification (RS cap
14, read-tracker cap 120). ``make throughput`` then repeats the run at the
reset caps, and with the other contexts enabled and idle, where they keep
their minimums, and reports both without a target. A fourth run
(``shared_holders``) first lets every other context write all of its
registers behind a load whose line the memory model holds, which leaves
shared registers holding its architectural state once the line is released,
and go idle. It reports the most shared registers those contexts held while they
ran, and fails if they held none. Context 0 starts once those registers have
been returned or after 20,000 cycles, and the figure is reported without a
target.

Probes bound into the units (``dv/tests/sph_perf_probe.sv``) count, over the
same window, what each stage waits on: rename stalls by cause, instruction
queue, memory-order queue and ROB occupancy, RS entries by kind and idle
selects, read and write trackers held, AR, R, AW, W and B transfers per
cycle, returned lines that wait for their load's dispatch, and the store
drain's states. Each run prints them as lines that start with ``budget:``,
as rates per cycle summed over the banks or ports.

**Fairness.** Contexts 0 to 3 get weights 1, 1, 2 and 4 in ARB and all run
the same load and FMA loop on their own buffers: ``vsetvli`` at SEW 64,
LMUL 8 and VLMAX, then vle64 v8 and vfmacc.vv v16, v24, v8 repeated over four
source buffers, with enough instructions queued that none ever waits on its
core. Every context then waits on the same shared resources, the shared RS
entries at rename and the shared read trackers on each port, both divided by
weight. After 10,000 cycles the test reads every context's ELEMOPS through
APB, as software would, at the edges of two windows of 50,000 cycles. A
context's share is its increase over the sum of all increases, and it must
lie within 10% of its weight over the sum of the weights. Context 3 then
stops. After its last response and 4,000 more cycles, one more window checks
the other three against 1:1:2, and their total must reach at least 90% of
the four-context total, because the idle context's share goes to the
others.

``make fairness`` checks the same target on two more kernels, each run on
all four contexts: the throughput loop with its vse64 (``kernel=loop``) and
a gather kernel of the SpMV kind (``kernel=gather``), which repeats
``vluxei64.v`` at LMUL 8 over random 8-byte offsets into a table of its own.
It also checks two mixed cases over two windows, without the idle phase:
the SEW 32 loop on contexts 0 and 2 against the SEW 64 loop on 1 and 3
(``perf_mixed_sew``), and gathers on contexts 0 and 2 against the SEW 64
loop on 1 and 3 (``perf_mixed_gather``). Each case prints one figure line
with its kernels, the window length and the worst share off its weight with
that context, and ``make fairness`` fails if any case misses.

**Isolation.** Context 0 is the victim. It issues a vle64 of 256 elements
(LMUL 4) alone in flight, with a random gap of 10 to 60 cycles between
loads, and its latency runs from acceptance on the issue channel to the
completion response. Forty loads with the block otherwise idle give the
unloaded latency (their median). Contexts 1 to 3 then run vluxei64 at
LMUL 8 over random 8-byte offsets into a 256 KiB table of their own, and
after 3,000 cycles the victim issues 300 more loads. The figure is the 99th
percentile by nearest rank over the unloaded latency. The loaded phase
stops after 150,000 cycles, and a load still open then counts with the
latency it has reached, so the figure becomes a lower bound. A gathering
context that traps on its first gather leaves the target not measured,
which counts as a miss. ``make isolation`` then runs the same
measurement with strided loads of a 448-byte stride (one line per element)
in place of the gathers, and reports it without a target.

**Coalescing.** ``dv/tests/gen_csr_streams.py`` writes three CSR index
streams (1,024 rows with a band of 8, 1,024 rows with a band of 32 and 512
rows with a band of 128, 30,384 indices in all), in which 30% of the column
indices fall at random off the band. Context 0 gathers a vector ``x`` through
them with ``vluxei64.v`` at SEW 64 and LMUL 8, VLMAX indices an
instruction (512 in the large build, 128 in the small build), and stores
each result. Each aligned group of 16 indices is one sorter
group, so the test adds up the distinct 64-byte lines of every group and
counts the ARs that fall in ``x``. The figure is the AR count over the line
count. Because one AR can carry two adjacent lines of a chunk, the test
also prints the beats over the line count, which shows lines that were
fetched twice.

Results
~~~~~~~

Seed 1, in the simulator, on this release's RTL: ``make throughput``,
``make fairness`` and ``make isolation`` on the large build and
``make coalescing`` on both builds.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Status
   * - Throughput, single-tenant caps
     - 12.94 FP64 FMAs per cycle (80.9% of 16)
     - Missed
   * - Throughput at reset caps, alone, with three idle contexts enabled,
       and after three contexts left shared registers and went idle
     - 12.05, 12.19 and 12.19 FP64 FMAs per cycle
     - No target
   * - Fairness, four contexts on the load and FMA loop
     - Shares 0.125, 0.125, 0.250 and 0.500, at most 0.1% off. The contexts
       wait at rename for shared RS entries in 66% to 73% of the cycles and
       for a shared read tracker in 75% to 95% of the port cycles
     - Met
   * - Fairness, context 3 idle
     - Shares 0.250, 0.250 and 0.500, 0.0% off. The three commit 102.0% of
       the four-context total
     - Met
   * - Fairness, four contexts on the throughput loop with its store
       (``kernel=loop``)
     - At most 0.5% off each share (context 0). With context 3 idle, the
       three commit 99.9% of the four-context total
     - Met
   * - Fairness, four contexts on gathers (``kernel=gather``)
     - At most 5.8% off each share (context 1). With context 3 idle, the
       three commit 99.5% of the four-context total
     - Met
   * - Isolation
     - Victim 99th percentile 165 cycles against 116 unloaded, 1.42 times
     - Met
   * - Isolation beside strided loads instead of gathers
     - Victim 99th percentile 158 cycles against 116 unloaded, 1.36 times
     - No target
   * - Coalescing, each build
     - 0.800 requests per distinct line, 16,547 ARs for 20,674 lines in
       1,899 groups. The ARs carry 20,674 beats, one per distinct line
     - Met
   * - Fairness, SEW 32 loop on contexts 0 and 2 against SEW 64 on 1 and 3
       (``perf_mixed_sew``)
     - Shares 0.183, 0.091, 0.363 and 0.363, up to 46.1% off (context 0)
     - Missed
   * - Fairness, gathers on contexts 0 and 2 against the SEW 64 loop on 1
       and 3 (``perf_mixed_gather``)
     - Shares 0.010, 0.220, 0.014 and 0.756, up to 94.5% off (context 2)
     - Missed

The mixed cases miss because the weights count grants, not elements. Rename
grants one micro-op, each RS select one row and tracker allocation one beat,
whatever the number of elements they carry. In ``perf_mixed_sew`` every
context waits for shared RS entries and read trackers, and the contexts
dispatch in 5.4%, 5.4%, 10.8% and 21.5% of the cycles, which is 1:1:2:4. A
SEW 32 micro-op or beat carries twice the elements of a SEW 64 one, so the
shares come out at 2:1:4:4, with the SEW 32 contexts 46.1% over their weight
and the SEW 64 contexts 27% under it. In ``perf_mixed_gather`` the read
trackers bind. Contexts 0 and 1 hold about the same number of trackers (15.6
and 15.1), but a gather brings one element per beat, while the loop brings
eight and also multiplies and stores each of them, so it commits about 23
times as many element-operations per tracker. The gather micro-ops keep
their RS entries while they wait for their lines, and the gather contexts
dispatch in only 0.2% and 0.3% of the cycles.

The fairness and isolation rows come from the probes that the testbench
binds into rename, decode, the ROB, the store drain and the read trackers.
Each measurement prints, per context, the share of cycles in which its head
micro-op waits for each resource. Before the arbiters stopped refilling
credit in cycles in which every context only waits, the waiting contexts'
credits all reached the limit, and every kernel gave equal shares.

Coverage
--------

Coverage is recorded by the tests themselves. In ``make test`` the Verilator
runs of the small build (every top-level list, and the lane group, sorter,
load path and store testbenches) and the FP testbench are built with
Verilator's line and user coverage, so each of those runs is both a test run
and a coverage run. The large build runs in Verilator without coverage and
both builds run in the simulator, so every test still runs four times in
``make test``. CI (``make ci``) runs every test twice, once on each build:
the large build in the simulator and the small build in Verilator with
coverage. The large build's Verilator runs are left to ``make test`` and
``make test-verilator-large``, because that model took most of an hour to
compile while the other CI lanes loaded every core. The small build's
simulator runs are left to ``make test`` and ``make test-sim-small``, because
the same tests on the same build already run in CI in Verilator, and the
simulator's runs of the large build check the same assertions. CI then runs
the report (``make coverage-report``), and ``make coverage`` runs
the tests and the report on their own. The small build was chosen because
its model builds and runs in a fraction of the large build's time. Lines
that only the large build reaches (the second AXI port, contexts 2 and 3)
therefore count as missed. The
data of every run is merged, and ``dv/coverage_report.py`` reports the design
files under ``rtl/`` only. The testbench, the checkers under ``rtl/check``
and the macro models under ``rtl/models`` are left out at build time
(``dv/coverage.vlt``), which does not affect cover properties.

A line counts as hit when any coverage point that spans it was reached in
any instance and any run. Branches are the arms that Verilator counts: the
taken and the implicit or written else arm of every ``if``, every ``case``
item and default, and both arms of every conditional operator. They come
from Verilator's own branch points and from its line points that open an
arm, so nothing is estimated. Toggle coverage is not measured.

Lines that cannot be reached are listed in ``dv/coverage_exclusions.txt``
as ``file:line`` or ``file:first-last``, each with its reason. An excluded
line also drops the branches that start on it. The report fails when a
section of the data is missing, when a line of the data or of the exclusion
file cannot be parsed, when an exclusion matches no line, when lines or
branches fall below 90%, or when a cover point of the table below is missed
or absent from the data.

Cover points
~~~~~~~~~~~~

The cover points are cover properties in the checkers under ``rtl/check``,
one property for each bin, because Verilator merges the copies of a
property in a generate loop.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - ``c_scatter_16way_dup``
     - The sorter takes a store group of 16 active elements on one address
   * - ``c_mask_all_off``
     - The cross-lane unit distributes a mask in which every element is off
   * - ``c_load_fault_mid_vector``
     - A load traps on an access fault at an element above 0
   * - ``c_store_fault_mid_vector``
     - A store traps on an access fault at an element above 0
   * - ``c_gather_resume_vstart``
     - An indexed load is sent to the load-store queue with vstart above 0
   * - ``c_fof_trim``
     - A fault-only-first load ends with vl trimmed and no trap
   * - ``c_fof_trap``
     - A fault-only-first load traps at element 0
   * - ``c_early_load``
     - A load descriptor is taken for early issue
   * - ``c_fence``
     - A fence reaches the load-store queue
   * - ``c_read_error``
     - An R beat returns SLVERR or DECERR
   * - ``c_store_error``
     - A B error on a committed store raises the context's imprecise error
   * - ``c_write_hold``
     - A write burst waits on an open write of its context to the same bytes
   * - ``c_buffer_full``
     - Every store data slot is taken
   * - ``c_apb_error``
     - An APB access ends with PSLVERR
   * - ``c_flush_beside_fma``
     - A context is flushed while another context has FMA rows in a lane
       group pipeline
   * - ``c_all_ctx_issue``
     - Every context hands over an instruction in the same cycle
   * - ``c_rs_shared_wait``
     - A context waits at rename for a shared RS entry
   * - ``c_sdb_wait``
     - A context waits at rename for a store data slot
   * - ``c_reset_mid_traffic``
     - Reset is asserted with reads open on AXI
   * - ``c_fp64_subnormal_fma``
     - An FP64 FMA row in a lane group gives a subnormal result
   * - ``c_fma_rne_fp32``, ``c_fma_rne_fp64``, ``c_fma_rtz_fp32``,
       ``c_fma_rtz_fp64``, ``c_fma_rdn_fp32``, ``c_fma_rdn_fp64``,
       ``c_fma_rup_fp32``, ``c_fma_rup_fp64``, ``c_fma_rmm_fp32``,
       ``c_fma_rmm_fp64``
     - An FMA row step in each rounding mode at FP32 and at FP64
   * - ``c_mem_unit_load``, ``c_mem_unit_store``, ``c_mem_strided_load``,
       ``c_mem_strided_store``, ``c_mem_ordered_load``,
       ``c_mem_ordered_store``, ``c_mem_unordered_load``,
       ``c_mem_unordered_store``, ``c_mem_whole_load``,
       ``c_mem_whole_store``, ``c_mem_mask_load``, ``c_mem_mask_store``
     - A memory instruction of each form as a load and as a store
   * - ``c_trap_illegal``, ``c_trap_load_misaligned``,
       ``c_trap_load_access``, ``c_trap_store_misaligned``,
       ``c_trap_store_access``
     - A trap of each cause on the completion channel

Coverage results
~~~~~~~~~~~~~~~~

Coverage results
~~~~~~~~~~~~~~~~

The last CI run before this release landed hit 99.5% of lines (6,682 of
6,716), 99.0% of branches (2,565 of 2,590) and all 47 cover points, from 199
top-level runs of the small build and the unit testbenches.

A whole-register load reaches the LSQ as a unit-stride descriptor
(``MemUnit``), as the memory ordering guide states, and only ``vs<n>r.v``
sends ``MemWhole``. The cover point ``c_mem_whole_load`` is therefore taken
from the issue channel, as an accepted ``vl<n>re<eew>.v``, and
``whole_reg_loads`` hits it.

Invariants
----------

Checker modules bound into each unit carry the handshake, FIFO and ordering
assertions. The memory model checks on every transfer that a burst stays in
one 256-byte chunk on its port, that IDs in flight are unique and that W
follows AW.
