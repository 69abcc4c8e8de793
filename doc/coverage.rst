==========================
Marbach-BBP Code Coverage
==========================

.. sectnum::

Measurement
===========

Line and branch coverage of the RTL is measured by the coverage simulator
with ``make coverage``. Every testbench of the test list is built with line
and user coverage counters, every listed test runs on its listed seeds, and
the data of the passing seeds are merged into one data file. The figures
count the files under ``rtl/`` only. Testbenches, bound checkers and macro
models are left out. The tool that runs the step is named in
``tools/README.rst``.

The simulator places one line point on each block of statements and one
branch point on each arm of an ``if`` and of a conditional operator. A line
counts as covered when a point on it was hit. Case items are counted as
lines. Expression and toggle coverage are not measured.

The rules of the measurement are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Rule
   * - Target
     - 90% of the RTL lines and 90% of the RTL branches, taken over all files
       of ``rtl/`` together
   * - Gate
     - Printed on every run and enforced only with ``COVERAGE_GATE=1``
   * - Failed seeds
     - Not counted. A failure that is not a known issue fails the target, as
       in ``make test``
   * - Missing data
     - A passing seed without a data file, a data file that cannot be read or
       a source edited during the run fails the target
   * - Exclusions
     - Listed with a reason in ``dv/coverage/exclusions``, each matched to
       exactly one source line by its text
   * - Cover points
     - Every labelled cover property in the sources of
       ``dv/tb/mbp_top_tb.f`` must be hit by a passing seed when the gate is
       enforced. A point that no passing seed elaborates counts as not hit

The summary (``summary.txt``) and the uncovered line ranges and branches
(``holes.txt``) are written to ``build/coverage/``.

Cover points
============

The test plan's corner cases, the key event of each use case and every
row of the specification's collision table are written as cover
properties. They are placed in checker modules under ``dv/bind`` (the
``*_cover.sv`` files), which the bind files of each unit attach to the RTL.
The unit testbenches bind the same modules, so a point counts when any
passing seed of the test list hits it. The summary lists every point that
is not hit, and ``COVERAGE_GATE=1`` fails the run on such a point.

