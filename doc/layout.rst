Layout
======

Sphene-VPU is laid out on ASAP7 at 400 MHz with the stock OpenROAD flow
scripts, from one flow configuration (``syn/pnr/config.mk``) and one SDC
(``syn/pnr/constraint.sdc``). Each block is synthesized first, and its
netlist goes to the flow in place of the flow's own synthesis. The routed
netlist is then proved equal to the block's RTL. The tools that run each
step are listed in ``tools/README.rst``.

What is laid out
----------------

A block past 40,000 cells is laid out at a reduced size or unit by unit.
The large build is far past that, and so is the small build: synthesis of
the whole small build (``make synth-small``) gives 1,814,877 cells, 372,307
of them registers. The small build's register-file banks are 56 words by 64
bits, under the 4,096 bits from which the RAM wrapper uses a macro, so they
are built from flops. The small build is therefore laid out unit by unit,
each unit at the small build's sizes, as a block with its own ports.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis, small build
   * - ``sph_cfg``
     - 3,966
   * - ``sph_rs_bank``
     - 22,118
   * - ``sph_issue``
     - 31,565
   * - ``sph_ctu``
     - 39,706
   * - ``sph_isc``
     - 55,424
   * - ``sph_xlu``
     - 168,703
   * - ``sph_lane_group``
     - 348,510
   * - ``sph_lsq``
     - 787,768

The counts come from the synthesis step of ``make pnr-<unit>`` on this
release's RTL. The two
largest units are taken whole by ``make pnr`` as well, because the small build has no
smaller size of them. Four units are still over 40,000 cells, so this does
not meet the 40,000-cell rule for them.

Running the flow
----------------

You run the whole flow with::

    make pnr

For each unit in ``PNR_UNITS``, ``make pnr-<unit>`` synthesizes the unit,
places and routes it, checks the flow's reports with
``syn/pnr/check_layout.py`` and proves the routed netlist equal to the RTL.
Every step runs even when an earlier one misses, and the target fails if
any step misses. ``make pnr`` goes on past a failing unit and ends with one
line per unit. Outputs go to ``build/pnr/<unit>/`` (``syn``, ``flow`` and
``equiv``), and the flow's own reports are under
``flow/reports/asap7/<unit>/base/``. A rerun starts the unit from scratch.

Constraints
-----------

The layout's synthesis and every step of the flow read
``syn/pnr/constraint.sdc``. ``make synth`` reads ``syn/sph_vpu.sdc``, a
second file with the same values.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk_i``
     - 2,500 ps (400 MHz), 50 ps uncertainty, 20 ps transition
   * - Input and output delays, maximum
     - 500 ps (a fifth of the period) on every port but the clock
   * - Input and output delays, minimum
     - 20 ps on every port but the clock
   * - Input drive and output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF
   * - Lane group position ``lg_id_i``
     - False path, because the top level ties it to a constant
   * - Corners
     - ``WC`` (slow, 0.63 V, 100 C) and ``BC`` (fast, 0.77 V, 25 C)

Before placement only the data ports are constrained and timed. The reset
``rst_ni`` stays unbuffered until placement has built its buffer tree, so a
delay timed on it earlier would be that of one cell driving every flop. The
flow's hook before clock tree synthesis (``syn/pnr/port_delay.tcl``) gives
``rst_ni`` the same minimum and maximum delays and drive as the data
inputs, and every later step times its recovery and removal checks.

The same hook moves the delays of the data ports from the ideal clock edge
to the clock pin of one register of the unit (``-reference_pin``). In the
whole block the registers that drive and sample a unit's ports hang on the
same clock tree, so a port path starts and ends about one insertion delay
after the edge. Timed from the ideal edge, an input of ``sph_ctu`` missed
hold by 136 ps at the slow corner, with 10,854 hold endpoints and the
repair's buffer limit reached.
Hold is repaired to 20 ps of slack (``HOLD_SLACK_MARGIN``), because the
extraction after routing moves hold slack by a few ps against the estimate
that repair works on. The hook after clock tree synthesis
(``syn/pnr/hold_repair.tcl``) repairs hold a second time with up to 60% more
buffers. In ``sph_ctu`` the 50 ps clock uncertainty makes the short
feedback path of nearly every ROB register a hold endpoint (10,841 after
clock tree synthesis), and the flow's own repair stops at its buffer
limit.

