Results and known limits
========================

This guide gives the figures behind the README's table, says what each was
measured on, and explains the limits that the README lists in one line. Every
figure names the make target that measured it. A figure that was not measured
again on this release's RTL says so.

Test suite and coverage
-----------------------

``make ci`` runs lint, the tests, the coverage report, the chip-rules
elaboration, the formal proofs and the mutants. The Verilator runs of the
small build (top-level lists and unit testbenches) and the FP testbench are
built with line, branch and cover-point coverage, so one run serves as the
test and the coverage run. In ``make test`` the large build also runs in
Verilator without instrumentation and both builds run in the simulator, so
every test runs four times. CI runs each test once per build, the large
build in the simulator and the small build in Verilator (the test plan's
section on coverage gives the reasons). Coverage is therefore measured on the small
build, the unit testbenches and the FP testbench. Lines that only the large
build reaches (the second AXI port, contexts 2 and 3) count as missed.

``dv/coverage_report.py`` merges the data and checks 90% of lines, 90% of
branches, every cover point of the test plan and that every exclusion in
``dv/coverage_exclusions.txt`` still matches a line. A goal that is missed and
listed in ``dv/tests/known_issues.txt`` (``coverage_lines``,
``coverage_branches``, ``coverage_points``) is reported as a known miss and
does not fail CI. A part that left no data fails the report.

Formal proofs
-------------

``make formal`` runs every proof of ``doc/formal.rst`` with its own CPU-time
limit and a wall-clock limit, and an undecided proof fails. Register ownership
in rename is proved without a bound with two active contexts at 16 physical
registers, the memory-order queue's ordering at 4 entries, and the arbiter's
grant bound at two and four requesters. The bound checkers of the queue's
ordering and of the grant bound also run in every top-level test.

Mutants
-------

``dv/mutants/table.tsv`` lists deliberate test bugs. Each of the eight units
has at least three rows. Rows M39 and M55 are proved equivalent to the RTL
with eqy, which ``make mutants`` runs for them. In the last run before this
release landed (in CI, with the other lanes beside it) 45 of the 49 rows
were killed, M39 and M55 were proved equivalent, M36 is waived, and M43
survived. No run reached the 1,800 s wall-clock limit. A row whose mutant
survives its test and has no killing test yet is listed in
``dv/tests/known_issues.txt`` with its id and does not fail CI. Four rows of the
lane group's FMA left the table because their lines are gone, two when the
leading-zero count was rebuilt and two (M20 and M29) when the carry selection
moved into the third stage.

Throughput, fairness, isolation and coalescing
----------------------------------------------

The targets were measured on this release's RTL, in the simulator on the
large build, seed 1.

* Throughput (``make throughput``): 12.94 FP64 FMAs per cycle over 96
  iterations (80.9% of 16) with the single-tenant caps of the interface
  specification (RS cap 14, read-tracker cap 120), against 13.6, so the
  target is missed. At the reset caps the loop gives 12.05, with the three
  other contexts enabled and idle 12.19, and after three contexts left all
  32 shared registers holding their state and went idle 12.19 (copies
  returned the 32 registers 130 cycles after the last of those contexts went
  idle, before context 0 started). The budget table of the single-tenant run
  (3,798-cycle window, FMA pipes idle for 727 cycles) is below.

.. list-table::
   :header-rows: 1

   * - Resource
     - Held on average
     - Limit
     - Cycles full
     - FMA idle cycles while full
   * - Instruction queue
     - 15.92
     - 16
     - 3,510
     - 693
   * - Memory-order queue
     - 23.86
     - 32
     - 0
     - 0
   * - ROB
     - 23.59
     - 32
     - 0
     - 0
   * - Store data buffer
     - 29.68
     - 32
     - 816
     - 104
   * - RS entries
     - 13.07
     - 16
     - 750
     - 252
   * - Read trackers
     - 117.77
     - 128
     - 440
     - 78
   * - Write trackers
     - 21.20
     - 52
     - 0
     - 0

The R and W channels each move 1.62 and 1.60 lines a cycle over the two
ports, 81% of their peak, and the FMA pipes run at the same 81%. The read
ports hold about 118 trackers each, at the early-load limit, and early
requests wait for a tracker in nearly every cycle, so at 0.81 lines per port
per cycle each tracker is held about 145 cycles per line against the
100 cycles of memory. The rest is the wait for every line of a load
micro-op before its first row is posted, and the crossbar. Shortening that
hold was not attempted in this release. Posting rows before a micro-op's
last line returns would need the repair posts that the design review's fix
for late read errors chose to avoid.

* Fairness (``make fairness``): within 0.1% of each share at weights
  1:1:2:4 on the load and FMA loop, 0.5% on the throughput loop and 5.8% on
  the gather kernel, over three 50,000-cycle windows each, with the idle
  context's share taken up (102.0%, 99.9% and 99.5% of the four-context
  total), met. With two kernels over two 50,000-cycle windows the target is
  missed. The SEW 32 loop on contexts 0 and 2 against the SEW 64 loop on 1
  and 3 gives shares of 0.183, 0.091, 0.363 and 0.363 against 0.125, 0.125,
  0.250 and 0.500 (46.1% off, context 0). Rename grants follow the weights,
  but a SEW 32 micro-op or beat carries twice the elements. Gathers on 0 and
  2 against the SEW 64 loop give 0.010, 0.220, 0.014 and 0.756 (94.5% off,
  context 2). The read trackers bind there, and a gather brings one element
  per beat where the loop brings eight and also multiplies and stores each.
* Isolation (``make isolation``): the victim's 99th percentile is 1.42
  times its unloaded latency (165 against 116 cycles) beside three
  contexts of gathers, met, and 1.36 times beside strided loads (158
  cycles), without a target.