Each point is one expression or a short sequence on the ports of a unit
and the internal signals named in its bind file. The following table lists
the points, the event that each one shows and the tests that hit it in a
run on commit ``a57205b``. The run given under Results hit every point
again, and its lists of tests were not copied into the table.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Point
     - Event
     - Hit by
   * - ``cover_len_2``
     - An operation of 2 elements starts
     - ``top_alu_corr``, ``top_alu_ops``, ``alu_cluster`` and 12 more
   * - ``cover_len_4096``
     - An operation of 4,096 elements starts
     - ``top_alu_corr``, ``top_alu_drop``, ``alu_cluster`` and 17 more
   * - ``cover_circ_wrap``
     - Two elements of one step of a circular stream lie on both sides of the buffer end, so the buffer wraps inside an operation
     - ``top_dfe_circ``, ``xbar``
   * - ``cover_reconnect_draining``
     - Read data of the old owner returns in the first cycle of a bank's new owner
     - ``top_alu_drop``, ``top_cgen_fault``, ``xbar`` and 4 more
   * - ``cover_trig_at_job_end``
     - A trigger fires in the cycle the WFI that ends a job retires, which is the job's last instruction
     - ``top_trig_arm_store``
   * - ``cover_jump_mid_vector``
     - A phase jump lands on a context in a cycle in which a step of the running operation advances that context
     - ``top_cgen_jump``, ``cgen_jump``
   * - ``cover_job_on_time``
     - A trigger starts its job 4 cycles after its fire, 9 cycles from the sample to the job's first instruction
     - ``evt_directed``, ``evt_random``
   * - ``cover_fe_overrun``
     - A front-end channel raises an overrun
     - ``dfe_channel``
   * - ``cover_fir_store_d1``
     - A filter output at decimation 1 is written, its bank taking the step without a refusal
     - ``top_dfe_fir``, ``top_trig_arm_store``, ``dfe_channel`` and 1 more
   * - ``cover_fir_store_d2``
     - The same at decimation 2
     - ``top_dfe_fir``, ``dfe_channel``
   * - ``cover_fir_store_d4``
     - The same at decimation 4
     - ``top_dfe_fir``, ``dfe_channel``
   * - ``cover_fir_store_d8``
     - The same at decimation 8
     - ``top_dfe_fir``, ``top_dfe_circ``, ``dfe_channel``
   * - ``cover_bank_meet_two``
     - Two front-end channels ask for one bank in one cycle
     - ``top_fe4_fir``, ``top_fe4_shared``, ``top_fe4_shared_backlog`` and 2 more
   * - ``cover_bank_meet_four``
     - All four channels ask for one bank in one cycle
     - ``top_fe4_shared``, ``top_fe4_guard``
   * - ``cover_wait_after_backlog``
     - A channel whose outputs queued while FE did not hold their bank waits, once the bank is back, for a lower-numbered channel on it
     - ``top_fe4_fir``, ``top_fe4_shared_backlog``
   * - ``cover_rs_complete_none``
     - A filter output completes no resampler output
     - ``top_fe4_resamp``, ``top_fe4_step``
   * - ``cover_rs_complete_two``
     - A filter output completes two resampler outputs, which start 3 cycles apart
     - ``top_fe4_resamp``, ``top_fe4_step``
   * - ``cover_step_write_running``
     - A ``DFE_RS_STEP`` write, to the channel's own register or through ``DFE_GROUP_STEP``, reaches an enabled channel out of reset with its resampler on
     - ``top_fe4_step``
   * - ``cover_group_ctrl_write``
     - A ``DFE_GROUP_CTRL`` write is made
     - ``top_fe4_fir``, ``top_fe4_resamp``, ``top_fe4_shared`` and 3 more
   * - ``cover_guard_hold_waiting``
     - The guard holds the interrupt two cycles after it saw an armed trigger that lies within ``EVT_GUARD`` of its running channel's guard index but more than ``EVT_GUARD`` ahead of its next index, which happens only while outputs wait in the output FIFO
     - ``top_fe4_guard``
   * - ``cover_bfly_stage``
     - A butterfly element leaves the MAC pipeline
     - ``top_mac_fft``, ``top_mac_ops``, ``mac_datapath`` and 5 more
   * - ``cover_search_push_full``
     - A peak search pushes into a full result FIFO
     - ``top_mac_clear``, ``top_mac_core_reset``, ``mac_datapath`` and 1 more
   * - ``cover_corr_ctx_one``
     - CORR on context codes in ONE load mode
     - ``top_cgen_codes``, ``top_cgen_fault`` and 8 more
   * - ``cover_corr_ctx_two``
     - CORR on context codes in TWO load mode
     - ``top_cgen_codes``, ``top_cgen_jump`` and 4 more
   * - ``cover_corr_ctx_bcast``
     - CORR on context codes in broadcast load mode
     - ``top_cgen_codes``, ``top_cgen_jump`` and 5 more
   * - ``cover_bcast_dump``
     - A broadcast correlation step dumps its accumulators
     - ``top_alu_corr``, ``top_cgen_codes``, ``alu_cluster`` and 11 more
   * - ``cover_host_ctl_same_reg``
     - Host and controller address one register in one cycle
     - ``top_axil_regs``, ``top_axil_regs_min`` and 1 more
   * - ``cover_own_ctl_host``
     - Host and controller present ownership commands naming one bank in one cycle
     - ``top_own_collide``
   * - ``cover_own_back_to_back``
     - An ownership command names the bank of a command accepted in the cycle before
     - ``xbar``
   * - ``cover_step_at_handover``
     - A step enters a bank in the cycle its new owner takes effect
     - ``top_mac_share``, ``top_mac_take_1``, ``xbar`` and 1 more
   * - ``cover_collision_at_handover``
     - A bank is granted to the new owner's port while a lower-numbered port of the old owner enters it in the same cycle
     - ``xbar``, ``top_xbar_take_dma``, ``top_xbar_take_alu``, ``top_xbar_take_mac``
   * - ``cover_fire_at_wfi``
     - A trigger fires in the cycle the WFI that ends a job is in execute
     - ``top_trig_arm_store``, ``top_trig_start_decide``
   * - ``cover_start_with_irq``
     - A job start and a due interrupt meet while the controller waits
     - ``ctl_job``, ``ctl_model_wfi``
   * - ``cover_irq_at_refused_access``
     - A refused register access traps in the memory stage while an interrupt is due
     - ``top_irq_trap``, ``top_irq_trap_alu``
   * - ``cover_irq_at_mem_exception``
     - An exception found in execute is in the memory stage while an interrupt is due, outside the cycle after an interrupt is taken
     - ``top_irq_trap``, ``top_irq_trap_alu``
   * - ``cover_trig_pair``
     - Two triggers fire on one sample
     - ``evt_directed``, ``evt_random``
   * - ``cover_w1c_at_set``
     - A W1C write to the interrupt status meets the set of the same bit
     - ``evt_directed``, ``evt_random``
   * - ``cover_fault_at_push``
     - A cluster fault meets the push of a vector instruction
     - ``top_alu_drop``, ``top_mac_fault``, ``alu_cluster`` and 1 more
   * - ``cover_cfg_write_running``
     - A configuration write enters a cluster's queue or is applied at its head while an operation of that cluster presents its steps
     - ``top_alu_ops``, ``top_cgen_jump``
   * - ``cover_bfly4_after_cmac``
     - A BFLY4 starts behind a CMAC, both without a configuration error
     - ``top_mac_bfly4_hold``, ``top_mac_bfly4_seq``, ``top_mac_bfly4_random_1`` and 1 more
   * - ``cover_bfly4_after_cmul``
     - The same behind a CMUL
     - ``top_mac_bfly4_seq``, ``top_mac_bfly4_random_1``, ``top_mac_bfly4_random_2``
   * - ``cover_bfly4_after_mag2``
     - The same behind a MAG2
     - ``top_mac_bfly4_seq``, ``top_mac_bfly4_random_1``
   * - ``cover_bfly4_after_search``
     - The same behind a SEARCH
     - ``top_mac_bfly4_seq``, ``top_mac_bfly4_random_1``, ``top_mac_bfly4_random_2``
   * - ``cover_bfly4_after_bfly``
     - The same behind a BFLY
     - ``top_mac_bfly4_seq``, ``top_mac_fft4_sizes``, ``top_mac_bfly4_random_1`` and 1 more
   * - ``cover_bfly4_after_copy``
     - The same behind a COPY
     - ``top_mac_fft4``, ``top_mac_fft4_sizes``, ``top_mac_bfly4_seq`` and 3 more
   * - ``cover_bfly4_after_bfly4``
     - The same behind a BFLY4
     - ``top_mac_fft4``, ``top_mac_fft4_sizes``, ``top_mac_bfly4_edge`` and 4 more
   * - ``cover_cmac_at_bfly4_end``
     - A CMAC starts in the first cycle that the last element group of a BFLY4 allows
     - ``top_mac_bfly4_seq``
   * - ``cover_cmul_at_bfly4_end``
     - A CMUL starts in the first cycle that the last element group of a BFLY4 allows
     - ``top_mac_bfly4_seq``
   * - ``cover_mag2_at_bfly4_end``
     - The same for a MAG2
     - ``top_mac_bfly4_seq``, ``top_mac_bfly4_random_1``
   * - ``cover_search_at_bfly4_end``
     - The same for a SEARCH
     - ``top_mac_bfly4_seq``, ``top_mac_bfly4_random_1``
   * - ``cover_bfly_at_bfly4_end``
     - The same for a BFLY
     - ``top_mac_bfly4_seq``, ``top_mac_bfly4_random_1``, ``top_mac_bfly4_random_2``
   * - ``cover_copy_at_bfly4_end``
     - The same for a COPY
     - ``top_mac_bfly4_seq``, ``top_mac_fft4``, ``top_mac_fft4_sizes`` and 1 more
   * - ``cover_bfly4_at_bfly4_end``
     - A BFLY4 starts in the first cycle after the last read step of a BFLY4, with no gap
     - ``top_mac_fft4``, ``top_mac_fft4_sizes``, ``top_mac_bfly4_edge`` and 2 more
   * - ``cover_bfly4_err_a_unpaired``
     - A BFLY4 with a PAIRED B stream and an A stream that is not PAIRED faults at its start
     - ``top_mac_bfly4_fault``
   * - ``cover_bfly4_err_b_unpaired``
     - A BFLY4 with a PAIRED A stream and a B stream that is not PAIRED faults at its start
     - ``top_mac_bfly4_fault``
   * - ``cover_bfly4_err_jump_differs``
     - A BFLY4 with PAIRED A and B streams of different J faults at its start
     - ``top_mac_bfly4_fault``
   * - ``cover_bfly4_err_jump_range``
     - A BFLY4 with PAIRED A and B streams of one J whose log2 lies outside 2 to 11 faults at its start
     - ``top_mac_bfly4_fault``
   * - ``cover_bfly4_err_s_rate``
     - A BFLY4 whose S stream is not PAIRED and does not allow 4 elements per cycle faults at its start
     - ``top_mac_bfly4_fault``
   * - ``cover_bfly4_err_s_paired``
     - A BFLY4 with a PAIRED S stream faults at its start
     - ``top_mac_bfly4_fault``
   * - ``cover_bfly4_err_odd_len``
     - A BFLY4 of odd length faults at its start
     - ``top_mac_bfly4_fault``
   * - ``cover_bfly4_err_stage``
     - A BFLY4 with a stage above 8 faults at its start
     - ``top_mac_bfly4_fault``
   * - ``cover_paired_other_op``
     - An operation other than BFLY4 with a PAIRED A stream faults at its start
     - ``top_mac_bfly4_fault``
   * - ``cover_bfly4_store``
     - The MAC datapath presents the four results of a BFLY4 butterfly at the S port
     - ``top_mac_fft4``, ``top_mac_fft4_sizes``, ``top_mac_bfly4_seq`` and 7 more
   * - ``cover_bfly4_conj``
     - A butterfly of a BFLY4 with CONJ set reaches the second additions of the 4-point DFT, where CONJ swaps X1 and X3
     - ``top_mac_fft4_sizes``, ``top_mac_bfly4_clear``, ``top_mac_bfly4_edge`` and 4 more
   * - ``cover_bfly4_pairs_back_to_back``
     - BFLY4 butterflies enter the MAC lanes in three cycles in a row, which span two pairs
     - ``top_mac_fft4``, ``top_mac_fft4_sizes``, ``top_mac_bfly4_seq`` and 6 more
   * - ``cover_paired_j4`` to ``cover_paired_j2048``
     - A PAIRED stream opens with its first step, one point for each J from 4 to 2,048
     - ``top_mac_bfly4_random_1`` and ``xbar`` for every J, and 1 to 5 more for each
   * - ``cover_paired_bank_end``
     - A step of two elements of a PAIRED stream reads offset 4,095 and then offset 0
     - ``top_mac_bfly4_edge``, ``xbar``, ``top_mac_bfly4_random_2``
   * - ``cover_demap_bpsk``
     - The demapper takes a step of a DEMAP of BPSK symbols
     - ``top_demap_arith``, ``top_demap_long``, ``top_demap_rate`` and 4 more
   * - ``cover_demap_qpsk``
     - The same for QPSK
     - ``top_demap_arith``, ``top_demap_long``, ``top_demap_rate`` and 4 more
   * - ``cover_demap_qam16``
     - The same for 16QAM
     - ``top_demap_arith``, ``top_demap_long``, ``top_demap_rate`` and 5 more
   * - ``cover_demap_qam64``
     - The same for 64QAM
     - ``top_demap_arith``, ``top_demap_long``, ``top_demap_rate`` and 5 more
   * - ``cover_demap_weight_b``
     - A DEMAP that takes its weights from the I parts of B starts without a configuration error
     - ``top_demap_arith``, ``top_demap_long``, ``top_demap_rate`` and 4 more
   * - ``cover_demap_weight_const``
     - The same for a DEMAP with the constant weight of ``DEMAP_WEIGHT``
     - ``top_demap_arith``, ``top_demap_long``, ``top_demap_rate`` and 3 more
   * - ``cover_demap_lane_weight_b``
     - The demapper takes a step whose weights come from B
     - ``top_demap_arith``, ``top_demap_long``, ``top_demap_rate`` and 5 more
   * - ``cover_demap_lane_weight_const``
     - The demapper takes a step with the constant weight
     - ``top_demap_arith``, ``top_demap_long``, ``top_demap_rate`` and 4 more
   * - ``cover_demap_weight_zero``
     - The demapper takes a step with a constant weight of 0
     - ``top_demap_arith``, ``top_demap_reset``, ``mac_datapath``
   * - ``cover_demap_weight_negative``
     - The demapper takes a step with a negative constant weight, which counts as 0
     - ``top_demap_arith``, ``mac_datapath``
   * - ``cover_demap_weight_b_zero``
     - The load path passes a step with weights from B to the MAC lanes, and the weight of its first symbol is 0
     - ``top_demap_arith``, ``top_demap_long``, ``top_demap_rate`` and 1 more
   * - ``cover_demap_weight_b_negative``
     - The same with a negative weight, which the load path replaces by 0
     - ``top_demap_arith``, ``top_demap_rate``, ``top_demap_order`` and 3 more
   * - ``cover_demap_qam16_i_inner`` to ``cover_demap_qam16_q_outer``
     - The 16QAM term g of the I or Q part takes its inner piece, abs(v) at most 2a, or its outer piece, one point for each part and piece
     - ``top_demap_arith``, ``top_demap_long``, ``top_demap_rate`` and 5 more, for each point
   * - ``cover_demap_qam64_i_f1`` to ``cover_demap_qam64_q_k2``
     - A 64QAM term of the I or Q part takes one of the pieces of f (1 to 4), h (1 to 3) or k (1 and 2), counted from the smallest abs(v), one point for each part and piece
     - ``top_demap_arith``, ``top_demap_long``, ``top_demap_rate`` and 5 more, for each point
   * - ``cover_demap_saturate_high``
     - An LLR of a DEMAP step has V / 2^sh of 128 or more, so it saturates at 127 whatever the rounding
     - ``top_demap_arith``, ``top_demap_long``, ``top_demap_rate`` and 2 more
   * - ``cover_demap_saturate_low``
     - The same with V / 2^sh below -128, which gives -127
     - ``top_demap_arith``, ``top_demap_long``, ``top_demap_rate`` and 2 more
   * - ``cover_demap_padded_word``
     - The last S word of a DEMAP whose byte count is not a multiple of 4 is packed, with zero bytes after the last LLR
     - ``top_demap_arith``, ``top_demap_rate``, ``top_demap_order`` and 2 more
   * - ``cover_demap_err_amp_zero``
     - A DEMAP faults at its start with an amplitude of 0 in ``DEMAP_SCALE`` as its only demapper error
     - ``top_demap_fault``, ``top_demap_reset``
   * - ``cover_demap_err_s_mode``
     - The same with an S stream that is neither LINEAR nor CIRC
     - ``top_demap_fault``
   * - ``cover_demap_err_s_stride``
     - The same with a LINEAR or CIRC S stream whose stride is not 1
     - ``top_demap_fault``
   * - ``cover_demap_err_a_paired``
     - The same with a PAIRED A stream
     - ``top_demap_fault``
   * - ``cover_demap_err_b_paired``
     - The same with a PAIRED B stream that supplies the weights
     - ``top_demap_fault``
   * - ``cover_demap_const_b_paired``
     - A DEMAP with the constant weight starts without a configuration error while its B stream is PAIRED
     - ``top_demap_arith``, ``top_demap_fault``
   * - ``cover_demap_fault_cut``
     - A cluster fault arrives while a DEMAP still has steps to issue or S words to store
     - ``top_demap_fault``
   * - ``cover_demap_hold``
     - Rule 5 of the start rules alone holds the next operation, which waits for the retire of a DEMAP
     - ``top_demap_order``, ``top_demap_fault``
   * - ``cover_ctx_write_running``
     - A context register write is applied to a context in a cycle in which a step of the running operation advances it
     - ``top_cgen_jump``, ``cgen_jump``
   * - ``cover_save_then_load``
     - A LOAD descriptor waits for an unfinished SAVE
     - ``top_dma_lists``, ``dma_abort`` and 5 more

