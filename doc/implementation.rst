==============================
Marbach-BBP Implementation
==============================

.. sectnum::

Flow
====

Marbach-BBP is implemented in ASAP7 at one clock of 368.64 MHz (2712.67 ps).
The full default build is synthesized and timed at the slow corner (RVT,
SS libraries) by ``make synth``. Layout runs the stock OpenROAD-flow-scripts
flow from the synthesis netlist at the slow (WC) and fast (BC) corners,
started by ``make pnr``. The tools that run each step are listed in
``tools/README.rst``.

The full build has more than 40,000 cells, so it is signed off unit by
unit. Each of the 13 units that ``mbp_top`` instantiates is laid out alone
at full size, with the unit as the top module (``make pnr
PNR_UNIT=mbp_ctl``), and the whole default build is also laid out as one
block (``make pnr PNR_UNIT=mbp_top``). Every layout is taken from the same
layout settings (``syn/config.mk``) and the same constraints
(``syn/mbp_top.sdc``). The clusters are laid out through their wrappers
(``mbp_alu_cluster`` and ``mbp_mac_cluster``), so both versions of the
sequencer and of the load and store unit are laid out.

The routed netlist of each unit is proved equal to the RTL of that unit by
the equivalence checker (``make lec PNR_UNIT=mbp_ctl``), which compares the
SRAM macros at their pins. Only a proof passes, and a run that ends without
an answer fails.

The SRAM macros are placed from their LEF and Liberty views in the platform
(``fakeram7_256x32``, ``fakeram7_2048x39``, ``fakeram_512x8``). Their
Liberty files use ns and the cell libraries ps, so synthesis reads the
macros last, because the first library sets the time unit.

Constraints
===========

The clock is ``clk`` on ``clk_i`` with a period of 2712.67 ps, the period
of 368.64 MHz rounded down. The constraints apply no clock uncertainty,
jitter or derate, so every slack in this document is taken against the
ideal period. All other ports
are timed against a virtual clock ``clk_port`` of the same period. It stands
for the integrator's registers, which are assumed to sit on a clock tree
like the block's own. From clock tree synthesis on, the layout flow gives it
the latency of the built tree, so the insertion delay does not show as a
hold miss at every input. The virtual clock has one early and one late
latency for both corners, taken from the arrivals of the tree at the
registers over both corners. A path from or to a port therefore also bears
the spread between the fast and the slow tree, some 190 ps in the
controller (147 ps early and 337 ps late after clock tree synthesis). This
is pessimistic, most of all for paths from port to port.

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
     - 1085.1 ps
     - Integrator's clock-to-output, logic and wire
   * - Input delay, minimum
     - 50 ps
     - Fastest clock-to-output and wire of a register next to the port
   * - Output delay, maximum
     - 1085.1 ps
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

Two timing exceptions are used. ``rst_ni`` is cut by a false path in
``syn/mbp_top.sdc`` because its net reaches every control register of the
block with no buffer tree until placement builds one. Its timing before
then would be that of an unbuffered net of some 20,000 loads. The layout
flow removes the cut at the end of floorplanning
(``syn/floorplan_post.tcl``), so ``rst_ni`` is timed like every other input
from placement on.

Paths from an input to an output are timed on a second virtual clock,
``clk_feed``, with the same port budget and no latency, and the paths from
``clk_port`` to ``clk_port`` and between ``clk_feed`` and the other two
clocks are false paths. Such a path starts and ends at the integrator's
registers on one tree, so the spread of the block's own tree between its
early and late arrival does not bear on it. Timed on ``clk_port``, the
combinational path from ``rst_ni`` to the antenna ``tready`` outputs failed
hold by 34.7 ps in the first layout of the whole block, at the fast
corner, although its delay stayed within the budget, and the hold buffers
it needed broke its setup at the slow corner. A path from port to port
keeps 542.5 ps for setup (the period less both maximum port delays) and must be
longer than -30 ps for hold. No multicycle path and no other false path is
given.

Synthesis Results
=================

The figures below were measured by ``make synth`` (default build) and
``make synth SYNTH_BUILD=min`` (the build with the front end, the code
generator and the butterfly removed) on commit ``e33cf69``, whose RTL and
constraints are those of release 1.0. Area counts cells and macros. The
table below gives the whole design.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Default build
     - Minimal build
     - Target
   * - Cells, macros included
     - 328,579
     - 186,425
     -
   * - Registers (flop bits)
     - 47,591
     - 28,673
     -
   * - Macros
     - 152
     - 152
     -
   * - Area
     - 117,627.6 um²
     - 98,789.4 um²
     -
   * - Of which macros
     - 73,612.8 um²
     - 73,612.8 um²
     -
   * - Worst slack, netlist timing
     - +60.0 ps
     - +129.6 ps
     - 0 ps
   * - Total negative slack, netlist timing
     - 0.0 ps
     - 0.0 ps
     - 0 ps
   * - Failing endpoints, netlist timing
     - 0
     - 0
     - 0
   * - Worst slack, synthesis estimate of the layout
     - +81.0 ps
     - +50.0 ps
     - 0 ps

Two slack figures are given. The netlist timing uses ideal clocks and wires
estimated from fan-out, with no buffering or sizing. The synthesis estimate
adds the buffering and repair that layout will do. Synthesis trades any
slack beyond its own estimate for area, so the netlist timing of one unit
moves from run to run when another unit changes. The layouts of section
Layout Results are the figures that count for the release.

The units are kept as modules of their own in synthesis, so that each can
be counted. The table below gives their figures from the same two runs. A
unit's slack is that of the worst path ending in it.

.. list-table::
   :header-rows: 1
   :widths: 20 12 12 14 12 8 12 10

   * - Unit
     - Cells
     - Registers
     - Area (um²)
     - Slack (ps)
     - Failing
     - Slack, minimal build (ps)
     - Failing, minimal build
   * - mbp_ctl
     - 17,084
     - 2,460
     - 31,814.1
     - +60.0
     - 0
     - +159.4
     - 0
   * - mbp_vseq (ALU)
     - 6,264
     - 1,271
     - 841.1
     - +291.7
     - 0
     - +162.2
     - 0
   * - mbp_vlsu (ALU)
     - 6,121
     - 1,807
     - 910.2
     - +415.8
     - 0
     - +704.0
     - 0
   * - mbp_calu
     - 63,310
     - 6,632
     - 7,979.9
     - +367.4
     - 0
     - +342.6
     - 0
   * - mbp_mac_cluster
     - 38
     - 0
     - 3.9
     - none
     - 0
     - none
     - 0
   * - mbp_vseq (MAC)
     - 5,711
     - 1,209
     - 770.5
     - +291.6
     - 0
     - +139.6
     - 0
   * - mbp_vlsu (MAC)
     - 4,135
     - 1,258
     - 615.4
     - +383.3
     - 0
     - +575.5
     - 0
   * - mbp_cmac
     - 26,565
     - 3,098
     - 3,627.8
     - +154.8
     - 0
     - +129.6
     - 0
   * - mbp_mem
     - 20,162
     - 1,104
     - 46,570.3
     - +279.8
     - 0
     - +238.0
     - 0
   * - mbp_xbar
     - 14,377
     - 2,433
     - 2,057.2
     - +522.4
     - 0
     - +629.3
     - 0
   * - mbp_dma
     - 21,461
     - 5,941
     - 3,158.9
     - +451.5
     - 0
     - +467.7
     - 0
   * - mbp_dma_host
     - 585
     - 169
     - 85.6
     - +1155.0
     - 0
     - +1187.0
     - 0
   * - mbp_dma_mbx
     - 1,067
     - 288
     - 152.3
     - +1441.6
     - 0
     - +1398.6
     - 0
   * - mbp_dfe
     - 67,090
     - 13,368
     - 9,816.0
     - +153.5
     - 0
     - absent
     - -
   * - mbp_evt
     - 21,105
     - 2,704
     - 2,588.2
     - +569.8
     - 0
     - +551.2
     - 0
   * - mbp_regdec
     - 286
     - 9
     - 32.9
     - +1831.6
     - 0
     - +1764.1
     - 0
   * - mbp_glb
     - 61
     - 7
     - 6.5
     - +1687.7
     - 0
     - +1645.2
     - 0
   * - mbp_cgen
     - 53,047
     - 3,833
     - 6,587.7
     - +257.5
     - 0
     - absent
     - -
   * - mbp_top
     - 110
     - 0
     - 9.2
     - +1344.5
     - 0
     - +1424.0
     - 0

