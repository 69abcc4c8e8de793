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
     - 149,600
     -
   * - Registers (flop bits)
     - 22,613
     -
   * - Macros
     - 152
     -
   * - Area
     - 93,672 um²
     -
   * - Of which macros
     - 73,613 um²
     -
   * - Worst slack, netlist timing
     - +65.3 ps
     - 0 ps
   * - Total negative slack, netlist timing
     - 0 ps
     - 0 ps
   * - Failing endpoints, netlist timing
     - 0
     - 0
   * - Worst slack, synthesis estimate of the layout
     - +55 ps
     - 0 ps

Two slack figures are given. The netlist timing uses ideal clocks and wires
estimated from fan-out, with no buffering or sizing. The synthesis estimate
adds the buffering and repair that layout will do. Synthesis trades any
slack beyond its own estimate for area, so the netlist timing of one unit
moves from run to run when another unit changes. Six runs of the
controller RTL before the register-load change gave it between +6.8 ps and
-230.7 ps. The layout of a unit is the figure that counts for release.
The controller's figures after the changes of section Worst Paths are given
there.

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
     - 16,686
     - 2,456
     - 24
     - 31,776.1
     - 65.3
   * - mbp_vseq
     - 6,373
     - 1,265
     - 0
     - 851.3
     - 153.6
   * - mbp_vlsu
     - 4,631
     - 1,515
     - 0
     - 704.1
     - 636.0
   * - mbp_calu
     - 62,699
     - 6,632
     - 0
     - 7,929.2
     - 362.4
   * - mbp_mem
     - 21,803
     - 1,112
     - 128
     - 46,881.2
     - 90.7
   * - mbp_xbar
     - 9,113
     - 1,514
     - 0
     - 1,269.5
     - 151.2
   * - mbp_dma
     - 21,335
     - 5,941
     - 0
     - 3,136.0
     - 517.5
   * - mbp_dma_host
     - 588
     - 169
     - 0
     - 85.4
     - 1,348.0
   * - mbp_dma_mbx
     - 1,065
     - 290
     - 0
     - 152.8
     - 1,250.1
   * - mbp_evt
     - 4,967
     - 1,707
     - 0
     - 850.5
     - 688.7
   * - mbp_regdec
     - 229
     - 6
     - 0
     - 25.1
     - 1,905.9
   * - mbp_glb
     - 41
     - 6
     - 0
     - 4.6
     - 1,792.9

A unit's slack is that of the worst path ending in it.

Worst Paths
===========

The controller's worst path ran from the multiplier's carry-save registers
through the final add of the product to the writeback result
(``wb_result_q``). The final add was written as one 64-bit prefix adder.
Synthesis trades spare time for area, and it rebuilt that adder as a carry
chain of 56 to 59 levels, which missed the clock by 11.8 ps and 98.3 ps in
two runs of ``make synth``.

The final add is now a carry-select adder of four 16-bit blocks
(``mbp_ctl_mul.sv``). Each block adds its part of the two rows once with a
carry-in of 0 and once with a carry-in of 1, and the carry out of the block
below picks one of the two sums. Only the three block carries form a chain.
Even a ripple chain of 16 bits leaves most of the cycle, so the area trade
can no longer bring this path near the clock. The product still leaves the
memory stage in the same cycle, so the controller timing is unchanged.

The next path ran from DTCM load data, forwarded into a branch compare, to
the address pins of the ITCM macros, at +24.3 ps and +4.5 ps in two runs.
The jump decided in execute now picks the fetch address at the last
multiplexer level, one level after the trap of the memory stage, which held
that place before. The two never pick in the same cycle, because an
instruction does not leave execute while a trap is taken.

The table below gives the controller's figures from ``make synth`` after
both changes. The netlist timing of one RTL does not change between runs,
but it moves when other units change.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - mbp_ctl
   * - Cells
     - 16,932
   * - Registers (flop bits)
     - 2,457
   * - Area
     - 31,802.2 um²
   * - Worst slack, netlist timing
     - +166.9 ps
   * - Worst path
     - DTCM load data to ITCM macro address, 32 levels
   * - Worst slack at ``wb_result_q``
     - +1,647.3 ps
   * - Failing endpoints
     - 0

The worst path that starts in the controller ends in the code generator
(``mem_valid_q`` to ``prep_b_q`` of ``mbp_cgen``, +68.5 ps), so it counts
for that unit.

Layout Results
==============

The controller and the crossbar were each taken through the full flow by
``make pnr PNR_UNIT=mbp_ctl`` and ``make pnr PNR_UNIT=mbp_xbar``, the
crossbar after the first round of timing fixes and the controller after
the register-load change and the fixes of section Worst Paths. The table
below gives the results. Slacks are the worst over both corners, with the
corner in parentheses.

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
     - +30.2 ps (WC)
     - +78.6 ps (WC)
     - 0 ps
   * - Worst hold slack
     - +8.7 ps (BC)
     - +11.1 ps (WC)
     - 0 ps
   * - Maximum slew violations
     - 0
     - 0
     - 0

Every net of both units was routed with no DRC violation, and both units
meet setup and hold at both corners. The register-bus read data input of
the controller now reaches only the register file, so the full port budget
with which a unit run alone times it no longer limits the controller.

The controller's worst setup path in its own layout runs from port to port
(``alu_vq.faulted`` to ``mac_vq.push``), for which the port budget on both
sides leaves 543 ps. Its worst path from register to register runs from
DTCM load data to the ITCM address, with +146.9 ps (WC). Its worst hold
path runs from the host TCM write data input to an ITCM macro (+8.7 ps,
BC). Layout runs of the three versions of the controller RTL before the
changes of section Worst Paths gave between +41.9 ps and +120.2 ps of setup
slack and at least +31.5 ps of hold slack.

Hold repair is the last buffering step of global route, and in one
controller run its buffers on the ITCM address nets, which reach every
ITCM macro, broke the slew limit. The design is therefore repaired once
more after global route (``syn/global_route_post.tcl``).

The crossbar has some 5,600 pins. They fit the die only because pins are
allowed on every routing track (``PLACE_PINS_ARGS`` in ``syn/config.mk``).

Misses
======

The following items are not met or were not run.

- Only the controller and the crossbar were run through layout. The ALU
  datapath (62,632 cells) is over 40,000 cells and has no parameter that
  reduces it.
- No routed netlist was checked against its RTL by equivalence, and the
  synthesized netlist was not simulated.