``cover_circ_wrap`` counts a wrap between two elements of one step only.
A wrap that falls between two steps is not counted, because the address
generator cannot tell the next step of one operation from a stream that
the next operation continues.

The two job points are bound to the top level, because they need the
controller's execute and retire signals beside the trigger unit's fire.
They are therefore not hit in the trigger unit's own testbench.

The eight points of the four-channel front end, from
``cover_bank_meet_two`` to ``cover_guard_hold_waiting``, are placed in
``dv/bind/mbp_dfe_group_cover.sv`` and ``dv/bind/mbp_evt_guard_cover.sv``,
which are bound to ``mbp_dfe`` and ``mbp_evt`` and therefore count in the
top-level testbench only. A point inside a loop over the channels counts
once for all channels. Their rows name the tests that hit them in one
``make coverage`` run of only the six tests ``top_fe4_fir``,
``top_fe4_resamp``, ``top_fe4_step``, ``top_fe4_shared``,
``top_fe4_shared_backlog`` and ``top_fe4_guard``, in which all 12 seeds
passed and all eight points were hit. That run used the RTL and tests
before they were committed.

The table holds 122 points. The rows of the eleven points added or changed
after the run under Results (``cover_circ_wrap``,
``cover_trig_at_job_end``, ``cover_jump_mid_vector``, the four
``cover_fir_store`` points, ``cover_own_ctl_host``, ``cover_fire_at_wfi``,
``cover_cfg_write_running`` and ``cover_ctx_write_running``) name the tests
that hit them in one ``make coverage`` run of only the ten tests named in
those rows. All eleven were hit and every seed passed. Other tests of the
list may hit them as well. The rows of ``cover_cmul_at_bfly4_end`` and
``cover_bfly4_err_b_unpaired`` were filled in the same way from a run of
the two tests named in them, and so were the rows of the two points of
interrupts at precise traps. In that run every seed of ``top_irq_trap``
and ``top_irq_trap_alu`` hit ``cover_irq_at_refused_access`` 4 times, once
for each kind of refused access, and ``cover_irq_at_mem_exception`` 9 and 7
times, once for each kind of exception found in execute that the program
sweeps. Both sweeps were widened after that run, and ``top_irq_trap_mac``
was added, so these counts belong to the earlier programs and were not
measured again.
The other 35 points from ``cover_bfly4_after_cmac`` to
``cover_paired_bank_end`` were all hit in one ``make coverage`` run of the
twelve tests ``top_mac_fft4``, ``top_mac_fft4_sizes``,
``top_mac_bfly4_seq``, ``top_mac_bfly4_hold``, ``top_mac_bfly4_clear``,
``top_mac_bfly4_fault``, ``top_mac_bfly4_edge``, ``top_mac_nobfly4``,
``top_mac_bfly4_random_1``, ``top_mac_bfly4_random_2``,
``top_mac_paired_cont`` and ``xbar``, in which all 26 seeds passed, and
their rows name the tests of that run that hit them.

