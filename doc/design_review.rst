=========================
Marbach-BBP Design Review
=========================

.. sectnum::

Findings
========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second reading of the plan added the cases
R2-1 to R2-5. Rows D-1 and later were found in the design after that
review. Each row below gives the failing case, its severity, the fix that
the design carries and the test or run that covers it. A test that is not
yet written is marked as such. Every named test runs in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 7 33 7 30 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A vector instruction waits in execute on a full queue when the cluster faults and drops its queue. The controller hangs, or the instruction enters a dropped queue and runs on stale descriptors.
     - High
     - The faulted check repeats in every cycle of the wait and in the push cycle, and turns the waiting instruction into an illegal-instruction trap. A faulted queue takes no writes.
     - top_alu_fault (queue full and one waiting, trap PC, no hang), top_alu_drop (push and fault in one cycle, no write after the fault), ctl_model_vector (fault during the wait and in the push cycle)
   * - DR-02
     - Correlate with 8 codes, unit stride and dump period 4 makes 8 results per cycle against a 4-sample S port, and a 2-element instruction's dump meets the next instruction's stores on S.
     - High
     - The element rate is lowered at start so that dumps fit the S stream. The start rule waits for pending stores on the S port.
     - top_alu_corr (dump periods 4, 8 and 16 with 8 codes, one and two streams, a 2-element dump followed by a store operation), alu_cluster
   * - DR-03
     - A trigger's exact sample is lost to an overrun, so an equality match never fires, and near the 48-bit wrap a future index looks stale.
     - High
     - A trigger fires on the first stored index at or after its own and sets a missed flag when later. Index comparisons are modulo 2^48 over half the range.
     - evt_directed (an overrun gap across a trigger index, a counter preset near 2^48 - 1), top_job_chain (triggers missed across a front-end overrun, a counter preset at 2^48 - 8192 that wraps)
   * - DR-04
     - A controller interrupt lands in the 9-cycle start window or during a job and shifts every later retire.
     - High
     - Interrupts are held from a job start to the WFI that ends the job. A job start wins over a same-cycle interrupt.
     - ctl_job (interrupt held by a job, job start and interrupt in one cycle), top_job_chain (1,100 on-time jobs with DMA_DONE interrupts taken between them, every start exactly 9 cycles after its sample)
   * - DR-05
     - An accumulation chained over many instructions wraps the 32-bit ALU accumulator silently.
     - Medium
     - ALU accumulators saturate at 32 bits with a sticky overflow flag.
     - top_alu_corr (saturation across operations, sticky flag), alu_datapath
   * - DR-06
     - Context writes and bank hand-offs are not queued, so a hand-off while a queued instruction uses the bank corrupts or faults it, and the controller cannot wait for a retire.
     - High
     - The controller polls the retire counter before a hand-off. A queued instruction's first bank request is at least two cycles after every earlier store's memory stage.
     - top_alu_fault (transfer right before a vector instruction, first read two cycles after the store)
   * - DR-07
     - A job that hands a bank to or from the DMA waits on AXI timing.
     - High
     - Programs never wait on the DMA inside a job. A bank taken back from the DMA while its descriptor is incomplete faults the list at that change (see R2-3).
     - dma_bank_lost, dma_cex_1, top_dma_lists (bank taken from the DMA mid-list), top_job_chain (a DMA SAVE loop under AXI backpressure beside the jobs, which never wait on it)
   * - DR-08
     - Six peak searches queued back to back overwrite the single maximum register.
     - Medium
     - The maximum and index enter an 8-entry result FIFO at each search retire. Overflow drops the push and sets a sticky flag.
     - top_mac_search (ten searches queued back to back, then a push into the full FIFO with its flag and MAC_FIFO interrupt)
   * - DR-09
     - Broadcast lane k held A[n-k], so lags were stored in reverse order within a group and the earliest-index rule disagreed with argmax.
     - Medium
     - Lane k holds A[n-7+k], so accumulator j of lane k is lag 8j+k.
     - alu_datapath and top_alu_corr (broadcast lag order), top_uc3_search (SEARCH peaks equal numpy argmax, also on two equal-power paths on adjacent lags)
   * - DR-10
     - Against a bank-parallel program with 8 staggered contexts, broadcast reads (N+63)/(8(N+7)) per output, above 1/8.
     - Medium
     - The target is measured against a bank-parallel correlation that reads each lag's window, and the staggered figure is reported beside it.
     - top_uc3_search (bank reads per output from the bank read counters: broadcast 4.98, bank-parallel over each lag's window 256, staggered contexts 32.9)
   * - DR-11
     - With one bank per front-end channel a cluster holds the live buffer at most 6/7 of the time, and the output FIFO would need hundreds of entries.
     - High
     - Each channel writes two power-of-two segments in a pair of banks alternately. The FIFO covers hand-over cycles only.
     - top_dfe_fir (the ALU cluster takes each filled segment and hands the bank pair back every segment, every sample stored once at its index, a late hand-back that overruns), dfe_channel
   * - DR-12
     - Release then claim takes 3 to 4 cycles on a single-issue controller.
     - Medium
     - One transfer command names the bank, the current owner and the new owner and takes effect exactly two cycles after its store.
     - xbar (reconnect to a draining bank), xbar_cex_2
   * - DR-13
     - 4,096 full-scale MAC products saturate the 40-bit accumulator on ordinary data.
     - Medium
     - A per-instruction product shift of 0 to 4 bits before accumulation.
     - top_mac_sat (4096 elements at -6 dBFS, overflow flag with shift 0, exact with shift 2)
   * - DR-14
     - With the add before the twiddle multiply about 1.3% of -6 dBFS transforms fall below 55 dB SQNR.
     - Medium
     - The twiddle multiply comes before the butterfly add (decimation in time).
     - top_mac_fft (1024-point transforms at -6 dBFS, bit-exact against the model, minimum SQNR 58.5 dB against a 55 dB target)
   * - R2-1
     - An interrupt taken between jobs, a few cycles before a trigger sample, runs its handler past the start window, so the job starts late by an amount that depends on AXI backpressure.
     - High
     - The external interrupt is taken only while every armed trigger's index is more than ``EVT_GUARD`` samples ahead of its channel. Handlers must return to WFI within the guard.
     - evt_directed and evt_random (guard against armed triggers near and far), top_job_chain (the DMA_DONE interrupt held by the guard and by fired triggers until their jobs start)
   * - R2-2
     - A cluster fault while the job polls that cluster's retire counter leaves the loop waiting forever, because interrupts are held until the job's WFI.
     - High
     - Cluster fault interrupts are never held by a job and are taken at a latency that follows from the program.
     - top_alu_fault (fault during a retire-counter poll reaches its handler)
   * - R2-3
     - A bank taken back from the DMA before its AXI read data arrives is later lent again, and the stale beats are written without any fault.
     - High
     - The DMA faults at the ownership change that takes the bank of an incomplete descriptor, discards later read beats and sends the write beats first presented from the second cycle after the fault with strobes low.
     - dma_bank_lost, dma_cex_1, dma_cex_2, top_dma_lists
   * - R2-4
     - A SAVE followed by a LOAD of the same rows lets the LOAD's read data overwrite rows that the SAVE has not yet read.
     - High
     - When consecutive descriptors differ in direction, the second's data transfers start after the first has completed.
     - dma_order
   * - R2-5
     - Despread with 8 codes, dump period 4 and a store stride of 4 produces results twice as fast as one sub-block can take them, and half are lost.
     - High
     - The element rate counts the S stream's own rate and may drop to 1/2, 1/4, 1/8 or 1/16 elements per cycle.
     - top_alu_stride (512 elements, 8 codes, P = 4, S stride 4, all 1,024 results stored), alu_cluster
   * - D-1
     - A channel that is disabled but out of reset still stores the samples it holds, and these fire triggers. The interrupt guard ignored the channel once it was disabled, so an interrupt taken just before such a store made the job start late.
     - High
     - The channel counts as running for the guard while it holds an input or output that is neither stored nor lost, and in the cycle in which an output enters its bank.
     - top_trig_guard_disable (trigger on the last output waiting behind a held bank, TRIG_STALE pending while it is stored, job 9 cycles after the sample), and the running assertions of the channel checker in every front-end test

Radix-4 and mixed-radix transforms
==================================

The plan of the radix-4 butterfly (BFLY4) and the paired stream mode was
reviewed once, before design work, by a reviewer who had only the
requirements, the plan and the specification's radix-2 butterfly and
element-rate rules. The findings and the tests that cover them are given
in the table below.

.. list-table::
   :header-rows: 1
   :widths: 7 33 7 30 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-15
     - The last stage of a 16-point transform (BFLY4, two butterflies) is followed by a SEARCH on another bank. Every start condition holds after the BFLY4's last read step, so the SEARCH takes lanes 0 to 3 while the second butterfly of the last pair still needs them, and a short operation behind the BFLY4 can retire before it.
     - High
     - The sequencer counts a BFLY4's last element group one cycle after its last read step for every following operation but a BFLY4. Every depth-based rule uses each operation's own depth, and an operation behind a BFLY4 does not retire before it.
     - top_mac_bfly4_seq (a BFLY4 followed at once by SEARCH, CMAC, MAG2, COPY and BFLY on other banks, and a hand-over to the DMA by a retire-counter poll), top_mac_bfly4_hold (faults while an operation is held behind a BFLY4)
   * - DR-16
     - For N = 16 at stage 0, x[1] and x[9] arrive in cycle c and butterfly 1 is formed in c+2, so a register that holds one cycle's samples for one cycle has lost them.
     - Medium
     - The x0 and x2 of the first step of a pair are held for two cycles.
     - top_mac_fft4_sizes (16 points), top_mac_fft4 (every stage of 1,024 points), mac_datapath
   * - DR-17
     - The twiddle reads per cycle were left open, so the ROM could have been sized for two reads a cycle.
     - Medium
     - One butterfly per cycle reads W(k), W(2k) and W(3k), three reads a cycle.
     - top_mac_bfly4_edge, top_mac_bfly4_random_1, top_mac_bfly4_random_2 (random stages), ``make synth`` of the MAC cluster
   * - DR-18
     - A mixed-radix program that rewrites only the bank fields of its descriptors runs its BFLY stage on paired streams and gets a wrong result with no fault. Paired A and B with different J, and an odd butterfly count, also passed.
     - Medium
     - Only BFLY4 takes paired streams. BFLY4 needs paired A and B with equal J, an S stream of 4 elements per cycle, an even count and a stage of at most 8. Anything else is a configuration error.
     - top_mac_bfly4_fault (each configuration error with its fault, PC and no store), top_mac_paired_cont (refused first steps that continue a paired stream)
   * - DR-19
     - The plan gave every stage as two operations of N/8 butterflies, which is wrong for the radix-2 stage of a mixed-radix transform.
     - Low
     - A BFLY stage is two operations of N/4 butterflies, and it comes first in a mixed-radix transform.
     - top_mac_fft4_sizes (32, 128 and 512 points, bit-exact, SQNR reported)
   * - DR-20
     - Two chained carry-propagate adds across lanes take some 2.2 ns of the 2.713 ns period.
     - Low
     - The 4-point DFT takes a pipeline stage of its own, and the BFLY4 depth in the specification counts it.
     - ``make synth`` (MAC datapath met), ``make pnr PNR_UNIT=mbp_cmac``

Four-antenna front end with a fractional resampler
===================================================

The plan of the four-channel front end, its fractional resampler, the
shared banks and the new guard index was reviewed once, before design work,
by a reviewer who had only the requirements, the plan and the
specification's front-end and trigger sections. The reviewer checked the
interpolation figures of the cubic and stepped the store cases through a
small simulation of the planned scheduler. The findings and the tests that
cover them are given in the table below, followed by two found while the
feature was built.

.. list-table::
   :header-rows: 1
   :widths: 7 33 7 30 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-21
     - Decimation 1 with an ADC 5 ppm slow needs r = 1 - 5e-6, but r = 1 + STEP / 2^32 cannot go below 1, so the index time drifts by about 300 samples a second and an offset that changes sign cannot be followed.
     - High
     - r = 1/2 + STEP / 2^32, so r lies in [0.5, 1.5) with r = 1 in the middle. A filter output can then complete two outputs, and the two multipliers of a channel make the 12 products of two outputs in its 6 cycles.
     - top_fe4_resamp (r just below and just above 1, r = 1/2, r near 3/2, decimation 8), top_fe4_step (a write that crosses r = 1, a group write to three lockstep channels), dfe_resamp (filter outputs 6 cycles apart at r = 1/2)
   * - DR-22
     - Channels 0 to 2 at decimation 2 and channel 3 at decimation 1 share a bank. Channel 3's sample waits 3 cycles and its next sample is stored 3 cycles later, so a guard that compared triggers with the stored index released the interrupt too late for the handler bound.
     - High
     - The guard compares triggers with the guard index, which counts an output that waits in the output FIFO as passed, and the handler bound is s x ``EVT_GUARD`` - 10 for the channel's shortest output spacing s. The stale and fire rules keep the stored index.
     - top_fe4_guard (channel 3 waits 3 cycles, handler at the bound), top_fe4_guard_backlog (sweep after a hand-over backlog)
   * - DR-23
     - With two store lanes shared by four channels, channels 0 and 1 draining hand-over backlogs took both lanes for 9 cycles, so channel 3 lost a sample that its own FIFO would have absorbed.
     - Medium
     - Each channel keeps a crossbar port of its own (FE2 and FE3 are added). An output waits only when several channels meet on one bank in one cycle, lowest channel first.
     - top_fe4_shared (four channels in lockstep on one bank pair with hand-overs), top_fe4_shared_decim (decimations 1 to 8 on one bank), top_fe4_shared_backlog (backlogs on two banks while the others run)
   * - DR-24
     - tau(n) = tau0 + n r over the sample index fails when ``DFE_COUNT`` starts at a large value, continues after a channel reset, wraps at 2^48, or after any STEP write.
     - Medium
     - tau is counted over the outputs since the channel left reset, tau(k+1) = tau(k) + r with the ratio in effect, and the index is n0 + k.
     - top_fe4_wrap (counters near 2^48 - 1 with the resampler on, a reset that continues the index, a trigger across the wrap)
   * - DR-25
     - At r = 1.5 one filter output in three completes no resampler output. Under the release 1.0 hold rule such an output is never stored or lost, so a disabled channel counts as running forever and holds the interrupt.
     - Medium
     - A resampler output is held from its start until it is stored or lost. Filter outputs that complete none, or wait in the delay line, are not held.
     - top_fe4_disable (a channel near r = 1.5 disabled with a trigger near its index)
   * - DR-26
     - The plan called the branch filters adds and shifts, gave a range down to a sixteenth of the antenna rate, and avoided waits with bases that differ modulo 4, against the row alignment of the DMA and of circular streams.
     - Low
     - The scaling by 1/6 is one constant multiply, the range is twice to a twelfth of the antenna rate, and lockstep channels on one bank store in consecutive cycles.
     - top_fe4_shared (stores of one index in four consecutive cycles), ``make synth`` of the front end
   * - DR-27
     - For QPSK with w = 1 the max-log value w (D1 - D0) is 120 for a = 3 and x.I = 10, 240 for x.I = 20 and 200 for a = 5 and x.I = 10, so it is not a fixed sum of w x.I and w a, and at 64QAM it reaches 51 bits.
     - High
     - The LLR is w (D1 - D0) / (4a), an exact integer because every level is an odd multiple of a. Each term is c1 w v + c2 w a with abs(c1) <= 4 and abs(c2) <= 12 and fits 34 bits, and a = 0 is a configuration error.
     - test_demap (model self-tests of every term against the exhaustive search of demap_brute.py, a = 1 and 32767, every shift), top_demap_arith (a = 1 and a = 32767 with full-scale x and w, every breakpoint, saturation at both ends), mac_datapath (DEMAP cases against its own search), top_demap_fault (a = 0)
   * - DR-28
     - 3GPP BPSK points lie at plus and minus (a, a). For x = (-100, 300), a = 1000 and w = 1 the true LLR is positive, but a term in x.I alone is negative.
     - High
     - BPSK has the single term w x.I + w x.Q.
     - top_demap_arith (that symbol, and BPSK symbols in every quadrant, against the exhaustive search and NumPy's nearest point)
   * - DR-29
     - The plan said retires stay in program order, but release 1.0 already lets a CMAC without dumps retire before an earlier CMUL. Enforcing program order would change release 1.0 cycles, and without a rule a younger operation can overtake a deep DEMAP, so a retire-counter poll hands over the LLR buffer too early.
     - Medium
     - Start rule 5, which holds a younger operation behind an unretired BFLY4, also holds it behind an unretired DEMAP. The specification no longer claims program order for other retires.
     - top_demap_order (DEMAP followed at once by CMAC, MAG2, SEARCH and CMUL, DEMAP after and before BFLY4, six hand-overs to the DMA after a retire poll with every LLR word in the saved rows, 12 starts held by rule 5)
   * - DR-30
     - After a transform ends on a BFLY4 stage, the B stream stays PAIRED. A following DEMAP with a constant weight does not use B, but the plan faulted any PAIRED A or B.
     - Low
     - Only the A stream, and the B stream when it supplies the weight, are checked.
     - top_demap_fault (PAIRED A and PAIRED B with B weights fault with cause CONFIG, PAIRED B with a constant weight runs), top_demap_arith (constant weight with B PAIRED)
   * - D-2
     - The planned slots of the resampler's two multipliers (first output in f+1, f+3, f+5, second in f+4, f+6, f+8) put two products on one multiplier when filter outputs arrive 7 cycles apart and the earlier completes two outputs.
     - Medium
     - The second output's products run in f+2, f+4 and f+6, and its result waits for its ready cycle, so a filter output uses the multipliers in f+1 to f+6 only. A checker asserts that no two products share a cycle.
     - dfe_resamp (irregular filter-output spacing), the resampler checker in every top-level test
   * - D-3
     - A guard index equal to the stored index in every store cycle steps back while a backlog drains, so a handler at the bound let the interrupt in and a job started late.
     - Medium
     - In a store cycle the guard index is the stored index only when no output waits in the output FIFO.
     - top_fe4_guard_backlog
