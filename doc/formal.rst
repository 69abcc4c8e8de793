==========================
Marbach-BBP Formal Proofs
==========================

.. sectnum::

Four units carry properties that simulation checks poorly: the crossbar's
ownership table and read returns, the vector queue of the ALU cluster
sequencer, the job start of the trigger unit and the buffer writes of a
front-end channel. Each is proved with SymbiYosys on the RTL as it is
built, at full size, because none of these units has a size parameter (8
banks, 9 ports, a queue of 4 entries, 16 triggers, and FIFOs of 4 and 8
entries). ``make formal`` runs every proof file in ``dv/formal``, with its
tasks side by side (``TEST_JOBS`` at a time), and fails when a proof or a
reachability check fails or leaves no result.

Proof set-up
============

Each proof file reads a harness top (``mbp_<unit>_formal_top.sv``) that
instantiates the unit with its interfaces and drives every input freely. A
property module (``mbp_<unit>_props.sv``) is bound into the unit and holds
immediate assertions, which the proof tools accept. Its assumptions only
hold inputs to their legal protocol. Hard reset is asserted in the first
cycle and released for the rest of every trace, so a hard reset in mid-run
is not proved. The same properties run in
simulation as concurrent assertions, in ``dv/bind/mbp_xbar_formal_sva.sv``,
``dv/bind/mbp_vseq_formal_sva.sv`` and ``dv/bind/mbp_dfe_formal_sva.sv``
for the crossbar, the sequencer and the front-end channel, and in the
trigger unit's own checker ``dv/bind/mbp_evt_chk.sv``.

Every proof file has two tasks. The prove task proves the assertions, and
the cover task shows that the cases the assertions talk about are reached,
so that no assumption makes a proof vacuous. The table below gives the
engine and the run time of each task in one ``make formal`` run on the
project machine, measured while other jobs loaded it.

.. list-table::
   :header-rows: 1
   :widths: 22 38 14 13 13

   * - Proof file
     - Prove engine
     - Result
     - Prove time
     - Cover time
   * - ``mbp_xbar.sby``
     - k-induction, depth 6 (yices)
     - Unbounded
     - 147 s
     - 34 s
   * - ``mbp_vseq.sby``
     - Property-directed reachability (abc pdr)
     - Unbounded
     - 123 s
     - 7 s
   * - ``mbp_evt.sby``
     - Property-directed reachability (abc pdr)
     - Unbounded
     - 59 s
     - 41 s
   * - ``mbp_dfe.sby``
     - k-induction, depth 1 (yices)
     - Unbounded
     - 43 s
     - 45 s

The induction depth of the crossbar and front-end proofs only sets how far
back the step looks. The proofs hold for traces of any length.

Crossbar
========

Harness
-------

Each bank is replaced by a model that answers a read one cycle after the
step enters it, with the step's tag as data. A read step carries its tag in
the low 8 bits of write data element 0, made of the port number and a 4-bit
count of that port's read steps. The register bus, core reset and all port
steps are otherwise free. A command counts as accepted when the crossbar
answers it without error.

Properties
----------

The table below lists the crossbar properties. The bank entry properties
compare the crossbar with a reference model of the rules in the interface
specification (section Crossbar details): the lowest-numbered port entering
a bank takes it, ALU and MAC steps entering under core reset take no part,
and the step reaches the bank only if its port's owner holds the bank.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``owner_code``
     - Every bank holds exactly one owner code, NONE to FE
   * - ``one_change_in_flight``
     - At most one bank has a change in flight
   * - ``command_rules``
     - A write to ``XBAR_OWN_CMD`` is answered with an error exactly when the ownership rules reject it against the owner in effect and the change in flight of its bank
   * - ``owner_changes_on_command``
     - A bank's owner changes only two cycles after a command on it was accepted, or to NONE under core reset when the owner is ALU or MAC
   * - ``owner_takes_command``
     - Two cycles after an accepted command the bank holds the command's owner, or NONE when a core reset in between took an ALU or MAC result
   * - ``owner_steps_only``
     - A bank request is made exactly when the step that takes the bank comes from a port of its owner
   * - ``owner_step_fields``
     - The write flag and count at the bank are those of that step
   * - ``read_returns_once``
     - A port returns read data exactly two cycles after one of its reads was accepted, and at no other time
   * - ``read_returns_here``
     - The returned tag and count are those of the read accepted two cycles before at that port