The 45 points of the soft-bit demapper, from ``cover_demap_bpsk`` to
``cover_demap_hold``, were all hit in one ``make coverage`` run of only the
eight tests ``mac_datapath``, ``top_demap_arith``, ``top_demap_long``,
``top_demap_rate``, ``top_demap_order``, ``top_demap_fault``,
``top_demap_reset`` and ``top_demap_chain`` on the RTL and tests of commit
``9917f2a``. All 17 seeds passed (seeds 1 to 3 of ``mac_datapath`` and
seeds 1 and 2 of each other test). Their rows name the tests of that run
that hit them. The points of the weight sources at the start, the
configuration errors, the fault and the hold are bound to the sequencer,
which the MAC datapath testbench does not contain.

After that run the first point of f was narrowed. It had also counted the
third piece of f (3y - 6a), which takes w'v through the same row select as
the first piece and adds a second row for 2y, and it now excludes that
row. The narrowed point was hit in the full run under Results.

Results
=======

The figures below were measured by ``make coverage COVERAGE_GATE=1`` in a
run of ``.ci/run`` on a clean clone of commit ``19d053d``, whose RTL is
that of release 1.0, with the default of eight test jobs. All 236 seeds of
the test list ran, as in ``make test``, and all passed and were counted.
All 30 cover points were hit and the gate was met.

