==========================
Marbach-BBP Formal Proofs
==========================

.. sectnum::

Three units carry properties that simulation checks poorly: the crossbar's
ownership table and read returns, the vector queue of the ALU cluster
sequencer, and the job start of the trigger unit. Each is proved with
SymbiYosys on the RTL as it is built, at full size, because none of these
units has a size parameter (8 banks, 9 ports, a queue of 4 entries and 16
triggers). ``make formal`` runs every proof file in ``dv/formal`` and
fails when a proof or a reachability check fails.

Proof set-up
============

Each proof file reads a harness top (``mbp_<unit>_formal_top.sv``) that
instantiates the unit with its interfaces and drives every input freely. A
property module (``mbp_<unit>_props.sv``) is bound into the unit and holds
immediate assertions, which the proof tools accept. Its assumptions only
hold inputs to their legal protocol. Hard reset is asserted in the first
cycle and released for the rest of every trace, so a hard reset in mid-run
is not proved. The same properties run in
simulation as concurrent assertions, in ``dv/bind/mbp_xbar_formal_sva.sv``
and ``dv/bind/mbp_vseq_formal_sva.sv`` for the crossbar and the sequencer,
and in the trigger unit's own checker ``dv/bind/mbp_evt_chk.sv``.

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
     - 20 s
     - 9 s
   * - ``mbp_vseq.sby``
     - Property-directed reachability (abc pdr)
     - Unbounded
     - 27 s
     - 1 s
   * - ``mbp_evt.sby``
     - Property-directed reachability (abc pdr)
     - Unbounded
     - 15 s
     - 15 s

The induction depth of the crossbar proof only sets how far back the step
looks. The proof holds for traces of any length.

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