Every unit meets 2.713 ns in both runs. The smallest margins are those of
the controller in the default build (+60.0 ps, from the register-bus
request to ``mtval`` through the trap of the memory stage) and of the MAC
datapath in the minimal build (+129.6 ps, from the load path's B operand
into a lane's partial product).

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

The controller's worst paths then ended at the loop counts (``count_q`` of
``mbp_ctl_fetch.sv``), ``minstret`` and ``mtval``, at -49.0 ps in the
minimal build. Two late decisions reached them through their select logic.
The trap of the memory stage follows the register bus error, which returns
through the register decoder and the decode of the target unit, and it ran
through the CSR write enable, the loop step and the restore select of each
count. The CSR access also waited for the address and length checks of
execute, which take forwarded DTCM load data through the address adder.

Both decisions are now kept off that logic. The CSR write enable and the
loop step are built without the trap, and the trap picks the loop counts,
``minstret`` and ``mcycle`` at the last multiplexer level, where it holds
or restores the value. The CSR access waits only for a fetch fault,
because the decoder clears ``is_csr`` of an illegal instruction and no
other trap of execute can reach a CSR instruction. The visible timing is
unchanged.

The table below gives the controller's worst slack from ``make synth`` and
``make synth SYNTH_BUILD=min`` on commit ``28ec891``, before the change,
and on commit ``e347768``, after it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Build
     - Before
     - After
   * - Default
     - +150.4 ps
     - +200.6 ps
   * - Minimal
     - -49.0 ps
     - +288.4 ps

After the change the worst controller path of the default build runs from
DTCM load data into the multiplier's partial products (``sum_q`` of
``mbp_ctl_mul.sv``, 40 levels), and that of the minimal build from the
decode stage to the branch target register (``ex_target_q``). The loop
counts are left with +249.3 ps and +525.8 ps.

The worst paths of the memory end at the macro address and enable pins
in the cycle in which a step enters its bank. They started at the core
reset register of the global page, whose net reaches most of the design
and selected the bank grants, and at the stride register of an address
generator, whose sign picked each element's wrap after a three-operand
sum. Three changes take both registers off these paths. The cycle in which
a step enters its bank is unchanged.

- The crossbar registers the grant of each bank when the step is presented,
  with the core reset that the next cycle will have, which the global page
  gives (``core_rst_next_o``).
- A copy of the grant registers, marked to be kept, drives only the
  descriptor multiplexer, so that the descriptor reaches the address
  generator without the fanout of the write data and request selects.
- An address generator registers four strides, the bound past which four
  strides cross the buffer edge and four strides less one turn when a
  stream opens. An element of a continued step then takes one compare and
  two sums in parallel, and its lane bits come straight from the window.

The table below gives the worst slack of the memory and the crossbar from
``make synth`` and ``make synth SYNTH_BUILD=min`` on the RTL of commit
``2b37e6c``, before the changes, and of commit ``d2a4989``, after them.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Unit
     - Default build, before
     - Default build, after
     - Minimal build, before
     - Minimal build, after
   * - mbp_mem
     - +163.5 ps
     - +380.5 ps
     - -40.1 ps
     - +144.2 ps
   * - mbp_xbar
     - +216.9 ps
     - +533.3 ps
     - +46.5 ps
     - +555.3 ps

In both builds the worst memory path now runs from the descriptor grant
copy through the wrap compare of an opening step to a macro enable (34
levels in the minimal build).

The worst path of the code generator ran from the controller's register
bus request through the decoder's master select and the context select of
a jump write into the prepared jump (``prep_b_q``, 20 levels). Its last
levels were the shift that puts bit d-1 of the jump polynomial at the top.
The write cycle now keeps the masked polynomial with its shift, and the
plan cycle aligns it ahead of the series product and still leaves 814.5 ps
spare (``plan_b_q``). The jump lands in the same cycle as before, so the
register timing is unchanged.

The table below gives the code generator's figures from ``make synth`` on
the RTL of commit ``28ec891``, before the change, and of commit
``2b12a0a``, after it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Before
     - After
   * - Worst slack of ``mbp_cgen``
     - -22.8 ps
     - +217.9 ps
   * - Worst slack at ``prep_b_q``
     - -22.8 ps
     - +770.3 ps
   * - Worst slack at ``prep_a_q``
     - +9.2 ps
     - +474.6 ps
   * - Area
     - 6,600.6 um²
     - 6,585.8 um²

The worst path of the code generator is now the landing of a jump, from
the state of one context to that of another (23 levels).

Layout Results
==============

Every layout below was run by ``make pnr PNR_UNIT=<unit> PNR_CORES=<n>``
and its routed netlist checked by ``make lec PNR_UNIT=<unit>``, on commit
``5ea2c08``, whose RTL, constraints and layout settings are those of release
1.0. ``mbp_top`` is the whole default build, laid out as one block with its
152 SRAM macros. The other rows are the 13 units that ``mbp_top``
instantiates, each laid out alone from the same settings and constraints
with its default parameters. The clusters are laid out as
``mbp_alu_cluster`` and ``mbp_mac_cluster``, so both versions of
``mbp_vseq`` and ``mbp_vlsu`` lie inside a layout. Every module of
``rtl/`` other than ``mbp_top`` itself lies inside a unit layout that
passes every check and is proved equal to its RTL. No unit was run at a
reduced size.

Instances are those of the routed layout, buffers, tap and fill cells
included. Slacks are the worst after detailed route over both corners, the
setup slack at the slow corner (WC) and the hold slack at the fast corner
(BC). The table below gives the results.