Because the tag holds the port number and a running count, a read returned
to another port, twice, out of order or not at all fails one of the last two
properties.

Left out
--------

The proof does not cover the sample memory (address generators, SRAMs and
read data lanes), the bank counters, the register read data and the refusal
outputs. Read data is checked in its 8 tag bits only.

Vector queue
============

Harness
-------

The ALU cluster sequencer (``IS_MAC`` = 0) is proved. The MAC sequencer
shares the queue logic and differs in its operation decode. Refusals,
outstanding reads, accumulator overflow and the register bus are free. The
controller never pushes while the queue reports full, which the proof
assumes. The low 3 bits of each pushed PC carry the count of entries written
before it, and a fault restarts the expected count at the next write.

Properties
----------

The table below lists the vector queue properties.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``level_max``
     - The queue never holds more than 4 entries
   * - ``start_in_push_order``
     - An entry starts only from a non-empty queue, and it is the oldest entry written since the last fault
   * - ``nothing_taken_faulted``
     - No entry starts while the cluster is faulted
   * - ``nothing_taken_on_refusal``
     - No entry starts in a cycle that reports a refused step
   * - ``no_push_lost_to_full``
     - A push is taken unless the cluster is faulted or faults in that cycle

In simulation, ``level_max`` is the sequencer checker's own assertion,
``start_in_push_order`` compares full PCs with a shadow queue, and
``controller_waits_on_full`` checks the assumption on the controller.

Left out
--------

The proof does not cover when an operation may start (the start rule), the
steps it presents, the retire calendars, the fault cause and PC, or the
register page. An operation that meets a configuration error starts and
faults in one cycle, so it is not counted as taken while faulted.

Trigger unit
============

Harness
-------

The front end, the register bus, the controller's wait flag and the
interrupt sources are free, so triggers are armed, fire and are cleared in
every order the register writes allow.

Properties
----------

The table below lists the trigger unit properties. A fire of trigger t
opens it, and its start or a core reset closes it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``start_while_waiting``
     - A job starts only while the controller waits
   * - ``one_start_per_cycle``
     - At most one trigger starts in a cycle
   * - ``start_names_trigger``
     - A job start names exactly one trigger
   * - ``start_after_fire``
     - A trigger starts only while open, so every start has its own earlier fire

Left out
--------

The proof does not cover start timing and lateness, the order among
pending starts, arming, the stale and missed bits, the interrupt guard or
the interrupt controller.

Front-end channel
=================

Harness
-------

One channel (``mbp_dfe_chan``) is proved. The two channels of ``mbp_dfe``
are two instances of it and share only the register page. The filter's
result is cut to a free value in the proof script, so the proof covers the
channel's timing, indices, buffer addresses and overruns but not the sample
values. The filter's slot counter and output pipeline stay in the model.

The antenna input, the filter taps and coefficients, the channel's enable
and reset, and the counter preset writes are free in every cycle, and every
decimation (1, 2, 4 and 8) and segment length is allowed. The proof assumes
only the programming rules of the interface specification (section Front
end): the banks, segment length and base are written while the channel is
in reset, the decimation also in the write that ends the reset, and the base
is a multiple of the segment length. The harness holds the owner table in
effect as a register that takes each pending change in the next cycle, with
the pending bits and the pending owner free, so FE gains and loses any bank
in any cycle.

The properties compare the channel with a reference model
(``dv/formal/mbp_dfe_ref.sv``) written from the sections Channel timing,
Buffer and Channel control of the interface specification. It counts the
input FIFO level and which entries complete an output, the decimation phase,
the filter's busy cycles, the outputs in the 11-cycle filter pipeline, and
the output FIFO level with the segment of each waiting output, which gives
its bank. A free input picks one accepted input beat that completes an
output, and the model follows that output to its store or its loss with the
index it must have. Because the pick is free, a property about the watched
output holds for every output.

