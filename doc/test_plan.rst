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
   * - ``load_merge_policies``
     - Loads whose vl or vstart falls inside a row, and masked loads, at
       SEW 32 and 64 under the undisturbed and the agnostic tail and mask
       policies. Every element outside the body or masked off must keep its
       old value, which the reference model gives

The register header is checked against the register table of the
interface guide by ``dv/tests/check_regs_header.py``.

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
   * - ``iso_reg_owner``
     - Every context loads its own data into all 32 registers and then keeps
       many LMUL 8 destinations renamed at once, while the shared-register
       caps (PREG) move between 0 and 32 under traffic. Context 0 runs on
       after the others go idle with whatever they hold. Every register of
       every context is stored and compared at the end, so a register read
       by two owners shows as wrong data, and a register never returned
       shows as a hang under the watchdog.
   * - ``iso_flush_beside_chain``
     - Contexts 1 to 3 run vle64 followed by a vfmacc.vv that chains on the
       load rows, at LMUL 8. Context 0 runs the same chain with younger work
       in flight and is flushed eight times, alternately by an illegal
       instruction and by a window fault partway through a load. The test
       fails unless some flush lands while another context has an FMA
       accepted and not yet committed.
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

The specification states no number for the commit bound of a context inside
its minimums. ``iso_min_share_commit`` takes the instruction's worst
unloaded latency, multiplies it by the sum of the active weights over the
context's own weight, and adds one memory latency. That is the latency
the instruction would have if every arbitrated step gave it only its
weighted share, plus one round trip queued behind the other contexts.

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

The measurements run on the large build in Verilator, outside CI, because
each takes minutes. Each prints one line that starts with the target's name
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
     - ``perf_fairness``
     - 100 cycles fixed, no backpressure
     - Largest deviation of a context's share from its weight, against 10%
   * - ``make isolation``
     - ``perf_isolation``
     - 80 cycles fixed, no backpressure
     - 99th percentile over unloaded latency, against 1.5

**Throughput.** Context 0 runs ``vsetvli`` at SEW 64, LMUL 8 and VLMAX
(512 elements), loads a multiplier into v24 and an accumulator into v16, and
then repeats vle64 v8, vfmacc.vv v16, v24, v8 and vse64 v16 over four source
and four destination buffers. FMAs are counted at commit, from the
completion responses: the window runs from the response of the 16th
vfmacc.vv to that of the 112th, so it holds 96 x 512 FMAs, and the figure is
that count over the window's cycles. The other contexts are disabled.
``make throughput`` then repeats the run with them enabled and idle, where
they keep their minimums, and reports it without a target.

Probes bound into the units (``dv/tests/sph_perf_probe.sv``) count, over the
same window, what each stage waits on: rename stalls by cause, instruction
queue, memory-order queue and ROB occupancy, RS entries by kind and idle
selects, read and write trackers held, AR, R, AW, W and B transfers per
cycle, returned lines that wait for their load's dispatch, and the store
drain's states. Each run prints them as lines that start with ``budget:``,
as rates per cycle summed over the banks or ports.

**Fairness.** Contexts 0 to 3 get weights 1, 1, 2 and 4 in ARB and all run
the throughput loop on their own buffers, with enough instructions queued
that none ever waits on its core. After 10,000 cycles the test reads every
context's ELEMOPS through APB, as software would, at the edges of two
windows of 50,000 cycles. A context's share is its increase over the sum of
all increases, and it must lie within 10% of its weight over the sum of the
weights. Context 3 then stops. After its last response and 4,000 more cycles,
one more window checks the other three against 1:1:2, and their total must
reach at least 90% of the four-context total, because the idle context's
share goes to the others. ``make fairness`` then reports two mixed cases
without a target: the SEW 32 loop on contexts 0 and 2 against the SEW 64
loop on 1 and 3, and gathers on contexts 0 and 2 against the unit-stride loop
on 1 and 3.

**Isolation.** Context 0 is the victim. It issues a vle64 of 256 elements
(LMUL 4) alone in flight, with a random gap of 10 to 60 cycles between
loads, and its latency runs from acceptance on the issue channel to the
completion response. Forty loads with the block otherwise idle give the
unloaded latency (their median). Contexts 1 to 3 then run vluxei64 at
LMUL 8 over random 8-byte offsets into a 256 KiB table of their own, and
after 3,000 cycles the victim issues 300 more loads. The figure is the 99th
percentile by nearest rank over the unloaded latency. The loaded phase
stops after 150,000 cycles, and a load still open then counts with the
latency it has reached, so the figure becomes a lower bound. The
measurement needs indexed loads. Until they are built the gathering
contexts trap on their first gather and the target reports that it was not
measured, which counts as a miss. ``make isolation`` then runs the same
measurement with strided loads of a 448-byte stride (one line per element)
in place of the gathers, and reports it without a target.

Results
~~~~~~~

Large build, seed 1, in Verilator.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Status
   * - Throughput
     - 7.91 FP64 FMAs per cycle (49.5% of 16)
     - Missed
   * - Throughput, three idle contexts enabled
     - 7.91 FP64 FMAs per cycle
     - No target
   * - Fairness, four contexts
     - Shares 0.160, 0.160, 0.320 and 0.360 against 0.125, 0.125, 0.25 and
       0.5, up to 28% off
     - Missed
   * - Fairness, context 3 idle
     - Shares 0.254, 0.254 and 0.491 against 0.25, 0.25 and 0.5, 1.7% off.
       The three commit 97% of the four-context total
     - Met
   * - Fairness, shared-register cap 32 on every context, in the simulator
       (``+preg_cap=32``)
     - Shares 0.152, 0.152, 0.303 and 0.393, up to 21.6% off. With
       context 3 idle, 2.1% off
     - No target
   * - Isolation
     - Not measured, indexed loads trap as illegal instructions
     - Missed
   * - Isolation, strided stand-in
     - Victim median 14,071 cycles and 99th percentile at least 98,768 over
       the 5 loads that finished within the budget, against 136 unloaded
     - No target
   * - Mixed, SEW 32 loop on contexts 0 and 2 against SEW 64 on 1 and 3
     - Shares 0.209, 0.104, 0.416 and 0.271
     - No target
   * - Mixed, gathers against unit-stride
     - Not measured, indexed loads trap as illegal instructions
     - No target

The single-context loop commits about half of the FMAs the lanes can do.
Its window is held by the instruction queue and the memory-order queue of
the context, which are full in nearly every cycle, while each read port
moves half a line a cycle.
With four contexts, the weight-4 context gets about 36% where 50% is its
share, while the other three keep their weights in proportion, and the
split comes within 2% once it goes idle. Beside strided loads, the victim's
256-element load starves. The same contexts leave an LMUL 1 load within the
commit bound (``iso_min_share_strided``), so the starvation shows only for
the larger load.

Invariants
----------

Checker modules bound into each unit carry the handshake, FIFO and ordering
assertions. The memory model checks on every transfer that a burst stays in
one 256-byte chunk on its port, that IDs in flight are unique and that W
follows AW.