The top-level testbench is built once for each of its five parameter sets,
with every hook file built in, and each unit testbench once. In that run
the coverage stage took 21 minutes, and the whole of ``.ci/run`` took 26.9
minutes, because the other stages ran beside coverage. Layout runs and
other simulations ran on the machine at the same time. Every top-level
seed runs its reference model again, as in ``make test``.

With the radix-4 work merged, the same stage in a run of ``.ci/run`` on a
clean clone of commit ``1a6e08d`` passed 259 seeds and hit all 67 cover
points, with 96.1% of lines (4,326 of 4,503) and 96.1% of branches (4,858
of 5,054). Most of the drop is the twiddle ROM, whose entries 512 to 767
that are not multiples of 3 are never read (170 lines), because BFLY4
reads index 3k there and BFLY never reads past 511. The ROM has since been
split into a table of W(k) for k below 512 and a table of W(3k) indexed by
k, which hold no such entries. On the RTL of that split (commit
``2393a80``), ``make coverage TESTS="mac_datapath top_mac_fft
top_mac_bfly4_edge"`` hit every entry of both tables. Only their default
arms stayed unhit (``mbp_cmac_twiddle.sv`` 528 and
``mbp_cmac_twiddle_triple.sv`` 272), because each table fills every value
of its index. The whole of ``make coverage`` was not run again after the
split.

