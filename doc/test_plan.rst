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
``make test`` runs the list in ``dv/tests/list.txt`` on seed 1. Tests that
are known to fail are listed with their reason in
``dv/tests/known_issues.txt`` and in the README, and do not fail the target.

Directed tests
--------------

.. list-table::
   :header-rows: 1

   * - Area
     - Case
     - State
   * - Main path
     - vsetvli, vle64 issued early, vadd.vv, vfadd.vv, vse64 at LMUL 1 and 8,
       SEW 64 and 32, vl below VLMAX
     - In the suite
   * - Sorter
     - vlse64 with positive, negative and zero stride
     - In the suite
   * - Cross-lane
     - vmv.x.s to the core, a masked vadd.vv with v0 distribution
     - In the suite
   * - Cross-lane
     - vmv.x.s with vl = 0 returns element 0
     - In the suite
   * - CSRs
     - Reads of vl, vtype, vlenb, a vstart write used by the next
       instruction
     - In the suite
   * - Traps
     - Illegal instruction, trap-acknowledge, continue
     - In the suite
   * - Traps
     - vle64 faulting mid-vector on the window, resumed from vstart
     - In the suite
   * - Errors
     - SLVERR on B after commit: error output and store_err flag
     - In the suite
   * - Contexts
     - Every context runs the main path at once on disjoint windows
     - In the suite
   * - Random
     - Random streams of the supported subset against the reference model
     - In the suite
   * - Traps
     - Gather faulting mid-vector with a younger vsetvl in flight, resumed
       from vstart
     - Planned (gathers)
   * - Ordering
     - Committed vse64 waiting on a long B, illegal trap, vle64 of the same
       address after trap-acknowledge
     - Planned
   * - Ordering
     - Scatter duplicates across sorter groups and micro-ops at LMUL 8 with
       writes completed out of order, 16-way identical-index scatter
     - Planned (scatters)
   * - Ordering
     - Scatter fed by a slow FMA followed by a gather of the same table at
       LMUL 8, beside another context's strided loads, which must not stall
     - Planned (indexed accesses)
   * - Ordering
     - All-masked indexed store produces no traffic
     - Planned (indexed stores)
   * - Faults
     - vle64ff with SLVERR and DECERR mid-vector and at element 0, and with
       window faults
     - Planned (fault-only-first)
   * - Registers
     - vredsum.vs with vd inside the vs2 group at LMUL 4, masked compares
       and reductions writing v0
     - Planned (reductions, compares)
   * - Cross-lane
     - vcpop.m returns 0 and vfirst.m returns -1 at vl = 0
     - Planned
   * - Isolation
     - A context's FP32 vfredosum beside another context's masked LMUL 8
       vadd.vv, whose latency is checked against the stated bound
     - Planned (reductions)
   * - Isolation
     - Three contexts leave the shared register pool full of architectural
       state and go idle, and a fourth runs the throughput loop
     - Planned
   * - Isolation
     - Two contexts run SpMV with small minimums under full early issue
     - Planned (gathers)
   * - Reset
     - Reset alone, in mid-traffic on every interface, and an access on
       every port in the first cycle after reset
     - Planned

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