.. list-table::
   :header-rows: 1
   :widths: 18 11 7 11 11 9 10 10 13

   * - Layout
     - Instances
     - Macros
     - Setup slack (ps)
     - Hold slack (ps)
     - Router DRC violations
     - Unrouted nets
     - Slew, cap, fan-out violations
     - Equivalence
   * - ``mbp_top``
     - 388,800
     - 152
     - +31.8
     - +23.3
     - 0
     - 0
     - 136
     - not run
   * - ``mbp_ctl``
     - 26,163
     - 24
     - +83.7
     - +18.9
     - 0
     - 0
     - 0
     - pass (exit 0)
   * - ``mbp_alu_cluster``
     - 76,942
     - 0
     - +281.1
     - +14.7
     - 0
     - 0
     - 0
     - pass (exit 0)
   * - ``mbp_mac_cluster``
     - 39,959
     - 0
     - +291.9
     - +16.9
     - 0
     - 0
     - 0
     - pass (exit 0)
   * - ``mbp_mem``
     - 44,985
     - 128
     - +106.1
     - +20.9
     - 0
     - 0
     - 0
     - pass (exit 0)
   * - ``mbp_xbar``
     - 39,818
     - 0
     - +71.2
     - +8.0
     - 0
     - 0
     - 0
     - pass (exit 0)
   * - ``mbp_dma``
     - 26,800
     - 0
     - +25.3
     - +11.4
     - 0
     - 0
     - 0
     - pass (exit 0)
   * - ``mbp_dma_host``
     - 1,029
     - 0
     - +449.2
     - +2.0
     - 0
     - 0
     - 0
     - pass (exit 0)
   * - ``mbp_dma_mbx``
     - 1,323
     - 0
     - +278.7
     - +4.7
     - 0
     - 0
     - 0
     - pass (exit 0)
   * - ``mbp_dfe``
     - 76,993
     - 0
     - +181.9
     - +17.5
     - 0
     - 0
     - 0
     - pass (exit 0)
   * - ``mbp_evt``
     - 20,710
     - 0
     - +194.5
     - +12.9
     - 0
     - 0
     - 0
     - pass (exit 0)
   * - ``mbp_cgen``
     - 58,915
     - 0
     - +207.4
     - +26.9
     - 0
     - 0
     - 0
     - pass (exit 0)
   * - ``mbp_regdec``
     - 855
     - 0
     - +86.5
     - +69.6
     - 0
     - 0
     - 0
     - pass (exit 0)
   * - ``mbp_glb``
     - 141
     - 0
     - +212.5
     - +26.2
     - 0
     - 0
     - 0
     - pass (exit 0)

Every unit layout has each net of two or more pins routed, no router DRC
or antenna violation, no slew, capacitance or fan-out violation, and
positive setup and hold slack at both corners. The check of ``make pnr``
reads the routed nets from ``6_final.def``. The equivalence check of each
unit ended with exit status 0. It proves that every power-up state of the
netlist acts as some power-up state of the RTL, with registers free to be
merged or moved, and it compares the SRAM macros at their pins.

The whole block meets setup and hold at both corners and is routed with no
DRC violation, but 136 pins remain over the slew or capacitance limit after
detailed route, all of them slew, the worst at 449 ps against a limit of
320 ps. Its routed netlist was given to the equivalence check, which had not
decided when this chapter was written. Section Misses gives both.

The whole block was laid out twice. The first run, with the port clock on
every port path, failed hold by 34.7 ps on ``rst_ni`` to the antenna
``tready`` outputs and left 203 pins over the slew limit. The constraint
change of section Constraints removed the hold miss, and slew and
capacitance are now repaired with a margin of 30% and 20%
(``SLEW_MARGIN`` and ``CAP_MARGIN`` in ``syn/config.mk``), which brought the
violations down to 136. The units were laid out again with the same
settings, and the table gives those runs.

Hold repair is the last buffering step of global route, and in one earlier
controller run its buffers on the ITCM address nets, which reach every ITCM
macro, broke the slew limit. The design is therefore repaired once more
after global route (``syn/global_route_post.tcl``).

The crossbar has some 5,600 pins. They fit the die only because pins are
allowed on every routing track (``PLACE_PINS_ARGS`` in ``syn/config.mk``).

Gate-Level Simulation
=====================

``make gls`` runs one top-level test on the synthesis netlist of the
default build in place of the RTL. It takes the netlist that ``make synth``
writes and runs synthesis first where that netlist is missing or older
than a source of the default build, the constraints or the synthesis
script. The SRAM macros stay black boxes in the netlist and are filled by
the testbench's own macro models (``dv/macro/``). The standard cells run on
the kit's Verilog models without their timing, so the run has zero delays
and no timing checks, and timing is left to the timing reports. No
register or memory is started random, so every cell flop and every macro
word starts unknown.

The test is ``top_alu_stride``. Its program claims two banks for the DMA,
loads 1,152 rows from system memory, runs one correlation on the ALU
cluster (512 elements, 1,024 results into a stride-4 stream), checks the
crossbar's read and write counters by register reads and saves the 1,024
result rows. It is listed again in ``dv/tests/gls_list.txt`` with the
gate-level file list ``dv/tb/mbp_gls_tb.f``, which defines ``MBP_GLS``.
The testbench then instantiates ``mbp_top`` without parameters and takes
the core reset, the DMA's BUSY and its page writes from the units' ports in
the netlist instead of internal RTL names. The controller cycle count, on
which the antenna schedules depend, is bound to the ports of the netlist's
``mbp_ctl``. The table below compares the checks of the two runs.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Check
     - RTL run
     - Gate-level run
   * - Register checks of the program (mailbox pass code)
     - yes
     - yes
   * - System memory against the reference model
     - yes
     - yes
   * - Handshake, reset and DMA abort checkers at the ports
     - yes
     - yes
   * - Commit and retire logs against the reference model
     - yes
     - no
   * - Assertions and cover points bound into the units
     - yes
     - no
   * - Known outputs after reset
     - no
     - yes

The known-output check judges the outputs of ``mbp_top`` at every falling
clock edge from the first cycle after the hard reset is released to the end
of the test. An output is unknown where any bit is X or Z. A payload may be
unknown only while its valid is a known 0. A run that checks no cycle out
of reset fails. The rule for each output is given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Outputs
     - Known
   * - ``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_bvalid_o``,
       ``s_axil_arready_o``, ``s_axil_rvalid_o``
     - in every cycle
   * - ``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_bready_o``,
       ``m_axi_arvalid_o``, ``m_axi_rready_o``
     - in every cycle
   * - ``s_axis_ant0_tready_o``, ``s_axis_ant1_tready_o``, ``irq_o``
     - in every cycle
   * - ``s_axil_bresp_o``
     - where ``s_axil_bvalid_o`` is not 0
   * - ``s_axil_rdata_o``, ``s_axil_rresp_o``
     - where ``s_axil_rvalid_o`` is not 0
   * - ``m_axi_awid_o``, ``m_axi_awaddr_o``, ``m_axi_awlen_o``,
       ``m_axi_awsize_o``, ``m_axi_awburst_o``, ``m_axi_awcache_o``,
       ``m_axi_awprot_o``
     - where ``m_axi_awvalid_o`` is not 0
   * - ``m_axi_wdata_o``, ``m_axi_wstrb_o``, ``m_axi_wlast_o``
     - where ``m_axi_wvalid_o`` is not 0
   * - ``m_axi_arid_o``, ``m_axi_araddr_o``, ``m_axi_arlen_o``,
       ``m_axi_arsize_o``, ``m_axi_arburst_o``, ``m_axi_arcache_o``,
       ``m_axi_arprot_o``
     - where ``m_axi_arvalid_o`` is not 0

