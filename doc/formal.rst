==========================
Marbach-BBP Formal Proofs
==========================

.. sectnum::

Four units carry properties that simulation checks poorly: the crossbar's
ownership table and read returns, the vector queue of the ALU cluster
sequencer, the job start and interrupt guard of the trigger unit and the
buffer writes of two front-end channels that share banks. Each is proved
with SymbiYosys on the RTL as it is built, at full size, because none of
these units has a size parameter (8 banks, 11 ports, a queue of 4 entries,
16 triggers, and FIFOs of 4 and 8 entries). ``make formal`` runs every
proof file in ``dv/formal``, with its tasks side by side (``TEST_JOBS`` at
a time), and fails when a proof or a reachability check fails or leaves no
result.

Proof set-up
============

Each proof file reads a harness top (``mbp_<unit>_formal_top.sv``) that
instantiates the unit with its interfaces and drives every input freely. A
property module (``mbp_<unit>_props.sv``) is bound into the unit and holds
immediate assertions, which the proof tools accept. Its assumptions only
hold inputs to their legal protocol. Hard reset is asserted in the first
cycle and released for the rest of every trace, so a hard reset in mid-run
is not proved. The same properties run in simulation as concurrent
assertions, in ``dv/bind/mbp_xbar_formal_sva.sv``,
``dv/bind/mbp_vseq_formal_sva.sv``, ``dv/bind/mbp_dfe_formal_sva.sv`` and
``dv/bind/mbp_dfe_share_sva.sv`` for the crossbar, the sequencer, the
front-end channel and the store order of the four channels, and in the
trigger unit's own checker ``dv/bind/mbp_evt_chk.sv`` and
``dv/bind/mbp_evt_formal_sva.sv``.

Every proof file has two tasks. The prove task proves the assertions, and
the cover task shows that the cases the assertions talk about are reached,
so that no assumption makes a proof vacuous. The table below gives the
engine and the run time of each task in one ``make formal`` run on the
project machine, which was otherwise nearly idle. The whole run took 2
minutes 22 seconds with eight tasks side by side. In an earlier run while
other jobs loaded the machine heavily, the same tasks took up to three
times as long, and the front-end cover task took 374 seconds before its
deepest cases were moved to channel 1 alone (section Front-end channels).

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
     - 37 s
     - 16 s
   * - ``mbp_vseq.sby``
     - Property-directed reachability (abc pdr)
     - Unbounded
     - 141 s
     - 2 s
   * - ``mbp_evt.sby``
     - k-induction, depth 3 (yices)
     - Unbounded
     - 27 s
     - 29 s
   * - ``mbp_dfe.sby``
     - k-induction, depth 1 (yices)
     - Unbounded
     - 75 s
     - 82 s

The induction depth of the crossbar, trigger unit and front-end proofs only
sets how far back the step looks. The proofs hold for traces of any length.
The trigger unit proof used property-directed reachability before it
carried the guard property. With the guard's 48-bit distance in the model,
that engine had not finished after 6 minutes, so the proof was moved to
k-induction with two lemmas.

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
specification (section Crossbar details): the lowest-numbered entering port
whose owner holds the bank in the entry cycle takes it, every other step
entering the bank is refused, and ALU and MAC steps entering under core
reset take no part.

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
     - A bank request is made exactly when the step that takes the bank fits its stream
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
every order the register writes allow. The next and guard indices and the
running states of the four channels are free in every cycle. A free input,
held for the whole trace, picks the trigger that the guard property
watches.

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
   * - ``guard_holds_interrupt``
     - The external interrupt is not allowed in cycle c when the watched trigger was armed in c-2, its channel was running in c-3, and its index of c-2 lay before or at most ``EVT_GUARD`` samples (as of c-2) ahead of the channel's guard index of c-3

The guard property computes the distance with a plain 48-bit subtraction
and counts a distance of 2^47 or more as before the guard index, as the
interface specification (section Trigger timing) does. Because the watched
trigger is free, the property holds for every trigger. In simulation,
``dv/bind/mbp_evt_formal_sva.sv`` checks it for all 16 triggers in every
cycle.

