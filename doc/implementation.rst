==============================
Marbach-BBP Implementation
==============================

.. sectnum::

Flow
====

Marbach-BBP is implemented in ASAP7 at one clock of 368.64 MHz (2.713 ns).
The full default build is synthesized and timed at the slow corner (RVT,
SS libraries) by ``make synth``. Layout runs the stock OpenROAD-flow-scripts
flow from the synthesis netlist at the slow (WC) and fast (BC) corners,
started by ``make pnr``. The tools that run each step are listed in
``tools/README.rst``.

The full build has more than 40,000 cells, so it is laid out unit by unit.
Every unit is taken from the same layout settings (``syn/config.mk``) and
the same constraints (``syn/mbp_top.sdc``), with the unit as the top module
(``make pnr PNR_UNIT=mbp_ctl``). The ALU cluster (``mbp_calu``, some 51,000
cells) is itself over 40,000 cells, and its lane count is fixed in the
package, so it cannot yet be run at reduced size.

The SRAM macros are placed from their LEF and Liberty views in the platform
(``fakeram7_256x32``, ``fakeram7_2048x39``, ``fakeram_512x8``). Their
Liberty files use ns and the cell libraries ps, so synthesis reads the
macros last, because the first library sets the time unit.

Constraints
===========

The clock is ``clk`` on ``clk_i`` with a period of 2713 ps. All other ports
are timed against a virtual clock ``clk_port`` of the same period. It stands
for the integrator's registers, which are assumed to sit on a clock tree
like the block's own. After clock tree synthesis the layout flow gives it
the latency of the built tree, so the insertion delay does not show as a
hold miss at every input.

The integrator keeps 40% of the period on each side of the block, which
leaves 1628 ps to the block from an input to its first register and from
the last register to an output. The port budget is given in the table
below.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Value
     - Setting
     - Meaning
   * - Input delay, maximum
     - 1085.2 ps
     - Integrator's clock-to-output, logic and wire
   * - Input delay, minimum
     - 50 ps
     - Fastest clock-to-output and wire of a register next to the port
   * - Output delay, maximum
     - 1085.2 ps
     - Integrator's wire, logic and setup
   * - Output delay, minimum
     - -20 ps
     - Hold time of a register next to the port (20 ps)
   * - Input driver
     - BUFx2_ASAP7_75t_R
     - Every input but ``clk_i``
   * - Output load
     - 4.0 fF
     - Every output

One timing exception is used. ``rst_ni`` is cut by a false path in
``syn/mbp_top.sdc`` because its net reaches every control register of the
block with no buffer tree until placement builds one. Its timing before
then would be that of an unbuffered net of some 20,000 loads. The layout
flow removes the cut at the end of floorplanning
(``syn/floorplan_post.tcl``), so ``rst_ni`` is timed like every other input
from placement on. No multicycle path and no other false path is given.

Synthesis Results
=================

The results below were measured by ``make synth`` on the default build as
listed in ``rtl/mbp.f``. The MAC cluster and the code generator are not
yet in that list, so the figures cover the controller, the ALU cluster, the
memory, the crossbar, the DMA, the host slave, the front end, the trigger
unit and the top level. Area counts cells and macros.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Value
     - Target
   * - Cells, macros included
     - 235,061
     -
   * - Registers (flop bits)
     - 37,095
     -
   * - Macros
     - 152
     -
   * - Area
     - 105,432 um²
     -
   * - Of which macros
     - 73,613 um²
     -
   * - Worst slack, netlist timing
     - +26.4 ps
     - 0 ps
   * - Total negative slack, netlist timing
     - 0 ps
     - 0 ps
   * - Failing endpoints, netlist timing
     - 0
     - 0
   * - Worst slack, synthesis estimate of the layout
     - +9 ps
     - 0 ps

Two slack figures are given. The netlist timing uses ideal clocks and wires
estimated from fan-out, with no buffering or sizing. The synthesis estimate
adds the buffering and repair that layout will do. Synthesis trades any
slack beyond its own estimate for area, so the netlist timing of one unit
moves from run to run when another unit changes. Six runs with identical
controller RTL gave the controller between +6.8 ps and -230.7 ps. The
layout of a unit is the figure that counts for release.