With the soft-bit demapper, the same stage in a run of ``.ci/run`` on a
clean clone of commit ``6a32e28`` passed all 320 seeds and hit all 122
cover points, with 99.7% of lines (5,003 of 5,018) and 99.3% of branches
(5,608 of 5,645), and the gate was met. ``cmac`` reached 99.4% of lines
(1,439 of 1,448) and 98.8% of branches (1,545 of 1,564). Its largest hole
is the BPSK arm of the demapper's ``term_used`` function (5 points), which
is counted as never run although ``cover_demap_bpsk`` shows BPSK steps in
the term network. The simulator shows the same for lines of other
functions, such as the lanes' rounding functions, and the cause was not
examined further. The branch for a step interval of 2 in the
sequencer's decode (2 points) cannot be reached in the MAC cluster, as the
known issues state. In that run the coverage stage took 27 minutes and the
whole of ``.ci/run`` 27.8 minutes.

The following table gives the figures per unit after the exclusions, from
the release run.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Lines
     - Branches
     - Points excluded
   * - calu
     - 310 / 310 (100.0%)
     - 365 / 367 (99.5%)
     - 0
   * - cgen
     - 314 / 314 (100.0%)
     - 362 / 363 (99.7%)
     - 0
   * - cmac
     - 841 / 844 (99.6%)
     - 895 / 903 (99.1%)
     - 0
   * - common
     - 3 / 3 (100.0%)
     - 4 / 4 (100.0%)
     - 0
   * - ctl
     - 674 / 674 (100.0%)
     - 801 / 801 (100.0%)
     - 24
   * - dfe
     - 269 / 272 (98.9%)
     - 265 / 269 (98.5%)
     - 0
   * - dma
     - 530 / 530 (100.0%)
     - 538 / 538 (100.0%)
     - 3
   * - evt
     - 222 / 223 (99.6%)
     - 259 / 261 (99.2%)
     - 0
   * - mem
     - 83 / 83 (100.0%)
     - 96 / 96 (100.0%)
     - 0
   * - top
     - 72 / 72 (100.0%)
     - 62 / 62 (100.0%)
     - 0
   * - vlsu
     - 153 / 153 (100.0%)
     - 194 / 194 (100.0%)
     - 0
   * - vseq
     - 421 / 422 (99.8%)
     - 517 / 518 (99.8%)
     - 0
   * - xbar
     - 184 / 184 (100.0%)
     - 220 / 226 (97.3%)
     - 0
   * - Total
     - 4,076 / 4,084 (99.8%)
     - 4,578 / 4,602 (99.5%)
     - 27

