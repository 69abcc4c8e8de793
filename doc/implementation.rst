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
listed in ``rtl/mbp.f``. The MAC cluster, the front end and the code
generator are not yet in that list, so the figures cover the controller,
the ALU cluster, the memory, the crossbar, the DMA, the trigger unit and the
top level. Area counts cells and macros.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Value
     - Target
   * - Cells, macros included
     - 132,029
     -
   * - Registers (flop bits)
     - 22,054
     -
   * - Macros
     - 152
     -
   * - Area
     - 91,914 um²
     -
   * - Of which macros
     - 73,613 um²
     -
   * - Worst slack, netlist timing
     - -395.0 ps
     - 0 ps
   * - Total negative slack, netlist timing
     - -333,618 ps
     - 0 ps
   * - Failing endpoints, netlist timing
     - 4,654
     - 0
   * - Worst slack, synthesis estimate of the layout
     - +44 ps
     - 0 ps

Two slack figures are given. The netlist timing uses ideal clocks and wires
estimated from fan-out, with no buffering or sizing, so a net of high
fan-out counts at full delay. The synthesis estimate adds the buffering and
repair that layout will do. The layout of a unit is the figure that counts
for release, and the netlist timing is the one from which failing paths are
taken below.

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
     - 14,874
     - 2,432
     - 24
     - 31,611.1
     - -395.0
   * - mbp_vseq
     - 5,818
     - 1,127
     - 0
     - 770.6
     - 120.1
   * - mbp_vlsu
     - 4,620
     - 1,513
     - 0
     - 703.0
     - 541.4
   * - mbp_calu
     - 51,170
     - 6,489
     - 0
     - 7,050.2
     - -302.0
   * - mbp_mem
     - 17,527
     - 920
     - 128
     - 46,238.1
     - -126.3
   * - mbp_xbar
     - 9,058
     - 1,454
     - 0
     - 1,254.0
     - 466.3
   * - mbp_dma
     - 21,433
     - 5,941
     - 0
     - 3,142.9
     - 248.4
   * - mbp_dma_host
     - 583
     - 169
     - 0
     - 85.0
     - 1,272.0
   * - mbp_dma_mbx
     - 1,058
     - 290
     - 0
     - 152.1
     - 1,317.4
   * - mbp_evt
     - 5,543
     - 1,707
     - 0
     - 868.3
     - 1,037.2
   * - mbp_regdec
     - 218
     - 6
     - 0
     - 26.2
     - 2,057.5
   * - mbp_glb
     - 39
     - 6
     - 0
     - 4.6
     - 1,861.0
   * - Top-level glue
     - 88
     - 0
     - 0
     - 8.1
     - 1,403.3

A unit's slack is that of the worst path ending in it. Each path in the
controller's row below starts in the register decoder or the controller
and ends in the controller.

Failing Paths
=============

The ten worst paths of the netlist timing are listed below, one for each
group of registers, so that one wide bus does not fill the list. Levels
count the cells on the path, buffers included. Each is to be fixed in the
RTL of its unit.