* Coalescing (``make coalescing``): 0.800 requests per distinct line on
  both builds (16,547 requests for 20,674 lines in 1,899 groups of 16
  elements), met. A small-build gather forms each group from four index
  rows, so its sorter input is limited to one group per four index rows
  (27% of the cycles in ``rate_gather_strided``, a listed known issue).

Unordered FP reductions
-----------------------

``xlu_fredusum_latency`` times ``vfredusum``, ``vfredmin`` and ``vfredmax``
at LMUL 8 and VLMAX against the 200-cycle bound of the specification. The
figures come from the last CI run before this release landed, which ran
the large build in the simulator and the small build in Verilator, seed 1.

.. list-table::
   :header-rows: 1

   * - Build
     - Sources ready before issue
     - Sources loaded just ahead
     - Behind an older ``vfredosum``
   * - Small (128 and 256 elements)
     - 154 to 155 cycles
     - 120 to 125 cycles
     - 163 cycles
   * - Large (512 and 1,024 elements)
     - 166 to 167 cycles
     - 131 to 137 cycles
     - 175 cycles

Timing
------

Unit synthesis at 400 MHz, ASAP7 slow corner, before layout:

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup slack (ps)
     - Worst path
     - Make target
   * - ``sph_issue``
     - +15
     - decode's descriptor valid, from the issue channel
     - ``make synth-unit-sph_issue``
   * - ``sph_rs_bank``
     - +6
     - the entry count of the RS quota, from an entry's row state
     - ``make synth-unit-sph_rs_bank``
   * - ``sph_ctu``
     - +386
     - ROB state, from the head pointer
     - ``make synth-unit-sph_ctu``
   * - ``sph_isc``
     - +260
     - one compare-exchange layer
     - ``make synth-unit-sph_isc``
   * - ``sph_cfg``
     - +262
     - the APB error flag, from the APB request
     - ``make synth-unit-sph_cfg``
   * - ``sph_lane_group``
     - -12
     - ALU write-back row, from the operation of the ALU step
     - ``make synth-unit-sph_lane_group``
   * - ``sph_lsq``
     - -661
     - the store data buffer's RAM read address, from the drain's capture
       offset
     - ``make synth-unit-sph_lsq``
   * - ``sph_xlu``
     - -26
     - one level of the integer reduction tree, from the level before
     - ``make synth-unit-sph_xlu``

None of these unit runs was repeated on this release's RTL. Those of
``sph_lsq`` and ``sph_lane_group`` predate its changes to the load-store
queue and the RAM wrapper, and those of ``sph_ctu`` and ``sph_isc`` predate
the FP reduction tree and the copy slot. Before the timing changes of each
unit, run alone, the lane group missed by 99 ps at the FMA's leading-zero
count, the cross-lane unit by 412 ps in the fourth FMA stage of a reduction
tree node, and the LSQ by 1,022 ps from the drain's line poster into its
group load. A run alone gives each input 500 ps of input delay, which paths
from the flush, epoch and configuration inputs cannot meet, while in the
whole build they start at a register.

The whole large build (``make synth``) was synthesized on this release's
RTL (4,160,382 cells, 643,777 of them
registers, 704,197 um2 before layout). It misses 400 MHz in five units.
The slacks below are those of the synthesized netlist, timed with wire
loads by fan-out and before any buffering or sizing repair, and a path
whose driver has a large fan-out can move by 200 ps or more from one
synthesis to the next after a change elsewhere. The layout estimate of
the same run, with wires, clock tree and buffers, misses the clock by
129 ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup slack (ps)
     - Worst endpoint and its start
   * - ``sph_lsq``
     - -498
     - a read port's line RAM write enable, from its registered R beat
   * - ``sph_isc``
     - -238
     - a sorter stage's valid, from a drain poster's group pointer
   * - ``sph_rs_bank``
     - -209
     - the load free flags, from an entry's row state
   * - ``sph_lane_group``
     - -188
     - the rounding register of an FP-to-integer convert, from its shift
       register
   * - ``sph_xlu``
     - -78
     - an FP misc node of the final fold, from the fold's chain slot
   * - ``sph_issue``
     - +107
     - rename's store data wait, from the store data buffer's context
   * - ``sph_cfg``
     - +249
     - the configuration registers, from the APB request
   * - ``sph_ctu``
     - +422
     - a ROB entry's state, from a lane group's write-back register

The two worst paths run from a read port's registered R beat, through the
tracker lookup by ID, to its line RAM's write enable (-498 ps and -471 ps
at the macro's pin). The next are the configuration block's registers into
a read port's tracker offsets (-376 ps) and a drain poster's group pointer
into the store data buffer's read address and the memory-order counts
(-352 to -345 ps).

The whole small build (``make synth-small``) gives 1,850,223 cells, 372,997
of them registers, and 302,060 um2. Its index RAMs, banked by row number
and built from flops because each bank is under the RAM wrapper's macro
size, added 62,141 cells and 17,387 registers when they were banked
(1,814,877 cells against 1,752,736, both on earlier RTL). The small build's worst path
is a drain poster's group pointer into a memory-order count (-336 ps).

Layout
------

``doc/layout.rst`` gives the flow and its results. ``sph_cfg``,
``sph_issue``, ``sph_ctu``, ``sph_isc``, ``sph_rs_bank``, ``sph_xlu`` and
``sph_lane_group`` of the small build are routed with no DRC violation,
meet setup and hold at both corners and are proved equal to their RTL
(``make pnr-<unit>``). ``sph_lsq`` is not yet laid out: the
detailed router leaves 1,182 violations at the pin edges of its macros,
and the setup slack estimated after global routing is -32 ps.
The netlist of the whole small build passes ``main_e64_m1`` in the
simulator and leaves reset with all 12 control outputs known
(``make gate``).
