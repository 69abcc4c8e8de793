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
   * - Coverage and formal proofs are outside CI
     - They join CI once every unit runs at the top level. ``make coverage`` and ``make formal`` run today, and the last coverage run hit all 28 cover points of the test plan
   * - ``top_hard_reset`` does not build in the coverage simulator
     - Its hook waits on ``@(posedge clk iff ...)`` with function calls in the condition, which the coverage simulator rejects. The main simulator runs it, but its seeds add no coverage data and ``make coverage`` exits with an error until the wait is rewritten
   * - Two collision rows have no cover point
     - Controller and host ownership commands in one cycle, and a configuration write beside a running operation, have no cover point yet
   * - Cover points on unit testbenches
     - Twelve points are hit by unit tests only: the five trigger unit points and the five front-end points, because no top-level test drives the antenna inputs or arms a trigger, and ``cover_own_back_to_back`` and ``cover_start_with_irq``, which only ``xbar`` and ``ctl_job`` arrange. The 1,000-trigger test would hit the trigger and front-end points at the top level
   * - Layout covers two units
     - Only ``mbp_ctl`` and ``mbp_xbar`` have been taken through layout. ``mbp_calu`` has more than 40,000 cells and its lane count is fixed in the package, so it cannot yet be laid out at reduced size. No routed netlist has been checked by equivalence, and the synthesized netlist has not been simulated from unknown state
