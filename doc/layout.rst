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
the whole small build (``make synth-small``) gives 1,850,223 cells, 372,997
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
     - 22,317
   * - ``sph_issue``
     - 31,565
   * - ``sph_ctu``
     - 39,706
   * - ``sph_isc``
     - 55,424
   * - ``sph_xlu``
     - 168,734
   * - ``sph_lane_group``
     - 346,759
   * - ``sph_lsq``
     - 811,898 and 105 register-file macros

The counts come from the synthesis step of ``make pnr-<unit>`` on this
release's RTL. Every unit, the largest included, is taken whole by
``make pnr``, because the small build has no smaller size of them. Four
units are still over 40,000 cells, so this does not meet the 40,000-cell
rule for them.

Running the flow
----------------

You run the whole flow with::

    make pnr

For each unit in ``PNR_UNITS``, ``make pnr-<unit>`` synthesizes the unit,
places and routes it, checks the flow's reports with
``syn/pnr/check_layout.py`` and proves the routed netlist equal to the RTL.
Every step runs even when an earlier one misses, and the target fails if
any step misses. ``make pnr`` goes on past a failing unit, then runs the
gate-level tests of ``make gate`` (below), and ends with one line per unit.
It fails if any unit or either gate-level test fails. Outputs go to ``build/pnr/<unit>/`` (``syn``, ``flow`` and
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

Only ``sph_lsq`` holds macros in the small build (105, most of them in the
drains' group buffers). Every pin of the macro lies on its left edge, 210
pins along 33.6 um, so macros packed side by side leave their pins no room
and global routing overflows there. The flow's macro hook
(``MACRO_PLACEMENT_TCL``, ``syn/pnr/macro_place.tcl``) therefore stacks the
macros in columns, in the order of their instance names so that the macros
of one RAM stay together. The columns stand in pairs back to back, the
right one mirrored, and the pairs are spread evenly over the core's width,
so each pin edge faces a wide channel of standard cells. The halo round
each macro (``MACRO_PLACE_HALO``) is 10 um, the platform's default, which
keeps cells out of the space in front of the pins.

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
from the unit's RTL in the same step as the synthesis, with the register-file macros compared at their pins
and the synthesis stages as hints. Only a proof of equivalence passes. The
proof lets registers be merged or moved, and takes any power-up state of
the RTL that serves. It does not check clock domain crossings, and the
block has only one clock.

Results
-------

The figures below were measured with ``make pnr-<unit>``, one unit at a
time. This release changed the RTL of ``sph_lane_group`` (through the RAM
wrapper) and ``sph_lsq`` only, so those two were laid out again on its
RTL. The other six were not laid out again, because their RTL is
unchanged. The last changes to the flow settings (the macro halo and the
macro phase) reach only units that hold macros, and ``sph_lsq`` is the
only one. Slacks are in ps. Every unit in the table is routed with no DRC
violation, has every port constrained and is proved equal to its RTL.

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
     - 621.5
     - 70.8
     - 1051.5
     - 17.8
     - Proved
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
     - 289.2
     - 44.1
     - 936.8
     - 12.6
     - Proved
   * - ``sph_lane_group``
     - 366.6
     - 56.5
     - 989.1
     - 7.1
     - Proved

``sph_lsq`` is not yet laid out. With the macro columns, the 10 um halo
and the macro pairs on one track phase, its global route has no overflow,
but the detailed router leaves 1,182 violations after its last round
(``make pnr-sph_lsq``). Most are via and end-of-line spacings on V4 and
M5 at the pin edges of the unmirrored macro columns (567 cut spacing, 347
end-of-line keep-out). The flow therefore stops before its final report,
and neither the sign-off timing nor the equivalence check runs. The setup
slack estimated after global routing is -32 ps at the slow corner, at the
write data of the read sorter's group RAM. Before the pairs shared one
phase, the same run left 12,574 violations, nearly all at the pins of two
of the seven pairs.

The modules of ``sph_lsq`` that held reads past the end of a vector or
that this release changed for timing (the read port, drain poster,
crossbar, intake, index reader, read sorter and drain) were each
synthesized alone with the layout's synthesis step and proved equal to
their RTL with the same equivalence job as ``make pnr``, run on the
synthesized netlist outside the make targets, because ``make pnr`` has no
target for a module below a unit. No read past the end of a vector is left
to stand in the way of the proof once the unit routes, and ``make elab``
fails on any new one.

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