The units are kept as modules of their own in synthesis, so that each can
be counted. The table below gives their figures from the same run.

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 10 18 22

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area (um²)
     - Worst slack (ps)
   * - mbp_ctl
     - 16,714
     - 2,448
     - 24
     - 31,778.0
     - 26.4
   * - mbp_vseq
     - 6,512
     - 1,265
     - 0
     - 856.7
     - 285.9
   * - mbp_vlsu
     - 4,635
     - 1,515
     - 0
     - 705.2
     - 656.6
   * - mbp_calu
     - 62,788
     - 6,632
     - 0
     - 7,927.3
     - 325.6
   * - mbp_mem
     - 21,885
     - 1,112
     - 128
     - 46,878.9
     - 282.3
   * - mbp_xbar
     - 10,015
     - 1,638
     - 0
     - 1,388.7
     - 375.6
   * - mbp_dma
     - 21,403
     - 5,941
     - 0
     - 3,143.1
     - 408.8
   * - mbp_dma_host
     - 588
     - 169
     - 0
     - 85.6
     - 1,310.9
   * - mbp_dma_mbx
     - 1,080
     - 290
     - 0
     - 154.2
     - 1,523.6
   * - mbp_dfe
     - 67,972
     - 13,368
     - 0
     - 9,875.0
     - 182.7
   * - mbp_evt
     - 21,091
     - 2,704
     - 0
     - 2,599.2
     - 780.3
   * - mbp_regdec
     - 245
     - 7
     - 0
     - 28.2
     - 1,892.3
   * - mbp_glb
     - 40
     - 6
     - 0
     - 4.6
     - 1,753.2

A unit's slack is that of the worst path ending in it.

Failing Paths
=============

No path fails in the netlist timing of this run. Earlier runs on this
branch with the front end built missed by up to 60.3 ps in ``mbp_ctl``
(paths from the memory-stage valid bit, which decides a trap and its
redirect) and by 34.4 ps in ``mbp_mem`` (an address generator's stride
register to a macro enable), on RTL of those units identical to this run.
The spread between runs described above covers both. The front end has met
in every run since its filter was pipelined, with between +35.7 ps and
+269.5 ps.

Layout Results
==============

The controller and the crossbar were each taken through the full flow by
``make pnr PNR_UNIT=mbp_ctl`` and ``make pnr PNR_UNIT=mbp_xbar``, after the
first round of timing fixes. The table below gives the results. Slacks are
the worst over both corners, with the corner in parentheses.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - mbp_ctl
     - mbp_xbar
     - Target
   * - Router DRC violations
     - 0
     - 0
     - 0
   * - Antenna violations
     - 0
     - 0
     - 0
   * - Worst setup slack
     - -91.4 ps (WC)
     - +78.6 ps (WC)
     - 0 ps
   * - Worst hold slack
     - +22.2 ps (BC)
     - +11.1 ps (WC)
     - 0 ps
   * - Maximum slew violations
     - 0
     - 0
     - 0

Every net of both units was routed with no DRC violation, and hold is met
at both corners. The crossbar meets setup. The controller misses setup by
91.4 ps at the slow corner, and every register-to-register path of it meets
(+46.5 ps). Both failing controller paths start at the register-bus read
data input, which a unit run alone times with the full port budget of the
block, more strictly than inside the block.

The crossbar has some 5,600 pins. They fit the die only because pins are
allowed on every routing track (``PLACE_PINS_ARGS`` in ``syn/config.mk``).

Misses
======

The following items are not met or were not run.

- Setup at 2.713 ns fails after layout in ``mbp_ctl`` (section Layout
  Results). The netlist timing of the last run meets in every unit, and
  that of ``mbp_ctl`` has missed in other runs of the same RTL (section
  Failing Paths).
- Only the controller and the crossbar were run through layout. The ALU
  datapath (62,632 cells) is over 40,000 cells and has no parameter that
  reduces it.
- No routed netlist was checked against its RTL by equivalence, and the
  synthesized netlist was not simulated.
