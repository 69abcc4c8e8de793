==========================
Marbach-BBP Known Issues
==========================

.. sectnum::

Open items
==========

Every unit is built and runs in ``mbp_top``, and every test of
``dv/tests/list.txt`` passes in ``make test``. The table below lists every
missed target, every check that is missing or limited and every weakness
found by a test, a probe or by reading the design, each with its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Synthesis margins move from run to run
     - ``make synth`` and ``make synth SYNTH_BUILD=min`` meet 2.713 ns in every unit at commit ``e33cf69`` (worst slack +60.0 ps and +129.6 ps). Synthesis trades spare slack for area, so a unit's netlist timing moves when other units change. Runs of unchanged RTL moved by up to 200 ps in earlier landings, and one run of an unchanged sequencer missed by 25.4 ps. The layouts are the figures that count for the release
   * - The whole-block layout misses the slew check and is not proved equal
     - ``make pnr PNR_UNIT=mbp_top`` routes the whole default build with no DRC violation and positive setup and hold slack at both corners, but leaves 136 pins over the slew limit (worst 449 ps against 320 ps) after two runs, and the equivalence check of its routed netlist had not decided. The release is signed off on the 13 unit layouts, which pass every check and are proved equal to their RTL. ``mbp_top`` itself, 110 cells of glue, lies only in the whole-block layout. Hold margins of ``mbp_dma_host`` (+2.0 ps) and ``mbp_dma_mbx`` (+4.7 ps) are thin
   * - Gate-level run without delays or bound checks
     - ``make gls`` runs the synthesized netlist with zero delay and no timing checks. The commit and retire comparisons and the assertions bound into the units need RTL names, so on the netlist the tests rely on the programs' own checks, the memory comparison with the model, the port checkers and the known-output check. The job tests and ``top_hard_reset`` have not been run on the netlist. Synthesis turns register bits that never change into constants (1,067 in the run of the implementation chapter), so the start from unknown values cannot expose a missing reset on those
   * - ISA reference skips programs that read platform state
     - Spike runs a second link of each program with the code moved to 0x8000_0000. It checks ``ctl_smoke``, ``ctl_alu``, ``ctl_priv``, ``ctl_random1`` to ``ctl_random3``, ``ctlt_branch`` and ``ctlt_muldiv``. The other 18 controller programs read counters, ``marchid``, the register region, the testbench page or the hardware loop CSRs, issue vector instructions or wait for interrupts and jobs that the testbench times. Spike models none of these as the block does, so those programs are checked against the reference model only (the list is in Tools of the Marbach-BBP flow, section 7). A Spike value larger by the link offset is accepted as a moved code address on a jump's link, on a CSR read and on any result, store or load whose operand or memory holds such an address, so a fault there that sets only bit 31 of a small result is caught by the model comparison alone
   * - Random start state checks only the named modules
     - Each test starts the registers and memories of its design unit random (``random_init=``) on one seed, and the testbench models keep their four-state start. No flop was exposed by the random starts. A deliberately unreset ``in_job_q`` of the controller failed the four-state seeds of ``ctl_irq`` and ``ctl_model_irq`` but passed their random seeds, so both starts are kept. No test reads the job state right after a reset
   * - Accumulators cleared through their clears
     - The ALU and MAC accumulators have no reset of their own. Their registered clears are held during reset, so they are zero from the first cycle after a hard or core reset. Random programs whose first accumulation had no CLR found the missing clear, and ``top_mac_core_reset`` and the random MAC programs now cover it
   * - Reset checks look inside the block
     - The port-level reset checker, ``top_hard_reset`` and ``top_dma_abort`` take the core reset, ``DMA_STATUS.BUSY``, the DMA page writes and ``VSEQ_STATUS.BUSY`` from internal signals rather than from host reads, so they follow those signals' names. The front-end buffer-write log of the front-end tests binds to internal names of the channel in the same way
   * - Hard reset test checks part of its run against the model
     - ``top_hard_reset`` checks the first-cycle accesses, the reset values and a full second run against the model, and memory written by the cut run is discarded, as the specification leaves it undefined
   * - DMA aborts are checked against the testbench's AXI log
     - The model covers the DMA's memory effects and not its timing, so for ``top_dma_abort`` it takes the cycle of every AXI handshake and the end of every list from the testbench's log, and decides from them and the specification which rows an abort lets through. The specification was silent on the cycle of the cut, and the rule now written there (one cycle before the ABORT write) was taken from the design's behaviour in this test rather than set beforehand. The bank images reach the comparison through a SAVE by the DMA itself at the end of the program, the end of a list comes from BUSY inside the block, and an error response before an abort's cut is outside the model
   * - DMA timing in the job tests comes from the testbench
     - The reference model does not cover DMA timing, so ``top_job_chain`` takes the DMA_DONE cycles from the testbench's log of AXI write responses. That log is stimulus timing rather than a design output
   * - MAC model shared by the unit testbench
     - The MAC datapath testbench (``mac_datapath``) takes its expected values from the same reference model as the top-level tests, and it feeds the load path from the step records itself instead of running the sequencer and the banks. Where the model and the RTL share a reading of the specification, agreement does not prove that reading right. The exact-fraction and ``numpy.fft`` checks of the model are the independent ones. Its BFLY4 expected values come from an exact-integer implementation in the case generator, written from the specification apart from the reference model, which has no BFLY4 yet
   * - Transform cycles include the pipeline fill
     - ``top_mac_fft`` takes 3,669 cycles per 1,024-point transform against 10 x 256 + 1,024 = 3,584 cycles of stage and reorder work. The 85 further cycles are the fill of each operation, mostly 8 cycles at each of the 9 stage boundaries
   * - Use-case 3 reference programs
     - The bank-parallel figures are measured on 64 lags (256 and 32.9 reads per output), and the staggered-context program correlates each lag over N + 7 chips, so it serves only as a read-count reference. The search itself runs over 1,024 lags in broadcast mode
   * - The front-end proof covers one channel's store path
     - ``make formal`` proves for one channel that every output is stored once at its index and address or flagged as lost, and the running state that the channel reports to the trigger unit. The filter's result is left free, so sample values are not proved, and the register page (``DFE_STATUS``, ``DFE_LOST``, the overrun interrupt), the next index sent to the trigger unit, a hard reset in mid-run and two channels naming one bank are not part of the proof. The tests cover these
   * - A stopped channel that is enabled does not hold the interrupt at once
     - A channel that is disabled or in reset and holds no sample is not running, so its triggers do not hold the interrupt. The guard sees an enable or a release from reset 3 cycles after it takes effect, and the first output can be stored 13 cycles after the enable write. An interrupt taken in those 3 cycles, or taken just before the host enables the channel, can therefore make a job late when a trigger is armed on one of the first outputs. This was found by reading the design and has no test
   * - The circular wrap point sees wraps inside a step only
     - ``cover_circ_wrap`` counts a wrap between two elements of one step. A wrap that falls exactly between two steps of one operation is not counted, because the address generator cannot tell it from a stream continued by the next operation
   * - The ownership collision test checks the in-flight rule on half its commands
     - In ``top_own_collide`` the host's commands that meet the controller's RELEASE also find the bank free, so their SLVERR has a second cause. Only those that meet the controller's CLAIM are refused by the in-flight rule alone
   * - Retires can overtake an operation that stores
     - An operation without stores (SEARCH, or CMAC and MAG2 without dumps) can retire before an earlier operation that stores, because it retires at its last accumulator update. A MAG2 of one step right behind a CMUL of one step retires one cycle before it, and one right behind a CMAC or MAG2 whose last step completes a dump period up to three cycles before it, so ``VSEQ_RETIRED`` can count the younger operation first. The retire log of ``top_mac_random_2`` holds two such pairs, and the model predicts both. A poll of ``VSEQ_RETIRED`` sees the count one cycle after it moves, and by the controller timing the ownership command that such a poll releases takes effect several cycles later, after the overtaken results have landed. This was worked out from the timing tables and no test hands over a bank in that window. Behind a BFLY4, whose results come two cycles later, an operation is held at its start until it cannot retire first
   * - The MAC datapath test never cuts a BFLY4
     - ``mac_datapath`` runs without faults, so the radix-4 butterflies that a fault leaves in the load path and the datapath are checked only by the top-level fault tests
   * - The ALU cluster is proved unchanged only from a zero start state
     - ``make equiv-base BASE=v1.0`` proves the ALU cluster, whose sequencer and load path the radix-4 work changed, equivalent to release 1.0 at every output from reset, unbounded (Marbach-BBP Implementation, section Radix-4 Datapath). Registers without a reset start at zero in both copies, so other equal start values are not proved. The units outside the cluster that the radix-4 work changed (the address generators, the crossbar's rate rule for paired streams and the controller's decode) are not part of the proof. An earlier bounded check had found the rate of a paired descriptor in a field of the ALU step record, which was fixed before this proof. A planted fault deep in a run leaves the check undecided rather than giving a trace (two of three planted faults), so a failing run has to be traced by a bounded search of its own
   * - The minimal build with BFLY4 misses the clock in the controller
     - ``make synth SYNTH_BUILD=min`` on commit ``c171120`` gives -73.6 ps (9 failing endpoints) from the controller's register-bus request to ``mtval`` of the memory stage, a path that met with +159.4 ps in the release run. The controller changed only in its operation decode, and this path has moved by more than 200 ps between runs of other RTL. No fix was tried yet. The default build meets with +119.1 ps
   * - The whole block with BFLY4 was not laid out
     - The six units that the radix-4 work changed or that hold a changed module (``mbp_mac_cluster``, ``mbp_cmac``, ``mbp_mem``, ``mbp_xbar``, ``mbp_alu_cluster`` and ``mbp_ctl``) were laid out and proved equal on the merged RTL. The whole-block layout was run only on the release RTL
   * - The twiddle ROM holds entries that no operation reads
     - The ROM gives W(k) for every k up to 767, as the specification states, but above 511 only the multiples of 3 are read (W(3k) of BFLY4), so 170 entries are never read. They cost area and show as 170 unhit lines in ``make coverage``, which still meets its gate with 96.1%