The results below were measured by ``make gls`` on the RTL of commit
``2b37e6c`` with the testbench and target of commit ``ba59c43``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Result
   * - Netlist
     - 330,005 cells, 47,590 registers, 152 macros
   * - Test
     - passes
   * - Cycles simulated
     - 4,615, the mailbox read that ends the program included
   * - Cycles out of reset checked for known outputs
     - 4,599, none with an unknown output
   * - Wall time of the test on the netlist
     - 34 s to 86 s in five runs on a shared machine
   * - Wall time of ``make gls`` with an existing netlist
     - 40 s and 75 s in two timed runs
   * - Wall time of synthesis when the netlist is built
     - 3 to 6 minutes (2 threads), the same netlist in two runs

The check was seen to fail on a copy of the netlist in which the trigger
unit's interrupt register holds its power-up value. ``make gls`` then
failed with ``irq_o`` unknown in each of the 4,599 cycles, although the
program passed.

Synthesis replaced 1,068 register bits that never change by constants in
this run. A register of that kind without a reset is taken to start at its
constant, so it cannot show as unknown in the netlist, and the known-output
check does not cover it.

Eight more tests of the test list are listed in ``dv/tests/gls_list.txt``
in the same way and run with ``make gls GLS_TESTS=`` (every line) or by
name. Each of them passed on the same netlist, with no unknown output, as
given in the table below. The wall times are those of one run of every
line, which took 14.7 minutes on a shared machine, and the cycle counts
were the same in an earlier run.

.. list-table::
   :header-rows: 1
   :widths: 25 45 15 15

   * - Test
     - What it runs on the netlist
     - Cycles
     - Wall time
   * - ``top_alu_ops``
     - every ALU element operation and stream mode, DMA in and out
     - 9,339
     - 68 s
   * - ``top_dma_lists``
     - descriptor lists, page crossings, errors, abort and bank loss
     - 35,450
     - 161 s
   * - ``top_core_reset``
     - a core reset by the host during a program
     - 2,526
     - 17 s
   * - ``top_axil_regs``
     - host reads and writes of the registers, by access type
     - 21,979
     - 80 s
   * - ``top_mac_ops``
     - every MAC operation, modifier and stream mode
     - 22,470
     - 90 s
   * - ``top_mac_fft``
     - 16 transforms of 1,024 points on the MAC cluster
     - 35,652
     - 201 s
   * - ``top_cgen_codes``
     - code generator contexts in every load mode
     - 11,890
     - 63 s
   * - ``top_dfe_fir``
     - both front-end channels at every decimation, with overruns
     - 26,336
     - 109 s

All nine tests were run again by ``make gls GLS_TESTS=`` on the synthesis
netlist of commit ``e33cf69``, whose RTL is that of release 1.0 (328,579
cells, 47,591 registers, 152 macros, 1,067 register bits turned into
constants). Each passed with no unknown output, from 2,510 cycles out of
reset checked in ``top_core_reset`` to 35,636 in ``top_mac_fft``.

For the block with BFLY4, ``top_mac_fft4`` was added to the list without
its commit and retire logs, and with the SQNR check of its transforms.
All ten lines were run by ``make gls GLS_TESTS=`` on the synthesis netlist
of commit ``bea01db`` (336,812 cells, 48,505 registers, 152 macros, 1,070
register bits turned into constants). Each passed with no unknown output,
from 2,510 cycles out of reset checked in ``top_core_reset`` to 35,636 in
``top_mac_fft``. On the netlist ``top_mac_fft4`` gave a minimum SQNR of
60.57 dB over its eight transforms of seed 1, with every result equal to the
model's.

Radix-4 Datapath
================

The BFLY4 datapath adds three twiddle reads a cycle, a holding stage in the
MAC load path, the first 4-point DFT additions in the lanes' stage 3
adder, and a stage of its own for the second additions. Two first versions
failed timing in ``make synth`` and were changed as follows.

* With the radix-4 operands selected in front of the multipliers, the
  select's decode and fan-out came to about 1.3 ns, and a product register
  missed by 283.3 ps. The load path now forms the operands, so the products
  start from registers again.
* The stage 3 adder, with its operand selects decoded in the same cycle,
  missed by 203.1 ps and then by 339.0 ps. Synthesis built each 34-bit add
  as one ripple chain. The adds of stages 3 and 4 are now carry-select adds
  with separate upper adders, and the lanes register their operand selects
  a stage early.

The twiddles come from two constant tables written by
``rtl/cmac/gen_twiddle_rom.py``. The table of W(k) for k below 512 is
instantiated twice and serves the radix-2 reads and the BFLY4 reads of W(k)
and W(2k). The table of W(3k) holds 256 entries indexed by k and serves the
third BFLY4 read, so the lookup carries k and forms no 3k. An earlier single
table of W(k) up to 767, read at index 3k, held 170 entries that no
operation reads.

The radix-4 work was synthesized and laid out again on the merged RTL of
commit ``c171120``, whose RTL is that of the block with BFLY4. The table
below gives ``make synth`` and ``make synth SYNTH_BUILD=min`` beside the
release figures of section Synthesis Results.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Figure
     - With BFLY4 (``c171120``)
     - Release 1.0 (``e33cf69``)
   * - Cells and registers, default build
     - 338,032 and 48,522
     - 328,579 and 47,591
   * - Worst slack, default build
     - +119.1 ps (``mbp_ctl``)
     - +60.0 ps (``mbp_ctl``)
   * - ``mbp_cmac`` cells, registers and worst slack, default build
     - 32,187, 3,514, +130.9 ps
     - 26,565, 3,098, +154.8 ps
   * - ``mbp_vlsu`` (MAC) cells, registers and worst slack
     - 5,337, 1,565, +280.8 ps
     - 4,135, 1,258, +383.3 ps
   * - ``mbp_mem`` cells, registers and worst slack
     - 22,830, 1,296, +208.5 ps
     - 20,162, 1,104, +279.8 ps
   * - Worst slack, minimal build
     - -73.6 ps (``mbp_ctl``, 9 failing endpoints)
     - +129.6 ps (``mbp_cmac``)

The minimal build missed the clock on one path family of the controller,
from the register-bus request to ``mtval`` of the memory stage (29
levels). The controller's RTL had changed only in the decode of the vector
operation codes. The changes that closed it are given below, after the
layout tables.