The largest holes are the saturation at the positive limit of the front
end's rounding (``mbp_dfe_fir.sv``), a 40-bit accumulator overflow flag
branch of one MAC lane, the default arm of the twiddle ROM and a default
arm in ``mbp_evt.sv``. They are reported in ``build/coverage/holes.txt``.

The empty default arm of the configuration decode in ``mbp_vseq.sv`` was
hit in the run on commit ``a57205b`` and is not hit in the runs since. The
earlier hit most likely came from random start values, which the coverage
simulator draws from its seed and the testbench's set of variables, and
that set changed when the hook files were built in. This was not
confirmed.

Exclusions
==========

Three areas are excluded, as the following table shows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Code
     - Reason
   * - ``mbp_dma.sv``, default of the engine state case
     - The fourth encoding of the two-bit state is never entered after reset,
       and the default only returns it to idle
   * - ``mbp_dma_host.sv``, default of the host engine state case
     - Three of the eight encodings are never entered after reset, and the
       default only returns them to idle
   * - ``mbp_ctl_mul.sv``, ``rows_after`` and ``tree_levels``
     - Both functions only size the carry-save tree through localparams, so
       none of their statements runs in simulation

Uncovered code
==============

The uncovered lines and branches of the run above are listed in the
following table with the test that would reach them. Line numbers are those
of the measured tree.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Location
     - Code
     - Test that would cover it
   * - ``mbp_dfe_fir.sv`` 368 to 371
     - Saturation of a filter output part
     - Front-end cases whose filter sums overflow 16 bits in both directions
   * - ``mbp_calu.sv`` 70 and 71, ``mbp_cmac_dump.sv`` 74 and 75,
       ``mbp_cmac_lane.sv`` 143 and 144
     - Saturation of a 16-bit result part, taken branch
     - Datapath cases whose results overflow in both directions
   * - ``mbp_cmac_lane.sv`` 84 to 86
     - Accumulator overflow at the most negative high part
     - A MAC case that drives an accumulator to its negative limit
   * - ``mbp_cmac_twiddle.sv`` 528
     - Default of the twiddle table
     - None, because the 512 entries fill every 9-bit index
   * - ``mbp_cgen_jump.sv`` 267
     - Hold arm of the jump step function
     - A jump case whose plan has its hold bit set
   * - ``mbp_evt.sv`` 77 and ``mbp_evt_trig.sv`` 240
     - Default of the trigger register decode, late counter at its maximum
     - A trigger table access at an unused offset, and a trigger that stays
       late until its counter saturates
   * - ``mbp_xbar_pkg.sv`` 46 to 56
     - Early returns of the functions that give a stream's and a step's
       sub-block allowance
     - The crossbar tests open streams of odd, even and zero strides and
       make steps of every count, so why the coverage simulator counts
       these branches as not taken was not examined
