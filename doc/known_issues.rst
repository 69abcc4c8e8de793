==========================
Marbach-BBP Known Issues
==========================

.. sectnum::

Open items
==========

The table below lists every feature not yet built, every failing or missing
check and every missed target, each with its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - MAC cluster (``mbp_cmac``) not built
     - Custom-1 instructions trap as illegal, the VMAC page reads as zero, and the multipath combining and FFT use cases cannot run. The MAC parameters of the sequencer are written but untested
   * - Code generator (``mbp_cgen``) not built
     - ALU instructions whose code source is a context trap as illegal in every build, and the CGEN page reads as zero. The context paths of the ALU cluster are written but untested
   * - Default-build register test fails (``top_axil_regs``)
     - The test checks the CGEN page of the default build, which reads as zero because the code generator is not built. It runs in ``make test`` as a listed known issue. The same test for the minimal build (``top_axil_regs_min``) passes
   * - MAC result FIFO registers
     - ``VMAC_RES_MAX``, ``VMAC_RES_INDEX`` and ``VMAC_RES_STATUS`` belong to the MAC datapath and are not decoded
   * - Use-case acceptance figures not measured
     - Multipath combining, the multipath search and the FFT need the MAC cluster or the code generator. The front-end channel is tested on its own (``dfe_channel``), and the top-level front-end and trigger tests are not yet in the list
   * - Spike replaced by QEMU for commit-log comparison
     - Spike keeps its debug module and boot ROM inside the ITCM's address range, so it cannot load the program images. QEMU in user mode stands in and cannot run machine-mode CSRs, traps or MRET, so programs with them are checked against the reference model only
   * - Mutant table holds 23 of its 30 rows
     - The remaining rows are drawn for the MAC cluster, the front end and the code generator. The front end is built, and its rows are not drawn yet. Three rows are proved equivalent rather than killed (M005, M012, M013), and none is waived
   * - Coverage, formal proofs and the test plan's cover points are outside CI
     - They join CI once every unit runs at the top level. ``make coverage`` and ``make formal`` run today. No testbench has cover properties yet, so the test plan's cover points are not measured
   * - Layout covers two units
     - Only ``mbp_ctl`` and ``mbp_xbar`` have been taken through layout. ``mbp_calu`` has more than 40,000 cells and its lane count is fixed in the package, so it cannot yet be laid out at reduced size. No routed netlist has been checked by equivalence, and the synthesized netlist has not been simulated from unknown state
   * - Controller setup at 2.713 ns not met
     - ``make synth`` gives +26.4 ps in the netlist timing of the current build, and between +34.8 ps and -141.1 ps in other recent runs of identical controller RTL, and ``make pnr PNR_UNIT=mbp_ctl`` gives -91.4 ps at the slow corner. In most runs the worst path is a register-bus load forwarded into the ALU in the cycle its data arrives. The first design and one round of fixes have been made. Registering the register-bus read data, at a register-load penalty of 2 cycles, is the planned fix