Properties
----------

The table below lists the front-end channel properties. A step presented in
cycle p enters its bank in cycle p+1.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``ready_while_running``
     - ``tready`` is high exactly while the channel is enabled and out of channel and hard reset
   * - ``no_step_in_reset``
     - No step is presented while the channel is in reset
   * - ``count_reads_next``
     - The sample counter is the index of the next output that the filter completes
   * - ``one_sample_write``
     - Every step is a write of one sample that opens a stream
   * - ``step_when_due``
     - A step is presented exactly when the model lets the oldest ready output enter its bank in the next cycle
   * - ``step_bank``
     - The step goes to the bank that the model gives for that output
   * - ``step_into_fe_bank``
     - A step enters its bank only while FE is the owner in effect
   * - ``stored_on_entry``
     - A stored sample is reported to the trigger unit exactly in the cycle its step enters the bank
   * - ``trigger_running``
     - The channel reports itself as running to the trigger unit exactly in the cycles in which a step enters its bank, and in the cycles out of channel reset in which it is enabled or the model holds an input, an output in the filter or an output in the output FIFO
   * - ``watch_address``
     - The watched output of index n goes to offset base + (n mod len) of the first bank when floor(n / len) is even and of the second when it is odd
   * - ``watch_index_stored``
     - The index reported for the watched output is n0 + k, counted by the model from the counter preset
   * - ``overrun_when_lost``
     - The overrun is raised exactly in the cycle of a lost input beat and in the ready cycle of a lost output
   * - ``lost_output_index``
     - A lost watched output reports its own index
   * - ``lost_input_index``
     - A lost input beat reports the index of the first output completed by an input accepted after it, unless an output is lost in the same cycle

``step_when_due`` ties every step to exactly one output of the model, and
the watched properties check the index and address of whichever output is
picked. Together they show that each output is stored exactly once, in index
order and at its own address, or is reported as lost, and that no output is
stored later than the rule of section Channel timing allows. With an idle
filter and a bank that FE holds, that is 12 cycles after the completing
beat.

In simulation the same model runs in ``dv/bind/mbp_dfe_formal_sva.sv``,
which watches the next completing beat as soon as the last watched output is
stored, lost or dropped, and checks the input rules as assertions
(``base_on_segment`` and ``config_held_while_running``).

The properties name only the channel's ports. The induction step also needs
lemmas on the channel's own state, which tie the model to the internal
signals listed below. The lemmas are proof aids and are not run in
simulation.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Internal signals
     - Lemma
   * - ``u_in_fifo.count_q``, ``read_ptr_q``, ``write_ptr_q``, ``entries_q``
     - Input FIFO level and which entries complete an output
   * - ``phase_q``, ``accept_count_q``, ``front_q``
     - Decimation phase and the counters of accepted and arriving outputs
   * - ``u_fir.slot_q``, ``a_active_q``, ``a_last_q``, ``b_last_q``, ``c_last_q``, ``d_last_q``, ``e_valid_q``
     - Filter busy cycles and outputs in the pipeline
   * - ``u_out_fifo.count_q``, ``read_ptr_q``, ``write_ptr_q``, ``entries_q``
     - Output FIFO level, and the bank, offset and index of each waiting output
   * - ``out_lost_q``, ``out_lost_index_q``
     - Lost output report

The offset lemma is written bit by bit (the bits under the segment mask
follow the index and the others equal the base), which needs the base to be
a multiple of the segment length. Written with an adder, the induction step
did not finish in the time that CI allows.

Left out
--------

The proof does not cover the sample values, the register page (the sticky
overrun bit, the first lost index in ``DFE_LOST`` and the interrupt), the
next index reported to the trigger unit, a hard reset in mid-run, and two
channels that name one bank. A disabled channel is only checked to hold
``tready`` low, because it still finishes the samples it has taken. When the
channel is put in reset in the ready cycle of a lost output, the model
raises no overrun, because the reset drops that output, which the interface
specification does not state.