The induction step needs two lemmas on the start queue, which are proof
aids and are not run in simulation: the open triggers are exactly the
pending ones (``pending_q``), and a registered head (``head_valid_q``)
names a pending trigger (``head_trig_q``). The guard property needs no
lemma, because a depth of 3 reaches back past the guard's pipeline.

Left out
--------

The proof does not cover start timing and lateness, the order among
pending starts, arming, the stale and missed bits, the release of the
interrupt by the guard (a trigger that does not hold it), the hold by a
fired trigger or the interrupt controller.

Front-end channels
==================

Harness
-------

The harness instantiates the whole front end (``mbp_dfe``) and proves
channels 0 and 1, which can name the same banks. The register page's
outputs are cut to free values in the proof script, so every channel
setting and counter preset write is free in every cycle and only the
programming rules below restrict them. Channels 2 and 3 stay in the model
with free settings, but being higher-numbered they never hold back channel
0 or 1, and no property names them. The filter's result and the
resampler's outputs are cut to free values as well, so the proof covers the
channels' timing, indices, buffer addresses, overruns and store order but
not the sample values. The filter's slot counter and output pipeline stay
in the model.

Both antenna inputs, both channels' enables and resets and the owner
changes are free, and every decimation (1, 2, 4 and 8) and segment length
is allowed. The proof assumes only the programming rules of the interface
specification (section Front end): the banks, segment length and base are
written while the channel is in reset, the decimation also in the write
that ends the reset, and the base is a multiple of the segment length. The
resampler is held off (``DFE_RS_CTRL.ENABLE`` = 0). The harness holds the
owner table in effect as a register that takes each pending change in the
next cycle, with the pending bits and the pending owner free, so FE gains
and loses any bank in any cycle.

The properties compare each channel with its own instance of a reference
model (``dv/formal/mbp_dfe_ref.sv``) written from the sections Channel
timing, Store and output FIFO, Indices for the trigger unit, Buffer and
Channel control of the interface specification. It counts the input FIFO
level and which entries complete an output, the decimation phase, the
filter's busy cycles, the outputs in the 11-cycle filter pipeline, and the
output FIFO level with the segment of each waiting output, which gives its
bank. Channel 1's model also takes the bank that channel 0 steps into in
the same cycle, which its oldest output must then leave alone. A free input
of each channel picks one accepted input beat that completes an output, and
the model follows that output to its store or its loss with the index it
must have. Because the pick is free, a property about the watched output
holds for every output.

Properties
----------

The table below lists the properties of each channel. A step presented in
cycle p enters its bank in cycle p+1. An output is due when it is the
oldest of its channel, it is ready and FE will hold its bank in the entry
cycle.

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
     - A step is presented exactly when an output is due and no lower-numbered channel steps into its bank in that cycle
   * - ``step_bank``
     - The step goes to the bank that the model gives for that output
   * - ``step_into_fe_bank``
     - A step enters its bank only while FE is the owner in effect
   * - ``one_store_per_bank``
     - No step goes to a bank that a lower-numbered channel steps into in the same cycle
   * - ``lower_channel_first``
     - A due output is held back only in a cycle in which a lower-numbered channel steps into its bank
   * - ``stored_on_entry``
     - A stored sample is reported to the trigger unit exactly in the cycle its step enters the bank
   * - ``trigger_running``
     - The channel reports itself as running to the trigger unit exactly in the cycles in which a step enters its bank, and in the cycles out of channel reset in which it is enabled or the model holds an input, an output in the filter or an output in the output FIFO
   * - ``watch_address``
     - The watched output of index n goes to offset base + (n mod len) of the first bank when floor(n / len) is even and of the second when it is odd
   * - ``watch_index_stored``
     - The index reported for the watched output is n0 + k, counted by the model from the counter preset
   * - ``guard_index_value``
     - The guard index is the stored sample's index in a store cycle that leaves the output FIFO empty, ``DFE_COUNT`` in channel reset, and otherwise the index of the oldest output in the filter pipeline, or of the next one when the pipeline is empty
   * - ``guard_is_next_when_empty``
     - The next index equals the guard index whenever the output FIFO is empty, and in channel reset outside a store cycle
   * - ``next_index_waiting``
     - While the watched output is the oldest in the output FIFO, the next index is its index, unless a sample is stored
   * - ``guard_not_before_next``
     - While the watched output is the oldest in the output FIFO and in the cycle it is stored, out of channel reset, the guard index is not before the next index (their difference modulo 2^48 is below 2^47)
   * - ``overrun_when_lost``
     - The overrun is raised exactly in the cycle of a lost input beat and in the ready cycle of a lost output
   * - ``lost_output_index``
     - A lost watched output reports its own index
   * - ``lost_input_index``
     - A lost input beat reports the index of the first output completed by an input accepted after it, unless an output is lost in the same cycle

