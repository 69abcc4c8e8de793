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
