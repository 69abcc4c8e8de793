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
     - 233,280
     -
   * - Registers (flop bits)
     - 37,094
     -
   * - Macros
     - 152
     -
   * - Area
     - 105,375 um²
     -
   * - Of which macros
     - 73,613 um²
     -
   * - Worst slack, netlist timing
     - +23.7 ps
     - 0 ps
   * - Total negative slack, netlist timing
     - 0 ps
     - 0 ps
   * - Failing endpoints, netlist timing
     - 0
     - 0
   * - Worst slack, synthesis estimate of the layout
     - +18 ps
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
     - 16,772
     - 2,448
     - 24
     - 31,773.1
     - 23.7
   * - mbp_vseq
     - 6,464
     - 1,265
     - 0
     - 856.6
     - 317.2
   * - mbp_vlsu
     - 4,638
     - 1,515
     - 0
     - 706.2
     - 623.1
   * - mbp_calu
     - 63,112
     - 6,632
     - 0
     - 7,983.7
     - 330.1
   * - mbp_mem
     - 21,736
     - 1,112
     - 128
     - 46,871.1
     - 180.2
   * - mbp_xbar
     - 9,901
     - 1,638
     - 0
     - 1,384.3
     - 408.9
   * - mbp_dma
     - 21,402
     - 5,941
     - 0
     - 3,141.4
     - 395.2
   * - mbp_dma_host
     - 589
     - 169
     - 0
     - 85.8
     - 1,294.8
   * - mbp_dma_mbx
     - 1,057
     - 290
     - 0
     - 151.8
     - 1,420.9
   * - mbp_dfe
     - 67,022
     - 13,368
     - 0
     - 9,830.6
     - 176.3
   * - mbp_evt
     - 20,208
     - 2,703
     - 0
     - 2,549.9
     - 483.5
   * - mbp_regdec
     - 240
     - 7
     - 0
     - 27.7
     - 1,858.5
   * - mbp_glb
     - 40
     - 6
     - 0
     - 4.5
     - 1,755.1

A unit's slack is that of the worst path ending in it.

Failing Paths
=============

No path fails in the netlist timing of this run. The run before it, whose
RTL differed only in how the filter's delay-line shift was written, missed
by 34.4 ps in ``mbp_mem`` (an address generator's stride register to a
macro enable) and by 11.6 ps in ``mbp_ctl``. Neither unit had changed, so
the spread between runs described above covers both.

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
  that of ``mbp_ctl`` and ``mbp_mem`` has missed in other runs of the same
  RTL (section Failing Paths).
- Only the controller and the crossbar were run through layout. The ALU
  datapath (62,632 cells) is over 40,000 cells and has no parameter that
  reduces it.
- No routed netlist was checked against its RTL by equivalence, and the
  synthesized netlist was not simulated.