.. list-table::
   :header-rows: 1
   :widths: 7 6 10 27 50

   * - Slack (ps)
     - Levels
     - Unit
     - Start and end register
     - Cause in the RTL
   * - -395.0
     - 47
     - mbp_ctl
     - ``u_regdec/read_q`` to ``u_ctl/mem_result_q``
     - A register-bus load selects its page data under ``read_q`` in the
       write-back cycle. That data passes the load alignment in
       ``mbp_ctl_lsu`` and is forwarded from write-back (``wb_data``) into
       the ALU and the result select of the same cycle.
   * - -302.0
     - 44
     - mbp_calu
     - ``dump_step_q`` to ``acc_im_q``
     - ``dump_clear`` is decoded from ``dump_step_q`` and clears the
       accumulator base ahead of the accumulator add. The decode drives all
       eight lanes and eight accumulators, and the saturation check follows
       the add in the same cycle.
   * - -266.5
     - 46
     - mbp_calu
     - ``dump_step_q`` to ``acc_ovf_o``
     - The same clear, add and saturation chain, ending in the overflow
       flags that OR the results of all lanes.
   * - -259.5
     - 56
     - mbp_ctl
     - ``u_regdec/read_q`` to ``u_mul.low_low_q``
     - The same forwarded register-bus load data reaches the operands of
       the 17x17 partial products in ``mbp_ctl_mul`` in the same cycle.
   * - -237.9
     - 48
     - mbp_ctl
     - ``u_csr.minstret_q`` to ``u_csr.minstret_q``
     - A write to ``minstret`` adds the pending retire (``minstret_seen``)
       and then subtracts 1, two 64-bit carry chains in series.
   * - -235.8
     - 51
     - mbp_ctl
     - ``u_regdec/read_q`` to ``u_mul.high_low_q``
     - As the path to ``low_low_q``, into another partial product.
   * - -232.0
     - 45
     - mbp_calu
     - ``dump_step_q`` to ``acc_re_q``
     - As the path to ``acc_im_q``, for the real part.
   * - -195.8
     - 48
     - mbp_ctl
     - ``u_tcm...u_dtcm...sel_q`` to ``u_mul.low_high_q``
     - DTCM read data is selected among the macro tiles by ``sel_q``,
       aligned and forwarded from write-back into the multiplier operands
       in the same cycle.
   * - -177.5
     - 53
     - mbp_ctl
     - ``mem_valid_q`` to ``u_fetch.ahead_q``
     - A redirect or flush (``restore``) loads ``ahead_q`` from
       ``count_next``, which holds a 32-bit increment and decrement of
       ``count_q`` behind the flush decision.
   * - -168.2
     - 46
     - mbp_ctl
     - ``u_tcm...u_dtcm...sel_q`` to ``u_mul.high_high_q``
     - As the DTCM path to ``low_high_q``.

The worst path into the memory (-126.3 ps) runs from the crossbar's
``in_bank_q`` through the port-to-bank address select to the address pins
of the bank macros, which must meet the macros' own setup time.

Layout Results
==============

The controller and the crossbar were each taken through the full flow by
``make pnr PNR_UNIT=mbp_ctl`` and ``make pnr PNR_UNIT=mbp_xbar``. The table
below gives the results. Slacks are the worst over both corners, with the
corner in parentheses.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - mbp_ctl
     - mbp_xbar
     - Target
   * - Standard cells after layout
     - 33,184
     - 41,451
     -
   * - Macros
     - 24
     - 0
     -
   * - Core area
     - 79,990 um²
     - 8,250 um²
     -
   * - Router DRC violations
     - 0
     - 0
     - 0
   * - Antenna violations
     - 0
     - 0
     - 0
   * - Worst setup slack
     - -172.3 ps (WC)
     - +11.9 ps (WC)
     - 0 ps
   * - Worst hold slack
     - +24.7 ps (BC)
     - +13.3 ps (WC)
     - 0 ps
   * - Maximum slew violations
     - 4
     - 0
     - 0

Every net of both units was routed with no DRC violation, and hold is met
at both corners. The crossbar meets setup. The controller misses setup by
172 ps at the slow corner. Its worst path starts at the register-bus read
data input (``regbus.rdata``) and runs through the load forward into the
multiplier, the same cause as in the synthesis results. Run alone, a unit
gets the full port budget at its own ports, so paths that start at a
register of another unit are timed more strictly than in the block.

The crossbar has some 5,600 pins. They fit the die only because pins are
allowed on every routing track (``PLACE_PINS_ARGS`` in ``syn/config.mk``).

Misses
======

The following items are not met or were not run.

- Setup at 2.713 ns fails in synthesis in ``mbp_ctl``, ``mbp_calu`` and
  ``mbp_mem``, and after layout in ``mbp_ctl`` (section Failing Paths).
- The controller layout has 4 maximum slew violations.
- Only the controller and the crossbar were run through layout. The ALU
  cluster (51,170 cells) is over 40,000 cells and has no parameter that
  reduces it. The memory, the sequencer, the load and store unit, the DMA
  and the trigger unit were not run.
- Equivalence of the routed netlists with the RTL was not checked.
- The synthesized netlist was not simulated.
- The MAC cluster, the front end and the code generator are not yet in
  ``rtl/mbp.f`` and are not in these figures.
