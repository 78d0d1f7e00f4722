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
every test runs four times. CI leaves out the large build's Verilator runs,
so there every test runs three times (the test plan's section on coverage
gives the reason). Coverage is therefore measured on the small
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
with eqy, which ``make mutants`` runs for them. In the last CI run 13 mutant
runs hit the 300 s wall-clock limit of that run while every core was loaded,
which counts as no kill, so the limit is now 1,800 s; those rows were killed
in the previous landing's run. A row whose mutant
survives its test and has no killing test yet is listed in
``dv/tests/known_issues.txt`` with its id and does not fail CI. Four rows of the
lane group's FMA left the table because their lines are gone, two when the
leading-zero count was rebuilt and two (M20 and M29) when the carry selection
moved into the third stage.

Throughput, fairness, isolation and coalescing
----------------------------------------------

The throughput loop was measured on this release's RTL. Fairness,
isolation and coalescing were not measured again, so their figures below
are those of earlier releases' RTL.

* Throughput (``make throughput``, large build, seed 1): 12.19 FP64 FMAs per
  cycle over 96 iterations (76.2% of 16) against 13.6, up from 7.91 on the
  previous release. The same loop with the three other contexts enabled and
  idle gives 12.19, and so does the run after three contexts were meant to
  leave registers in the shared pool, but that run's idle contexts held no
  shared register when the loop started, so it does not test their return.
  The budget table of that run (4,032-cycle window, FMA pipes idle for 960
  cycles) is below. The instruction queue is full in 93% of the window, the
  RS entries of the loop's context are at their limit in 43% and the read
  trackers in 29%. Which of these starves the FMA pipes was not analysed
  further in this release. The table prints 0 as the store data buffer's limit, which
  is a fault of the report, not of the buffer.

.. list-table::
   :header-rows: 1

   * - Resource
     - Held on average
     - Limit
     - Cycles full
     - FMA idle cycles while full
   * - Instruction queue
     - 15.93
     - 16
     - 3,744
     - 864
   * - Memory-order queue
     - 18.64
     - 32
     - 0
     - 0
   * - ROB
     - 17.10
     - 32
     - 0
     - 0
   * - Store data buffer
     - 9.79
     - (see above)
     - 0
     - 0
   * - RS entries
     - 8.56
     - 10
     - 1,728
     - 672
   * - Read trackers
     - 94.05
     - 104
     - 1,152
     - 192
   * - Write trackers
     - 20.19
     - 52
     - 0
     - 0

* Fairness (``make fairness``): at most 0.1% off each share at weights
  1:1:2:4 on the load and FMA loop. Mixed kernels were far from their shares
  (gathers against the SEW 64 loop up to 93.5% off), without a target.
* Isolation (``make isolation``): 1.43 times unloaded (169 against 118
  cycles), met.
* Coalescing (``make coalescing``): 0.800 requests per distinct line, met,
  measured two releases ago.

Unordered FP reductions
-----------------------

``xlu_fredusum_latency`` times ``vfredusum``, ``vfredmin`` and ``vfredmax``
at LMUL 8 and VLMAX against the 200-cycle bound of the specification. Both
builds ran it in the simulator (``make test-sim-small`` and
``make test-sim-large`` with that test), and the small build also ran it in
Verilator (``make test-verilator-small``). The table gives the range over
both simulators, seed 1.

.. list-table::
   :header-rows: 1

   * - Build
     - Sources ready before issue
     - Sources loaded just ahead
     - Behind an older ``vfredosum``
   * - Small (128 and 256 elements)
     - 154 to 155 cycles
     - 110 to 125 cycles
     - 163 cycles
   * - Large (512 and 1,024 elements)
     - 166 to 167 cycles
     - 117 to 129 cycles
     - 175 cycles

Timing
------

Unit synthesis at 400 MHz, ASAP7 slow corner, before layout, on this
release's RTL where a run finished:

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup slack (ps)
     - Worst path
     - Make target
   * - ``sph_issue``
     - +22
     - decode's descriptor valid, from the issue channel
     - ``make synth-unit-sph_issue``
   * - ``sph_ctu``
     - +386
     - ROB state, from the head pointer
     - ``make synth-unit-sph_ctu``
   * - ``sph_isc``
     - +260
     - one compare-exchange layer
     - ``make synth-unit-sph_isc``
   * - ``sph_lane_group``
     - -12
     - ALU write-back row, from the operation of the ALU step
     - ``make synth-unit-sph_lane_group``
   * - ``sph_xlu``
     - -26
     - one level of the integer reduction tree, from the level before
     - ``make synth-unit-sph_xlu``

The runs of ``sph_ctu`` and ``sph_isc`` are from before the FP reduction
tree and the copy slot were merged, and the run of ``sph_issue`` is from
before the tree only. The runs of ``sph_lane_group`` and ``sph_xlu`` are from this
release's RTL. Before the FMA was rebalanced, they missed by
99 ps and 412 ps, at the FMA's leading-zero count and at the magnitude
selected in the fourth FMA stage of a reduction tree node.

The whole large build (``make synth``) was synthesized on this release's RTL
on an otherwise idle host, in about 12 minutes (4,071,055 cells, 693,654 um2
before layout). It misses 400 MHz in every unit but the CTU. Synthesis
reported that the clock was out of reach and aimed at what it could reach,
so every figure but the worst can be pessimistic by up to the worst miss.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup slack (ps)
     - Worst endpoint and its start
   * - ``sph_lsq``
     - -936
     - the read port's order candidate, from the other port's line read
   * - ``sph_xlu``
     - -723
     - the fold adder's leading-zero count of the FP reduction tree
   * - ``sph_lane_group``
     - -623
     - the FMA's leading-zero count
   * - ``sph_rs_bank``
     - -477
     - the load row register, from an entry's row state
   * - ``sph_issue``
     - -470
     - the instruction queue count, from the store data buffer's context
   * - ``sph_isc``
     - -245
     - the sorter input, from the drain's line poster
   * - ``sph_cfg``
     - -49
     - the APB error flag, from the APB request
   * - ``sph_ctu``
     - +403
     - ROB full, from the head pointer

The next worst paths run from the lane group's flush stage into the sorted
group RAM's bypass flag (-906 ps), from the sorter's output into the group
RAM's write data (-834 ps) and from the store data buffer's check read into
its RAM bypass (-808 ps). Many of the worst paths cross a unit boundary
without a register, so the unit-alone runs do not show them. None of these
paths was mended in this release.

Layout
------

``doc/layout.rst`` gives the flow and its results. ``sph_cfg`` passes every
check with its routed netlist proved equal to the RTL (``make pnr-sph_cfg``).
``sph_ctu`` misses hold at the fast corner by 7.6 ps and its equivalence
check gave no answer (``make pnr-sph_ctu``). The other units were not laid
out. The netlist of the whole small build passes ``main_e64_m1`` in the
simulator and leaves reset with all 12 control outputs known
(``make gate``).