The register-file macro (``fakeregfile_128x64``) reaches the flow through
the RAM wrapper, with its LEF in ``ADDITIONAL_LEFS`` and its Liberty in
``ADDITIONAL_LIBS``. The platform has one Liberty file for the macro, so
the same timing serves both corners.

Checks
------

After the flow's final report, the hook ``syn/pnr/signoff.tcl`` writes
``6_signoff.rpt`` with the worst setup and hold paths of each corner, the
ports that lack a minimum or maximum delay, the endpoints that are not
timed, and whether every net is routed. The checker reads it and the
router's DRC report (``5_route_drc.rpt``). A unit passes when all of these
hold:

* every net is routed,
* the router reports no DRC violation,
* setup and hold slack are 0 or more at both corners,
* every port but the clock has a minimum and a maximum delay, and every
  endpoint is timed.

A missing report or section, or a section without a slack, counts as a
miss.

The routed netlist (``6_final.v``) is proved equal to a reference written
from the unit's RTL, with the register-file macros compared at their pins
and the synthesis stages as hints. Only a proof of equivalence passes. The
proof lets registers be merged or moved, and takes any power-up state of
the RTL that serves. It does not check clock domain crossings, and the
block has only one clock.

Results
-------

The figures below were measured on this release's RTL, one unit at a time
with ``make pnr-<unit>``. Slacks are in ps. Every unit in the table is
routed with no DRC violation and has every port constrained.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Equivalence
   * - ``sph_cfg``
     - 954.5
     - 79.9
     - 1461.0
     - 19.0
     - Proved
   * - ``sph_rs_bank``
     - 512.3
     - 69.9
     - 1013.9
     - 18.1
     - No answer
   * - ``sph_issue``
     - 234.7
     - 60.5
     - 871.6
     - 17.0
     - Proved
   * - ``sph_ctu``
     - 1140.6
     - 65.8
     - 1293.0
     - 16.1
     - Proved
   * - ``sph_isc``
     - 283.5
     - 79.2
     - 914.8
     - 14.1
     - Proved
   * - ``sph_xlu``
     - 268.8
     - 63.6
     - 918.5
     - 14.0
     - No answer
   * - ``sph_lane_group``
     - 335.5
     - 40.7
     - 984.8
     - 7.5
     - No answer

Every laid-out unit meets setup and hold at both corners. The equivalence
checker gave no answer for ``sph_rs_bank``, ``sph_xlu`` and
``sph_lane_group``. It found registers of the RTL reference that stay
unknown from power-up (128 in ``sph_rs_bank``, 22,537 in ``sph_xlu`` and
20,708 in ``sph_lane_group``) and reported the result as
inconclusive (exit 2), which counts as a miss. A second check of
``sph_rs_bank`` with the reset held for two cycles (mode ``replace``, 1,800 s)
also gave no answer, with the same 128 registers unknown. The job file of
``make pnr`` names no reset.

``sph_lsq`` does not route. At the configuration's 45% utilization the
router left 12,346 violations after its last round and unrouted nets, so
the flow stopped before its final report and no equivalence check ran
(``make pnr-sph_lsq``). A second run at 30% utilization and a placement
density of 0.45 (``make pnr-sph_lsq CORE_UTILIZATION=30
PLACE_DENSITY=0.45``) left 13,370, most of them spacing violations (metal,
end of line, corner) and 9,183 of them against the supply nets, so the
congestion of the cells is not the cause. The configuration keeps 45%.

Gate-level tests
----------------

The netlist of the whole small build runs in the simulator with the
PDK's cell models (regular threshold, typical corner, without timing) and
the project's model of the register-file macro, starting from unknown
register values.

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
     - Result
   * - ``make gate-test``
     - The top-level test ``main_e64_m1`` (``GATE_TEST`` picks another
       test of ``dv/tests/sph_tests_pkg.sv``) on the netlist, with the
       testbench of ``dv/tb``
     - Passes
   * - ``make gate-reset``
     - 16 cycles of reset from unknown state with every input low, then 8
       cycles in which every control output is checked for known values
       (the issue, vl, completion, error and interrupt outputs, the APB
       ``pready`` and ``pslverr``, and the valid and ready outputs of the
       AXI channels)
     - Passes, 96 checks with none unknown

The testbench top of the gate-level test (``dv/gate/sph_gate_tb.sv``) reads
only the first test package, because the others look into the RTL's
hierarchy, which the netlist does not keep.