The units that the radix-4 work changed were laid out again on commit
``c171120`` by ``make pnr`` and checked by ``make lec``, as the table
below gives. The MAC cluster's layout holds the MAC versions of the
sequencer and the load path and the datapath.

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 16 16 16

   * - Layout
     - Instances
     - Setup slack (ps)
     - Hold slack (ps)
     - Router DRC, slew, unrouted
     - Equivalence
   * - ``mbp_mac_cluster``
     - 47,535
     - +239.7
     - +16.3
     - 0, 0, 0
     - pass (exit 0)
   * - ``mbp_cmac``
     - 37,416
     - +40.6
     - +18.2
     - 0, 0, 0
     - pass (exit 0)
   * - ``mbp_mem``
     - 51,618
     - +92.2
     - +24.5
     - 0, 0, 0
     - pass (exit 0)
   * - ``mbp_xbar``
     - 43,903
     - +48.8
     - +1.1
     - 0, 0, 0
     - pass (exit 0)
   * - ``mbp_alu_cluster``
     - 78,235
     - +281.6
     - +20.0
     - 0, 0, 0
     - pass (exit 0)
   * - ``mbp_ctl``
     - 27,319
     - +110.9
     - +30.2
     - 0, 0, 0
     - pass (exit 0)

The ALU cluster shares the sequencer and the load path with the MAC
cluster, and the radix-4 work changed both: ``mbp_vseq``,
``mbp_vseq_decode``, ``mbp_vseq_step``, ``mbp_vseq_regs``, ``mbp_vlsu``
and the packages ``mbp_pkg`` and ``mbp_vseq_pkg``. The cluster's own
file, the datapath ``mbp_calu`` and the retire calendar are unchanged.
``make equiv-base BASE=v1.0`` proves the whole cluster, as ``mbp_top``
instantiates it (``IS_MAC`` 0 and the ALU latencies in the sequencer, 8
lanes and ``MAC_OPERANDS`` 0 in the load path), sequentially equivalent
to the cluster of release 1.0. Every output is equal in every cycle from
reset, for any inputs and any number of cycles.

Each version is read by Yosys through a wrapper with flat ports
(``dv/formal/mbp_alu_equiv_top.sv``), flattened with its memories turned
into registers, and written as an AIG. ABC's ``dsec`` pairs the inputs and
outputs by name and proves the miter by induction over register
correspondence. The equivalence check of the flow compares a netlist with
its RTL and has no mode for two RTL versions, so it is not used here. The
proof holds under the conditions below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Setting
   * - Start state
     - Every register is zero in both copies, including those without a reset (the vector queue's entries, the lane operands and the datapath's stages and buffers)
   * - Reset
     - ``rst_ni`` is forced low in the first cycle and is a free input afterwards
   * - Inputs
     - Free and shared by both copies, with no protocol assumed
   * - Outputs
     - All 618 output bits compared in every cycle, data included

The registers that the radix-4 work added are absent from the ALU
instance or fold away. The retire flags of ``mbp_vseq_step`` and the
holding registers of the load path are built only in the MAC instance, and
``bfly4_q`` of the step unit holds zero with ``IS_MAC`` 0. Both copies hold
9,625 register bits with the same register names, and the proof merges
every one with its counterpart or a constant. The run on the RTL of commit
``90e27a6``, while other jobs loaded the machine, gave the figures below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - AND nodes, release 1.0 and ``90e27a6``
     - 367,570 and 367,625
   * - Result
     - equivalent (a proof, not a bound)
   * - Proof time (``dsec``)
     - 21 s
   * - Run time of ``make equiv-base``
     - 3 min 29 s

The check was run again on the final RTL of commit ``bea01db``, with the
start pick and the push change of the timing closure below, and proved the
cluster equivalent to release 1.0 again (``dsec`` 76 s, ``make
equiv-base`` 6 min on a loaded machine). The same change of the queue write
in the ALU sequencer, tried on commit ``1f37636``, left 19,047 registers
unmatched, and ``dsec`` had not decided after 16 minutes of fraiging, when
the run was stopped. That change was therefore kept to the MAC sequencer.

