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
from the host's IEEE arithmetic, independent of the design.

Every test runs on both builds, in the simulator and in Verilator, from a
random register state, with assertions on, and ends under a cycle watchdog.
``make test`` runs the lists ``dv/tests/list*.txt`` on seed 1. The
cross-lane tests (``dv/tests/list_xlu.txt``) predict the results of the
instructions that the reference model does not cover yet from the model's
register state, through the test's ``predict`` hook. Tests that
are known to fail are listed with their reason in
``dv/tests/known_issues.txt`` and in the README, and do not fail the target.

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

The register header is checked against the register table of the
interface guide by ``dv/tests/check_regs_header.py``.

Planned tests
-------------

.. list-table::
   :header-rows: 1

   * - Area
     - Case
   * - Traps
     - Gather faulting mid-vector with a younger vsetvl in flight, resumed
       from vstart
   * - Ordering
     - Scatter duplicates across sorter groups and micro-ops at LMUL 8 with
       writes completed out of order, and a 16-way identical-index scatter
   * - Ordering
     - Scatter fed by a slow FMA followed by a gather of the same table at
       LMUL 8, beside another context's strided loads, which must not stall
   * - Ordering
     - An all-masked indexed store produces no traffic
   * - Faults
     - vle64ff with SLVERR and DECERR mid-vector and at element 0, and with
       window faults
   * - Registers
     - vredsum.vs with vd inside the vs2 group at LMUL 4, masked compares
       and reductions writing v0
   * - Cross-lane
     - vcpop.m returns 0 and vfirst.m returns -1 at vl = 0
   * - Isolation
     - A context's FP32 vfredosum beside another context's masked LMUL 8
       vadd.vv, whose latency is checked against the stated bound
   * - Isolation
     - Three contexts leave the shared register pool full of architectural
       state and go idle, and a fourth runs the throughput loop
   * - Isolation
     - Two contexts run SpMV with small minimums under full early issue

Targets
-------

The four targets of the requirements (fairness, isolation, coalescing and
throughput) each get a make target that reports its figure. None is built
yet.

Invariants
----------

Checker modules bound into each unit carry the handshake, FIFO and ordering
assertions. The memory model checks on every transfer that a burst stays in
one 256-byte chunk on its port, that IDs in flight are unique and that W
follows AW.
