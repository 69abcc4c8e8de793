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
   * - Later work not yet built
     - SECDED on the banks and the third cluster for Doppler search, items of later work in the requirements, are not built. Radix-4 and mixed-radix transforms, the four-antenna front end with its fractional resampler and the soft-bit demapper are built
   * - DEMAP at step intervals above one cycle is not reached
     - Every MAC stream allows at least one element a cycle and DEMAP has no dump pacing, so a DEMAP always runs with a step interval k of 1, and so does every MAC operation, whose dump pacing is always met at one element a cycle. The specification's DEMAP cycles for k > 1 and the sequencer's rule-5 bits for operations with k > 1 are therefore never exercised at the top level. The model handles any k, and a model self-test forces k > 1. Mutant M075, on the branch of those bits for k = 2, is proved equivalent for this reason
   * - A hand-over behind a DEMAP cannot show a missing rule 5 by its data alone
     - A younger operation without stores retires at most 4 cycles before a DEMAP without start rule 5, but a retire-counter poll, its reaction and the two-cycle ownership hand-over take longer, so the words saved by the DMA would still be complete. ``top_demap_order`` catches a missing rule 5 through the retire-log comparison with the model and the count of held starts (``demap_held``), and mutant M077, which removes the hold, is killed that way
   * - DEMAP keeps the dump-period check
     - A ``POST`` period above 4096 is a configuration error of every operation, so it faults a DEMAP too, although DEMAP never dumps. The specification keeps the rule to treat every operation alike
   * - Two job tests near their wall-clock limit under load
     - ``top_job_chain`` and ``top_job_quiet`` (random-register seeds) take about 390 s under the coverage simulator on a quiet machine, against the 900 s limit of their rows in ``dv/tests/list.txt``. A coverage run on commit ``1e62c3d`` with a load average of 33 to 39 on 8 cores stopped both at the limit, at 97.7% and 93.4% of their cycles, which fails the coverage stage. Run again alone, both passed every check against the model. The limit was not raised
   * - Synthesis margins move between runs
     - Synthesis gives the same netlist for the same inputs, but a change in one unit moves the margins of others by up to about 250 ps, because synthesis leaves some nets of 49 to 122 loads without a buffer tree. Misses of this kind were mended in the RTL each time they appeared (Marbach-BBP Implementation, sections Radix-4 Datapath and Sign-Off at 368.64 MHz). A maximum fan-out in the constraints made the front end miss by up to 257.6 ps and was not taken. The next change of any unit can bring such a miss back, and ``make synth`` must be run on every change
   * - The release whole-block layout misses the slew check and is not proved equal
     - On the release RTL ``make pnr PNR_UNIT=mbp_top`` routes the whole default build with no DRC violation and positive setup and hold slack at both corners, but leaves 136 pins over the slew limit (worst 449 ps against 320 ps) after two runs, and the equivalence check of its routed netlist had not decided. The release is signed off on the 13 unit layouts, which pass every check and are proved equal to their RTL. ``mbp_top`` itself, 110 cells of glue, lies only in the whole-block layout. On the RTL with BFLY4 the whole block passes every check and is proved equal (row of the whole block with BFLY4), but the release RTL was not laid out again. Hold margins of ``mbp_dma_host`` (+2.0 ps) and ``mbp_dma_mbx`` (+4.7 ps) are thin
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
   * - The front-end proof covers two channels with the resampler off
     - ``make formal`` proves for channels 0 and 1 of ``mbp_dfe``, sharing banks under the real arbitration, that every output is stored once at its index and address or flagged as lost, that no two stores enter one bank in one cycle, that the lower channel goes first, the running state, and the next and guard indices. The filter's result and the resampler are cut to free values with the resampler off, so sample values, resampler outputs, channels 2 and 3, the register page (``DFE_STATUS``, ``DFE_LOST``, the overrun interrupt) and a hard reset in mid-run are not part of the proof. The store order of four channels and the guard checks run as assertions in every top-level test, and the tests cover the rest. The trigger unit proof shows that the guard holds the interrupt, not that it releases it
   * - The guard index can fall behind the next index after 2^47 lost outputs
     - The specification states that the guard index is never before the next index. Index comparisons are modulo 2^48 over half the range, so once more than 2^47 outputs are lost behind one output that waits in the output FIFO (about 26 days at full rate) the guard index reads as before it. The proof leaves such traces out by a stated assumption
   * - Resampler enable and tau0 outside reset are undefined
     - ``DFE_RS_CTRL`` and ``DFE_RS_TAU0`` should be written while the channel is in reset, as the specification says for the other channel settings. The resampler takes them when the channel leaves reset, and the reference model stops with an error when a program changes either outside reset, so no test writes them there
   * - The model predicts reset windows from DMA timing without backpressure
     - The testbench needs the cycles of channel resets before the run, and the model computes them ahead of the simulation, when the AXI backpressure is not yet known. A program that waits on a DMA transfer before it releases or stops a channel would therefore get wrong reset windows and expected memory. The four-channel tests start their DMA only after the channel release, and existing tests of the same shape, such as ``top_job_chain``, carry the same limit
   * - The resampler runs in no gate-level test
     - ``make gls`` runs ``top_fe4_fir`` (four channels, shared banks, overruns) on the synthesized netlist, with the resampler off. The tests that run the resampler compare the buffer stores through the store log, which binds to internal names of the channel, so they do not run on the netlist. The resampler's layout and that of the whole front end are proved equal to the RTL by ``make lec``
   * - A stopped channel that is enabled does not hold the interrupt at once
     - A channel that is disabled or in reset and holds no sample is not running, so its triggers do not hold the interrupt. The guard sees an enable or a release from reset 3 cycles after it takes effect, and the first output can be stored 13 cycles after the enable write. An interrupt taken in those 3 cycles, or taken just before the host enables the channel, can therefore make a job late when a trigger is armed on one of the first outputs. ``top_trig_guard_start`` raises the interrupt in each cycle from 3 before to 7 after a controller write that starts a stopped channel, 11 times by an enable with a trigger on the first output and 11 times by a release from reset with ENABLE set and a trigger on the second output, with a handler of about 70 cycles. An interrupt that arrives in the cycle of the write or in the 3 cycles after it is taken and makes the job late by 67 to 79 cycles, and from 4 cycles after the write the guard holds it until the job has ended, in the RTL as in the model. An interrupt that arrives before the write is taken on the write or on an instruction ahead of it, so the write is made again after the handler and the job is on time. An enable or a release by the host is not tested
   * - The circular wrap point sees wraps inside a step only
     - ``cover_circ_wrap`` counts a wrap between two elements of one step. A wrap that falls exactly between two steps of one operation is not counted, because the address generator cannot tell it from a stream continued by the next operation
   * - The ownership collision test checks the in-flight rule on half its commands
     - In ``top_own_collide`` the host's commands that meet the controller's RELEASE also find the bank free, so their SLVERR has a second cause. Only those that meet the controller's CLAIM are refused by the in-flight rule alone
   * - Retires can overtake an operation that stores
     - An operation without stores (SEARCH, or CMAC and MAG2 without dumps) can retire before an earlier operation that stores, because it retires at its last accumulator update. A CMAC or MAG2 of one step right behind a CMUL, COPY or BFLY of one step retires one cycle before it, and right behind a CMAC or MAG2 whose last step completes a dump period three cycles before it (a SEARCH two), so ``VSEQ_RETIRED`` can count the younger operation first. The retire log of ``top_mac_random_2`` holds two such pairs, and the model predicts both. ``top_mac_overtake`` runs each of these pairs, and SEARCH behind element stores, and hands the store bank to the DMA by one TRANSFER made 5 cycles after the retire that a ``VSEQ_RETIRED`` poll waits for, which is the earliest a poll allows, once when the count first moves and once when it counts the younger operation. The DMA saves the rows at once. ``top_mac_overtake_bfly4`` does the same behind a BFLY4 of 2 butterflies, which start rule 5 holds CMAC, MAG2 and SEARCH behind until they retire in its cycle. Every saved row equals the model's result and no store is refused. The DMA reads the bank only after its descriptor fetch, so these two tests show only that the overtaken stores land before the ownership change. ``top_mac_overtake_alu`` hands the bank to the ALU cluster at the same cycles behind every one of these pairs, and a THR with threshold 0 copies the rows of the case into a bank that is saved. The THR is issued once right behind the TRANSFER, so that its first read enters the bank one cycle after the change takes effect, and once queued before the poll behind a CORR that holds it, so that its first read enters in the cycle the change takes effect. That read enters 4 or 5 cycles after the overtaken store when the poll waits for the first retire behind a dump, and 6 or 7 cycles after it otherwise. Every copy equals the saved store rows and the model's result. In a probe with the CORR one step shorter in the case of a CMAC with a dump followed by a CMAC, the first read entered one cycle before the change and was refused, in the RTL as in the model, so no earlier read is possible. A hand-over by the host and operations of more than one step are not tested in that window
   * - ``VSEQ_STATUS.BUSY`` after a fault follows the design
     - The specification was silent on when BUSY falls for an operation that a fault keeps from retiring. The rule now written there (the queue and such operations count up to the fault cycle F, an operation that retires in F+1 up to F+1) was taken from the design's behaviour in ``top_busy_fault`` rather than set beforehand. The model had dropped every operation at F, so it missed BUSY in F+1 when an operation retires in F+1, as the CORR ahead of the THR does by the specification's cycles in the probe of ``top_mac_overtake_alu`` that found the difference. ``top_busy_fault`` reads ``VSEQ_STATUS`` in every cycle from at least F-2 to F+3 for refused reads and stores and configuration errors with zero, one and several operations queued, in both clusters and for BFLY4, and the RTL agrees with the rule in every case. A push dropped in F traps, so its case reads F-2 to F and then from F+5 in the trap handler. A host read of BUSY right after a push is not tested
   * - The MAC datapath test never cuts a BFLY4
     - ``mac_datapath`` runs without faults, so the radix-4 butterflies that a fault leaves in the load path and the datapath are checked only by the top-level fault tests
   * - The ALU cluster is proved unchanged only from a zero start state
     - ``make equiv-base BASE=v1.0`` proves the ALU cluster, whose sequencer and load path the radix-4 work changed, equivalent to release 1.0 at every output from reset, unbounded (Marbach-BBP Implementation, section Radix-4 Datapath). Registers without a reset start at zero in both copies, so other equal start values are not proved. The units outside the cluster that the radix-4 work changed (the address generators, the crossbar's rate rule for paired streams and the controller's decode) are not part of the proof. An earlier bounded check had found the rate of a paired descriptor in a field of the ALU step record, which was fixed before this proof. A planted fault deep in a run leaves the check undecided rather than giving a trace (two of three planted faults), so a failing run has to be traced by a bounded search of its own
   * - The whole block with BFLY4 was seen to meet setup only with the repair on extracted wires
     - ``make pnr PNR_UNIT=mbp_top PNR_CORES=3`` on the RTL of commit ``90e27a6`` (that of ``c171120``) with the release settings routed with no DRC violation and no pin over the slew, capacitance or fan-out limit (worst slew 228.8 ps against 320 ps), but setup failed by 8.3 ps (5 endpoints) at the crossbar's write counters, on paths from ``rst_ni`` through a chain of 30 OR gates. With the repair on extracted wires after detailed route it passes every check, with setup +6.7 ps on ``90e27a6``, +6.2 ps on ``1f37636`` and +65.0 ps on the final RTL of ``bea01db``. ``make lec PNR_UNIT=mbp_top LEC_WALL=7200`` proved the routed netlists of ``90e27a6`` and ``1f37636`` equal (exit 0), but on ``bea01db`` it ended without an answer in two runs (exit 2 after 57 minutes, and after 32 minutes with ``LEC_THREADS=4``; no relation found for 8,900 registers), so the final whole-block layout is not proved equal. The three units whose RTL changed after ``1f37636`` were proved equal alone on ``bea01db``. The final RTL was not laid out without the repair, and the slew violations of the release runs did not occur on this RTL, so the repair was not seen to mend them. The worst setup path of every run starts at ``rst_ni``, which enters the block with 40% of the period taken by the port budget and which synthesis places ahead of the counters' carry chains
   * - Output ports have no slew limit
     - The constraints set no maximum transition on the outputs, so neither the repairs nor the check of ``make pnr`` look at their slew. In the whole-block runs with BFLY4, four (``90e27a6``), ten (``1f37636``) and one (``bea01db``) of the 306 outputs are over 320 ps, the worst at 403.4 ps (``m_axi_araddr_o[15]`` on ``1f37636``), read from the routed database with its extracted parasitics. The requirements set no slew figure at the ports
   * - Interrupt sweeps around precise traps end 8 cycles after the trap
     - ``top_irq_trap`` places the external interrupt, ``top_irq_trap_alu`` the ALU fault interrupt and ``top_irq_trap_mac`` the MAC fault interrupt in each cycle from 4 before to 8 after the execute cycle of each kind of precise trap, and the ALU fault interrupt also from 30 to 37 cycles after a divide enters execute. A stale arm reaches the controller at most 4 cycles after the arming store, so from 4 cycles after the trap on the external interrupt comes from MAC_FAULT, enabled in ``EVT_IRQ_EN_CTL``. Later arrivals in the handler and an MRET that meets a newly arrived interrupt are covered only at the handler lengths of these programs. The MAC fault meets the ALU fault only around a divide, which holds both to its end, and in the ALU fault handler, never at an instruction that traps. The model does not raise ALU_FAULT in ``EVT_IRQ_STATUS``, so ALU_FAULT is not used as an external source and the ALU sweep loads ``VSEQ_STATUS`` instead of the interrupt status
   * - A dropped push meets the external interrupt only after its execute cycle
     - An interrupt taken from 3 cycles before to the execute cycle of a push in the fault cycle delays the push past that cycle, so it then traps on the faulted check in execute instead of being dropped. ``top_irq_trap_alu`` covers both outcomes, and the drop meets the external interrupt in each cycle from its memory stage to 7 cycles after it. Only a configuration write is dropped in that sweep, and only in the ALU cluster
   * - The front-end store log records presented steps
     - The store log of the front-end tests (``mbp_dfe_trace``) writes the step that a channel presents to its bank, not the write that the crossbar accepts, so ``--compare-stores`` passes when a store is refused. A lost output is caught by the saved memory image and the bound checks of the channel, as in ``top_xbar_take_dma`` and ``top_xbar_take_alu``
   * - DMA descriptors open only on an idle address channel
     - A descriptor's first burst is planned only while no earlier request of its direction is queued or waiting, and for a LOAD while no descriptor fetch is due, so that its first request follows by exactly 2 cycles. Back-to-back descriptors of one row therefore start at least 4 cycles apart, and a list of short descriptors that change direction has at most 2 descriptors fetched ahead, as the specification states. Long lists keep 1 row a cycle (``dma_throughput``). The deadline by which a descriptor's bank must be owned is tested well ahead of it in ``top_dma_edges`` and across it in ``dma_start``, and the ABORT's strobe rule is not checked in ``top_dma_edges``, whose abort phase presents no write request before m+2
   * - WFI resumes are tested at few arrival cycles
     - ``top_irq_wfi`` ends a wait with ``mstatus.MIE`` at 0 by an interrupt pending before the WFI, one raised just before it, a host doorbell during the wait and an ALU fault in the first cycle of the wait. The host doorbell's cycle is taken from the testbench's log, so the test checks the resume relative to the host write rather than the write's own timing