To show that the check can fail, copies of the RTL with a planted fault
were compared. A copy in which the ALU page reads ``VSEQ_CTRL`` as 1 was
reported different in frame 2 after 295 s. A copy in which the ALU
sequencer accepts a paired stream without a fault, and one in which its
store path stays closed for a fourth cycle after a fault, were undecided
after 1,500 s and 2,400 s. Each of the three fails the target, but
``dsec`` gives no trace, and an undecided run does not say whether the
copies differ at all. The units outside the cluster that the
radix-4 work changed (the address generators and the crossbar's rate rule
for paired streams, and the controller's decode) are not part of this
proof.

The split of the twiddle ROM into the two tables was synthesized on commit
``2393a80`` by ``make synth`` and ``make synth SYNTH_BUILD=min``, and
``mbp_cmac`` was laid out by ``make pnr`` and checked by ``make lec``. The
table below gives these figures beside those of the single table, whose
synthesis was run on commit ``90e27a6`` and whose layout is that of
``c171120`` above. Commit ``90e27a6`` holds the same RTL as ``c171120``.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Figure
     - Two tables (``2393a80``)
     - One table (``90e27a6``)
   * - ``mbp_cmac`` cells and registers, default build
     - 31,246 and 3,506
     - 32,187 and 3,514
   * - ``mbp_cmac`` area and worst slack, default build
     - 4,209.3 um2, +165.9 ps
     - 4,299.5 um2, +130.9 ps
   * - ``mbp_cmac`` cells, area and worst slack, minimal build
     - 23,765, 3,280.4 um2, +106.1 ps
     - 23,765, 3,280.4 um2, +106.1 ps
   * - Worst slack, default build
     - -98.1 ps (``mbp_dfe``, 474 failing endpoints)
     - +119.1 ps (``mbp_ctl``)
   * - ``mbp_cmac`` layout instances, setup and hold slack
     - 36,501, +92.3 ps, +16.2 ps
     - 37,416, +40.6 ps, +18.2 ps
   * - ``mbp_cmac`` layout checks and equivalence
     - pass, pass (exit 0)
     - pass, pass (exit 0)

The minimal build has no butterflies, and its netlist is the same file
before and after the split. In the default build of ``2393a80`` the output
FIFO of front end channel 0 missed the clock by 98.1 ps from its count to
its write pointer, through nets of 92 to 100 loads that synthesis left
unbuffered. The front end's RTL did not change, and a second run on the
same commit gave the same netlist. On the merged RTL below the front end
meets with +130.7 ps.

The whole block was laid out twice on the RTL of commit ``90e27a6``, whose
RTL, constraints and layout settings are those of ``c171120``, by ``make pnr
PNR_UNIT=mbp_top PNR_CORES=3``, and each routed netlist was checked by
``make lec PNR_UNIT=mbp_top LEC_WALL=7200``. The first run used the
settings of the release. No pin was over the slew limit after any step
from clock tree synthesis on, and the worst slew after detailed route was
228.8 ps against 320 ps, on the inverted sum of a full adder (``FAx1``,
one load, 16 um of wire). Setup failed by 8.3 ps at five bits of the
crossbar's write counters (``u_xbar.u_regs.wr_count_q``), on paths from
``rst_ni`` through a chain of 30 OR gates. The global-route repairs
time estimated wires, while the final report times the extracted ones, and
no step timed the extracted wires before the report.

The second run added a repair after detailed route that times an exact
extraction with the rules of the final report, repairs limits, setup (with
a 5 ps margin) and hold, and routes the changed nets again. It is a hook of
the flow, described in Tools of the Marbach-BBP flow, section 9. Both runs
were the same up to that step. The repair resized 55 cells, added 25 hold
buffers and took 59 s. The table below gives both runs.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - First run
     - Second run, repair after route
   * - Instances, macros
     - 387,565, 152
     - 387,590, 152
   * - Setup slack (WC), failing endpoints
     - -8.3 ps, 5
     - +6.7 ps, 0
   * - Hold slack
     - +11.0 ps
     - +25.8 ps
   * - Pins over the slew, capacitance or fan-out limit
     - 0
     - 0
   * - Worst slew against the 320 ps limit
     - 228.8 ps
     - 228.8 ps
   * - Router DRC violations, unrouted nets, antenna violations
     - 0, 0, 0
     - 0, 0, 0
   * - Equivalence, wall time of 7,200 s allowed
     - pass (exit 0), 308 s
     - pass (exit 0), 254 s
   * - ``make pnr`` check
     - fails (setup)
     - passes
   * - Run time of the layout flow, synthesis aside
     - 15.3 min
     - 16.5 min

The output ports have no slew limit in the constraints, so the check does
not cover them. Four of the 306 outputs are over 320 ps in both runs, the
worst at 360.5 ps (``m_axi_wdata_o[18]``, 277 um of wire from an ``INVx4``).

The whole block was laid out again, with the repair after detailed route,
on commit ``1f37636`` of the timing closure below and on the final RTL of
commit ``bea01db``. Both pass every check of ``make pnr`` and ``make lec``,
as the table below gives. The outputs over 320 ps are read from each
routed database with its extracted parasitics.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - ``1f37636``
     - ``bea01db`` (final)
   * - Instances, macros
     - 394,467, 152
     - 382,811, 152
   * - Setup slack (WC), failing endpoints
     - +6.2 ps, 0
     - +65.0 ps, 0
   * - Hold slack
     - +23.2 ps
     - +21.4 ps
   * - Pins over the slew, capacitance or fan-out limit
     - 0
     - 0
   * - Router DRC violations, unrouted nets, antenna violations
     - 0, 0, 0
     - 0, 0, 0
   * - Equivalence, wall time of 7,200 s allowed
     - pass (exit 0), about 5 minutes
     - no answer (exit 2) in two runs, after 57 and 32 minutes
   * - Outputs over 320 ps (no limit set), worst
     - 10 of 306, 403.4 ps
     - 1 of 306, 389.1 ps (``m_axi_awaddr_o[8]``)

In both runs the worst setup path runs from ``rst_ni`` to the crossbar's
read counters (``u_xbar.u_regs.rd_count_q``). The equivalence check of the
final layout found no relation for 8,900 registers of the RTL and ended as
inconclusive, which is not a pass. The three units whose RTL changed after
``1f37636`` (``mbp_ctl`` and both clusters) were proved equal alone on
``bea01db`` (table below).

Synthesis gives the same netlist for the same inputs, byte for byte, but
a change anywhere in the block moves the margins of units that did not
change. The runs on the merged RTL missed in the controller, the ALU
sequencer and the front end in turn, each time on paths through one or
two gates that drive 75 to 122 register enables without buffers (about
500 to 640 ps on those gates alone). Five changes took the late signals
off such enables, each without a change of behaviour at the ports:

* ``irq_take`` no longer waits for the trap in MEM, which flushes EX
  anyway, so the register-bus error stays off the MEM trap registers.
* The sequencer checks the start rule for both registered heads and picks
  the answer with ``popped_q`` last.
* The first multiplier stage takes every multiply in EX, and MRET reaches
  the CSRs through the request that leaves out the address and length
  checks, so forwarded load data reaches neither enable.
* The vector push leaves out the load, store, jump, ECALL and EBREAK
  checks, which a vector instruction never raises. The controller's
  checker asserts that the push equals the full decision.
* The MAC sequencer's queue writes the issue word into its free entry at
  the write pointer in every cycle, so the push stays off the entry
  enables. That entry is never read before a push makes it live. The ALU
  sequencer keeps the write on a push, because the same change there left
  the equivalence check with release 1.0 undecided (below).

A maximum fan-out in the constraints (24, 48 and 64 loads, tried with
``make synth`` on copies of the SDC) made the front end's filter miss by
194.8 to 257.6 ps and was not taken. The table below gives the runs of
this closure, each by ``make synth`` and ``make synth SYNTH_BUILD=min``
where both were run.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Commit (change)
     - Default build
     - Minimal build
   * - ``d0277e6`` (``irq_take``)
     - +5.0 ps (ALU sequencer, ``popped_q``)
     - +122.9 ps
   * - ``3f1c06d`` (start pick)
     - -55.6 ps (controller, load data to the multiplier)
     - not run
   * - ``9f24646`` (merge with the twiddle split)
     - +121.0 ps
     - -16.5 ps (MAC sequencer, load data to the queue)
   * - ``b586bf1`` (queue entry write)
     - +142.8 ps
     - -106.6 ps (controller, load data through MRET to ``mtval``)
   * - ``1f37636`` (multiplier and MRET enables)
     - +69.9 ps (``mbp_cmac`` dump)
     - +139.3 ps (ALU sequencer)
   * - ``bc61e84`` (push without the trap checks, both queues written on a push)
     - -11.4 ps (controller, a decode bit to ``mem_result_q``)
     - +45.8 ps (controller)
   * - ``bea01db`` (MAC queue entry write)
     - +185.9 ps (front end), 0 failing
     - +116.5 ps (``mbp_cmac`` dump), 0 failing

On ``bea01db`` the default build has 336,812 cells and 48,505 registers,
and the minimal build 189,032 cells and 28,882 registers. The controller
meets with +218.0 ps and +117.1 ps. The figures of the release and of the
merged block are not a bound on the next change, which can move any of
them by the amounts above.

The controller and both clusters were laid out again on ``bea01db`` by
``make pnr`` and checked by ``make lec``, with the repair after detailed
route, as the table below gives.

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 16 16 16

   * - Layout
     - Instances
     - Setup slack (ps)
     - Hold slack (ps)
     - Router DRC, slew, unrouted
     - Equivalence
   * - ``mbp_ctl``
     - 24,798
     - +155.7
     - +33.6
     - 0, 0, 0
     - pass (exit 0)
   * - ``mbp_alu_cluster``
     - 77,308
     - +294.6
     - +18.9
     - 0, 0, 0
     - pass (exit 0)
   * - ``mbp_mac_cluster``
     - 46,706
     - +293.1
     - +15.8
     - 0, 0, 0
     - pass (exit 0)

Four-Antenna Front End
======================

The four-channel front end adds two channels, a resampler in every channel,
the store order between channels, the group registers and the guard index,
and it widens the crossbar to 11 ports and the trigger unit to four
channels and 14 interrupt sources. The first version of the resampler met
2.713 ns alone by 23 ps but missed by 150.5 ps in the whole block, on the
constant multiply of the 1/6 scaling from an operand selected by the stage
tokens in the same cycle. The scaling now takes two cycles with the
carry-save rows registered, and d1 takes its last term from the delay line
in f+1, which removed a second path of -27.9 ps from the filter's result.
The resampler alone then met by 105.9 ps.

The table below gives ``make synth`` and ``make synth SYNTH_BUILD=min`` on
commit ``f72421f``, whose RTL is that of the four-channel front end, beside
the figures of the block with BFLY4 (``bea01db``).

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Figure
     - Four channels (``f72421f``)
     - With BFLY4 (``bea01db``)
   * - Cells and registers, default build
     - 445,607 and 65,398
     - as given in section Radix-4 Datapath
   * - Worst slack, default build, failing endpoints
     - +145.8 ps (``mbp_cmac``), 0
     - +185.9 ps, 0
   * - ``mbp_dfe`` cells, registers, area and worst slack
     - 167,013, 29,704, 23,758.4 um2, +188.7 ps
     - 67,090, 13,368, 9,816.0 um2 (release figures)
   * - ``mbp_evt`` cells, registers and worst slack
     - 28,220, 3,130, +488.6 ps
     - 21,105, 2,704, +569.8 ps (release figures)
   * - ``mbp_xbar`` cells, registers and worst slack
     - 15,420, 2,559, +413.3 ps
     - \-
   * - Worst slack, minimal build, failing endpoints
     - +82.3 ps, 0
     - +116.5 ps, 0

The units that the four-channel front end changed were laid out by ``make
pnr`` on the same RTL and checked by ``make lec``, as the table below
gives. ``mbp_dfe`` was laid out whole, and one channel (``mbp_dfe_chan``,
with its filter and resampler) also alone.

.. list-table::
   :header-rows: 1
   :widths: 18 12 14 14 14 14 14

   * - Unit
     - Instances
     - Setup (WC)
     - Hold
     - Router DRC, unrouted
     - Slew, cap, fan-out
     - Equivalence
   * - ``mbp_dfe``
     - 193,236
     - +27.3 ps
     - +11.1 ps
     - 0, 0
     - 0
     - pass (exit 0)
   * - ``mbp_dfe_chan``
     - 44,684
     - +57.3 ps
     - +12.1 ps
     - 0, 0
     - 0
     - pass (exit 0)
   * - ``mbp_evt``
     - 29,048
     - +178.3 ps
     - +17.4 ps
     - 0, 0
     - 0
     - pass (exit 0)
   * - ``mbp_xbar``
     - 53,922
     - +14.2 ps
     - +2.1 ps
     - 0, 0
     - 0
     - pass (exit 0)

The whole default build was laid out as one block on the same RTL by
``make pnr PNR_UNIT=mbp_top PNR_CORES=3``, with the settings and hooks of
the block with BFLY4. It has 508,936 instances and 152 macros, and it
passes every check of ``make pnr``, with setup +6.8 ps at the slow corner,
hold +13.4 ps at the fast corner, no pin over the slew, capacitance or
fan-out limit, no router DRC violation and no unrouted net.
``make lec PNR_UNIT=mbp_top LEC_WALL=5400`` proved the routed netlist
equal to the RTL (exit 0) after about 34 minutes, with the
macros compared at their pins.

Commit ``9f97292`` later took the channel's resampler time straight from
the resampler, removing a second select that repeated the resampler's own.
On that RTL ``make synth`` gives +136.6 ps with no failing endpoint
(``mbp_dfe`` +140.5 ps), and ``mbp_dfe_chan`` was laid out again (46,171
instances, setup +48.0 ps, hold +15.6 ps, no violation) and proved equal
to its RTL by ``make lec``. The minimal build, the whole front end and the
whole block were not laid out again on that commit.

The synthesized netlist of the default build ran ``top_fe4_fir``, added to
the gate-level list, and ``top_dfe_fir`` with ``make gls``. Both pass, with
the memory images equal to the model's and every output known after reset.
The resampler is not part of a gate-level test, because the tests that run
it compare the buffer stores through internal names.

Soft-Bit Demapper
=================

The soft-bit demapper adds the term network and byte packer of
``mbp_cmac_demap``, a cross-operand register per lane in the MAC load path,
the sum stage's separate products in the lanes, and the DEMAP decode, rate,
depth and rule-5 countdown in the MAC sequencer. The first version of the
term network missed 2.713 ns by 353 ps in ``mbp_cmac`` alone, on the term
add, which rippled through half of its width behind a select of high
fan-out in front of the row mux. The add is now a parallel-prefix add, and
the choice of the lane that serves bits 4 and 5 at 64QAM is folded into the
one-hot row selects, which left the term path 317.0 ps inside the clock in
the whole block.

The table below gives ``make synth`` and ``make synth SYNTH_BUILD=min`` on
commit ``29dc82f``, whose RTL is that of the demapper.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Figure
     - Demapper (``29dc82f``)
   * - Cells and registers, default build
     - 463,621 and 67,397
   * - Worst slack, default build, failing endpoints
     - +87.3 ps (ALU sequencer), 0
   * - ``mbp_cmac`` cells, registers, area and worst slack
     - 49,122, 5,164, 6,558.9 um2, +165.7 ps (dump sum)
   * - Worst slack of a demapper path, default build
     - +317.0 ps (row selects to the term register)
   * - MAC sequencer and MAC load path, worst slack
     - +461.2 ps and +403.2 ps
   * - Worst slack, minimal build, failing endpoints
     - +61.0 ps (MAC sequencer), 0

The units that the demapper changed were laid out by ``make pnr`` on the
same RTL and checked by ``make lec``, as the table below gives.
``mbp_mac_cluster`` holds the MAC sequencer, load path and datapath, and
``mbp_alu_cluster`` holds the sequencer and load path that the ALU cluster
shares with the MAC cluster. ``mbp_ctl`` holds the instruction checks.

.. list-table::
   :header-rows: 1
   :widths: 18 12 14 14 14 14 14

   * - Unit
     - Instances
     - Setup (WC)
     - Hold
     - Router DRC, unrouted
     - Slew, cap, fan-out
     - Equivalence
   * - ``mbp_mac_cluster``
     - 68,464
     - +154.6 ps
     - +17.1 ps
     - 0, 0
     - 0
     - pass (exit 0)
   * - ``mbp_cmac``
     - 57,186
     - +95.5 ps
     - +19.4 ps
     - 0, 0
     - 0
     - pass (exit 0)
   * - ``mbp_ctl``
     - 26,462
     - +136.2 ps
     - +30.2 ps
     - 0, 0
     - 0
     - pass (exit 0)
   * - ``mbp_alu_cluster``
     - 78,271
     - +246.2 ps
     - +13.4 ps
     - 0, 0
     - 0
     - pass (exit 0)

The whole default build was laid out as one block on the same RTL by
``make pnr PNR_UNIT=mbp_top PNR_CORES=3``, with the settings and hooks of
the earlier whole-block runs. It has 528,344 instances and 152 macros, and
it passes every check of ``make pnr``, with setup +11.2 ps at the slow
corner, hold +21.7 ps at the fast corner, no pin over the slew,
capacitance or fan-out limit, no router DRC violation and no unrouted net.
``make lec PNR_UNIT=mbp_top LEC_WALL=5400`` proved the routed netlist
equal to the RTL (exit 0) after about 24 minutes, with the macros compared
at their pins.

The synthesized netlist of the default build ran ``top_demap_arith`` and
``top_demap_chain``, added to the gate-level list, with ``make gls``. Both
pass, with the memory images equal to the model's, every LLR equal to the
exhaustive search and every output known after reset.

Sign-Off at 368.64 MHz
======================

The constraints set the clock period to 2712.67 ps, 368.64 MHz rounded
down to 10 fs. They apply no clock uncertainty, jitter or derate, so every
slack below is taken against the bare period. The crossbar's grant and
ownership command check, the DMA's descriptor start and completions, the
controller's WFI resume, the filter's rounding and the front end's store
decision were changed after the demapper, and the units that hold them
were synthesized and laid out again at that period. Commit ``5fff1c3``
holds the final RTL.

The front end's store decision starts at flops. Each channel's output
FIFO keeps its empty and full flags and the one-hot bank of its oldest
output in registers of its own, and writes an arriving output into the
free entry whether or not the output is stored at once, so only its
pointers and flags wait for the decision. A channel yields on a compare of
one-hot banks without the ownership of the lower channels, which see the
same owner on the same bank, and the segment of an arriving output picks
between the ownership of the buffer's two banks last. The crossbar's
register page forms the verdict of an ownership command for every bank and
picks the command's bank last. None of this changes a port or a cycle.

The table below gives ``make synth`` on the commits that were run.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Figure
     - ``d08825d``
     - ``5c18572``
     - ``1e62c3d``
     - ``5fff1c3``
   * - Cells and registers, default build
     - not recorded
     - 464,451 and 67,406
     - 464,942 and 67,445
     - 464,312 and 67,445
   * - Worst slack, default build, failing endpoints
     - +17.8 ps, 0
     - -132.0 ps (crossbar grant), 776
     - +119.2 ps, 0
     - +116.8 ps, 0
   * - Worst slack, minimal build, failing endpoints
     - +52.8 ps, 0 (run on ``1d81c51``, same minimal RTL)
     - -12.3 ps (controller trap value), 33 (run on ``1e62c3d``, same minimal RTL)
     - -12.3 ps, 33
     - +114.2 ps, 0

The misses of ``5c18572`` ran from channel 0's output FIFO level through
the yields of the channels that share a bank into the crossbar's grant and
channel 2's output FIFO entries, and in the minimal build from the
controller's register bus request through the crossbar's ownership command
check into the trap value registers. ``1e62c3d``, ``d130c52`` and
``5fff1c3`` mend them as described above.

The units that the changes touch were laid out by ``make pnr`` and checked
by ``make lec``, as the table below gives. The RTL of ``mbp_dma`` and
``mbp_ctl`` is unchanged from ``5c18572`` to ``5fff1c3``, so their layouts
of ``5c18572`` stand.

.. list-table::
   :header-rows: 1
   :widths: 18 12 12 14 14 14 14 14

   * - Unit
     - RTL
     - Instances
     - Setup (WC)
     - Hold
     - Router DRC, unrouted
     - Slew, cap, fan-out
     - Equivalence
   * - ``mbp_xbar``
     - ``5fff1c3``
     - 54,549
     - +86.15 ps
     - +4.06 ps
     - 0, 0
     - 0
     - pass (exit 0)
   * - ``mbp_dma``
     - ``5c18572``
     - 26,568
     - +316.37 ps
     - +14.69 ps
     - 0, 0
     - 0
     - pass (exit 0)
   * - ``mbp_ctl``
     - ``5c18572``
     - 26,973
     - +74.63 ps
     - +29.91 ps
     - 0, 0
     - 0
     - pass (exit 0)
   * - ``mbp_dfe_chan``
     - ``5fff1c3``
     - 45,084
     - +13.02 ps
     - +1.82 ps
     - 0, 0
     - 0
     - pass (exit 0)

The channel's first layout with the flopped head flags, on ``1e62c3d``,
missed setup by 25.51 ps on the paths from the segment length input
through the arriving output's bank to the step request, which
``5fff1c3`` mends by selecting the segment last. The hold margins of
``mbp_dfe_chan`` (+1.82 ps) and ``mbp_xbar`` (+4.06 ps) are below 5 ps but
positive at both corners.

The whole default build was laid out by ``make pnr PNR_UNIT=mbp_top`` on
the commits of the table below.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Figure
     - ``d08825d``
     - ``5c18572``
     - ``5fff1c3``
   * - Instances and macros
     - not recorded
     - 527,235 and 152
     - 529,018 and 152
   * - Setup at the slow corner
     - -44.66 ps, 48 endpoints (``rst_ni`` through the gated grant)
     - +189.64 ps
     - +268.12 ps
   * - Hold at the fast corner
     - +23.32 ps
     - +18.41 ps
     - +14.03 ps
   * - Router DRC, unrouted, slew, capacitance and fan-out
     - 0 router DRC, the others not recorded
     - 0
     - 0
   * - ``make lec PNR_UNIT=mbp_top LEC_WALL=5400``
     - not run
     - no answer (exit 2) in two runs, about 41 minutes each
     - pass (exit 0), about 10 minutes

``make gls`` ran the 13 tests of ``dv/tests/gls_list.txt`` on the
synthesized netlist of ``5fff1c3``, and all pass with every output known
after reset. No ECO or metal change was made, and every layout above was run
from synthesis of its commit.

Misses
======

The following items are not met or were not run.

- On the release RTL the whole-block layout (``make pnr PNR_UNIT=mbp_top``)
  leaves 136 pins over the slew limit after detailed route, the worst at
  449 ps against 320 ps, so its ``make pnr`` check fails. It was run twice
  (section Layout Results) and the second run is the best figure. Setup,
  hold, routing and DRC are met. Release 1.0 is signed off on the unit
  layouts, which the requirements allow past 40,000 cells, and ``mbp_top``
  itself, 110 cells of glue, lies in no layout of the release RTL that
  passes every check. The release RTL was not laid out again with the
  repair after detailed route.
- The equivalence check of the release whole-block layout (``make lec
  PNR_UNIT=mbp_top``, some 389,000 instances) had not decided when this
  chapter was written, and an earlier run on the first layout was stopped
  undecided after 24 minutes. Neither counts as a pass. The whole-block
  layouts of the block with BFLY4 were proved equal in about 5 minutes each
  (section Radix-4 Datapath).
- The whole-block layout with BFLY4 was run without the repair after
  detailed route only on ``90e27a6``, where it failed setup by 8.3 ps. With
  the repair it meets by 6.7 ps there, 6.2 ps on ``1f37636`` and 65.0 ps on
  the final RTL. Its output ports have no slew limit, and one of them is
  over 320 ps on the final RTL.
- The equivalence check of the final whole-block layout (``bea01db``)
  ended without an answer (exit 2) after 57 minutes, and again after 32
  minutes with four threads. The whole-block layouts of ``90e27a6`` and
  ``1f37636`` and the unit layouts of the final RTL were proved equal.
- Hold margins below 5 ps remain in ``mbp_dma_host`` (+2.0 ps) and
  ``mbp_dma_mbx`` (+4.7 ps). They are positive on the release RTL.
- The synthesized netlist runs nine top-level tests at most (section
  Gate-Level Simulation), without timing and without the checks that bind
  into the units. The job tests, in which the trigger unit starts
  controller jobs, were not run on it. The routed netlists were not
  simulated.
