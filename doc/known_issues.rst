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
     - The 1,000-trigger jitter test, multipath combining, the multipath search, the FFT and the front-end tests all need the front end, the MAC cluster or the code generator
   * - ISA reference covers five controller programs
     - Spike runs a second link of each program with the code moved to 0x8000_0000. It checks ``ctl_smoke``, ``ctl_alu``, ``ctl_priv``, ``ctlt_branch`` and ``ctlt_muldiv``. The random programs use AUIPC results as data, so the moved link changes them, and they are still compared with QEMU in user mode. The other controller programs read counters, ``marchid``, the register region or the hardware loop CSRs, whose values are the platform's own, and are checked against the reference model only
   * - Random start state checks only the named modules
     - Each test starts the registers and memories of its design unit random (``random_init=``) on one seed, and the testbench models keep their four-state start. Five random seeds of every test exposed no flop, so no RTL change was needed. A deliberately unreset ``in_job_q`` of the controller failed the four-state seeds of ``ctl_irq`` and ``ctl_model_irq`` but passed their random seeds, so both starts are kept
   * - Reset checks look inside the block
     - The port-level reset checker and the two new top-level tests take the core reset from ``GLB_CTRL``, DMA_STATUS.BUSY, the DMA page writes and VSEQ_STATUS.BUSY from internal signals rather than from host reads, so they follow those signals' names. The front end's channel reset rule is left to the front end's own checker
   * - Hard reset in mid-traffic keeps its first run unchecked
     - ``top_hard_reset`` checks the first-cycle accesses, the reset values and a full second run against the model. Memory contents written by the cut run are discarded, as the specification leaves them undefined
   * - Mutant table holds 23 of its 30 rows
     - The remaining rows are drawn for the MAC cluster, the front end and the code generator. The front end is built, and its rows are not drawn yet. Three rows are proved equivalent rather than killed (M005, M012, M013), and none is waived
   * - Coverage, formal proofs and the test plan's cover points are outside CI
     - They join CI once every unit runs at the top level. ``make coverage`` and ``make formal`` run today. No testbench has cover properties yet, so the test plan's cover points are not measured
   * - Layout covers two units
     - Only ``mbp_ctl`` and ``mbp_xbar`` have been taken through layout. ``mbp_calu`` has more than 40,000 cells and its lane count is fixed in the package, so it cannot yet be laid out at reduced size. No routed netlist has been checked by equivalence, and the synthesized netlist has not been simulated from unknown state