``step_when_due`` ties every step to exactly one output of the model, and
the watched properties check the index and address of whichever output is
picked. Together they show that each output of both channels is stored
exactly once, in index order and at its own address, or is reported as
lost, that no two stores enter one bank in one cycle, that channel 0 goes
first, and that no output is stored later than the rule of section Channel
timing and the store order allow. With an idle filter and a bank that FE
holds and channel 0 does not take, that is 12 cycles after the completing
beat.

In a store cycle with outputs waiting behind the stored one, the guard
index stays at the oldest output being computed, while the interface
specification (section Indices for the trigger unit) puts both indices at
the stored sample's index. Going back to the stored index for that cycle
would let the guard release the interrupt while a backlog drains. The RTL
and the reference model of the block both keep the guard index, and the
property follows them.

The guard index moves ahead of the next index by one for every output that
waits in the output FIFO and every output lost behind it. An output that
waited while 2^47 later outputs arrived would therefore put the guard index
before the next index. That takes more than 2^47 lost outputs behind one
waiting output, over 26 days at one output a sample at 61.44 Msps, so the
proof assumes that a watched output waits for fewer than 2^47 - 1 arrivals
(``watch_lead_bound``).

In simulation the same model runs in ``dv/bind/mbp_dfe_formal_sva.sv``,
bound to every channel, which watches the next completing beat as soon as
the last watched output is stored, lost or dropped, and checks the input
rules as assertions (``base_on_segment`` and ``config_held_while_running``).
There the model learns of a lower channel on the same bank from the
channel's yield input, and ``guard_not_before_next`` and
``guard_is_next_when_empty`` are checked in every cycle against the
channel's own output FIFO. ``dv/bind/mbp_dfe_share_sva.sv``, bound to the
front end, checks ``one_store_per_bank`` over all four ports and, as
``lower_channel_first``, that each channel steps exactly when it asks for
its bank and no lower-numbered channel steps into that bank. While the
resampler is on, the model's timing does not apply, so only the checks that
do not use it stay on, and the model takes the channel's counter in the
next channel reset.

The properties name only the channels' ports. The induction step also
needs lemmas on each channel's own state, which tie the model to the
internal signals listed below. The lemmas are proof aids and are not run in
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
   * - ``u_out_fifo.empty_q``, ``full_q``, ``head_bank_q``
     - Empty and full flags from the level, and the one-hot bank of the entry at the read pointer while the level is not zero
   * - ``out_lost_q``, ``out_lost_index_q``
     - Lost output report

A further lemma on the model alone keeps the distance from a waiting
watched output to the next arriving output below 2^47.

The cover task shows every case on channel 1, whose model also sees channel
0's steps, and the shallow ones on channel 0 as well. A lost output needs 8
outputs queued first, about 60 cycles from reset, so the two loss cases are
shown on channel 1 only. Both channels share every assumption, so a trace
that reaches them on channel 1 shows that the assumptions do not rule them
out.

The offset lemma is written bit by bit (the bits under the segment mask
follow the index and the others equal the base), which needs the base to be
a multiple of the segment length. Written with an adder, the induction step
did not finish in the time that CI allows.

Left out
--------

The proof does not cover the sample values, the resampler (its outputs,
their timing and the counter with it on), the register page (the group
registers, the sticky overrun bit, the first lost index in ``DFE_LOST`` and
the interrupt), channels 2 and 3, and a hard reset in mid-run. The store
order of four channels is checked in simulation only. A disabled channel is
only checked to hold ``tready`` low, because it still finishes the samples
it has taken. When the channel is put in reset in the ready cycle of a lost
output, the model raises no overrun, because the reset drops that output,
as the interface specification states (section Store and output FIFO).
