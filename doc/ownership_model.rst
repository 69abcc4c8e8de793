=====================================
Marbach-BBP Bank Ownership Models
=====================================

.. sectnum::

The crossbar keeps one owner for each sample memory bank in its ownership
table. The controller and the host change the table with CLAIM, RELEASE and
TRANSFER commands, each checked in the cycle it is made and in effect two
cycles later. Every step that enters a bank is checked against the owner in
effect, and read data returns to the port that made the step even when the
bank has changed owner since. Two Murphi models check this protocol.
``dv/murphi/mbp_own_msg.m`` exchanges the protocol's messages in any order,
and ``dv/murphi/mbp_own_pipe.m`` steps the crossbar pipeline one clock at a
time. ``make model`` runs both through
``dv/murphi/run.sh`` outside CI and fails on any error, deadlock, unproved
liveness property or cover point that is never reached.

Protocol as modelled
====================

Commands
--------

The table below gives the checks that both models apply to an ownership
command. A command on a bank with a change in flight is rejected whatever
its kind, and a rejected command changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Command
     - Accepted when
     - Owner in effect from m+2
   * - CLAIM(bank, new)
     - The bank is free and new is not NONE
     - new
   * - RELEASE(bank, named)
     - named is the current owner and is not NONE
     - NONE
   * - TRANSFER(bank, named, new)
     - named is the current owner and is not NONE, new is neither NONE nor named
     - new

Timing
------

The table below gives the cycles of one hand-over, for a command checked in
cycle m and a step presented at its port in cycle p.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - Command checked against the table and the change in flight
     - m
   * - A step entering the bank sees the old owner
     - m+1
   * - A step entering the bank sees the new owner
     - m+2
   * - Earliest accepted command on the same bank, in effect from m+4
     - m+2
   * - Step enters its bank, is checked and reaches the SRAM (read or write)
     - p+1
   * - Read data at the port that presented the step
     - p+3

Message model
=============

The message model holds the ownership table with one change in flight per
bank, the ALU and MAC clusters with their read ports and refusal state, a
drain queue of tagged read data per bank, and a DMA with one descriptor and
its AXI read beats. Each message is handled by a rule, and a message that
the receiving state does not expect ends the run with an error statement.
The table below lists the messages.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Message
     - From, to
     - Expected by the receiver when
   * - Ownership command
     - Controller or host, table
     - Always. It is accepted or rejected as in section `Commands`_
   * - Change taking effect
     - Table, table and DMA
     - A change is in flight. Taking a bank from an unfinished DMA descriptor fails the DMA list
   * - Refusal
     - Bank, cluster
     - Always. The cluster faults when it takes the refusal
   * - Read data
     - Bank, port named in the tag
     - The port has a read outstanding, whether its owner is running or faulted
   * - AXI read beat
     - System memory, DMA
     - The DMA expects beats of its descriptor, written when the descriptor runs and discarded when the list has failed
   * - AXI write beat
     - DMA, system memory
     - The write burst still owes a beat

A change takes effect at any time after its command, and read data and AXI
beats arrive at any later time, so the model covers every order of these
events. A port step is checked in the step it is issued, because it enters
its bank one cycle after it is presented and two changes of one bank are at
least two cycles apart. A DMA refusal, and a change that takes the bank of
an unfinished descriptor, fail the DMA list in the same step (decisions
OM-5 and OM-6). A cluster goes on issuing steps until it takes its refusal.

Pipeline model
==============

The pipeline model has one rule, the clock, which advances every stage in
each firing. Its inputs in one cycle are a controller command, a host
command and the step entering each bank. A command input names a bank and a
new owner, and becomes the claim, release or transfer that the bank's entry
calls for. A rejected command and a refused step leave every register as it
was, so the model takes as inputs only commands and steps that pass their
checks, with one step per bank and per port in a cycle. The table below
gives the state that the clock advances.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Stage
     - Cycle of a step presented in p
     - State in the model
   * - Port request register
     - p+1
     - The step input of the cycle
   * - Bank check and SRAM access
     - p+1
     - Owner table ``table``
   * - SRAM output register
     - p+2
     - ``data_stage``, read tag, order index and age
   * - Return register, data at the port
     - p+3
     - ``return_stage``, routed by the tag
   * - Pending-change register
     - m+1
     - ``pending``, new owner and countdown from EFFECT_DELAY - 1
   * - Reference owner
     - m to m+2
     - ``spec_owner`` and ``spec_flight``, built from the two-cycle rule alone

The controller command is checked first and the host command after it,
against the state that includes the controller's accepted change. The
register bus of the design makes the host's command in a later cycle
instead, which is one of the sequences that the model covers.

Properties
==========

The table below lists the properties and where each is checked.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Property
     - Message model
     - Pipeline model
   * - One owner per bank at every cycle
     - Every access is checked against the one owner in effect, and a change in flight always names a new owner
     - The table and the pending-change register equal the reference owner in every cycle
   * - Read data reaches the port that made the step, exactly once
     - The tag names the port, the port has a read outstanding, and every outstanding read is in exactly one drain queue
     - Same, plus the read is at its port exactly 3 cycles after it was presented
   * - Returns in the order of acceptance per port
     - Not checked
     - The order index of every returning read is 0
   * - No write from a non-owner reaches a bank
     - Every accepted write comes from the owner in effect
     - Every accepted step's owner equals the reference owner
   * - No stale DMA beat is written
     - No beat and no write-out row of a failed list reaches a bank or a strobed W beat
     - Not modelled
   * - No deadlock
     - No stuttering state, and the liveness properties that every outstanding read and every AXI burst complete
     - The clock is always enabled and no read is older than the bank latency
   * - New owner's first step two cycles after a transfer while the old owner drains
     - Cover point for read data draining to the previous owner
     - Cover points for the new owner accepted, and writing, while the old owner drains

Every run also reaches these cover points: a command rejected while a change
is in flight, a bank taken from an unfinished DMA descriptor, a drained row
dropped by a failed DMA, read data dropped by a faulted cluster, a late read
beat discarded, an owed beat sent with strobes low, and controller and host
changes accepted in one cycle.

Sizes and results
=================

Both models have 2 banks and the owners ALU, MAC and DMA. Their ports are
ALU A (read), MAC A (read), MAC S (write) and the DMA port (read or write).
The table below gives the other sizes and the results of one ``make model``
run with rumur 2025.02.02, the verifiers built with ``cc -O2 -mcx16`` and run
with 2 threads each on an 8-core machine shared with other jobs (load average
about 7). Times are wall times of the verifiers, and the whole run took
2 min 11 s.

.. list-table::
   :header-rows: 1
   :widths: 16 42 14 16 12

   * - Model
     - Other sizes
     - States
     - Rules fired
     - Time
   * - Message
     - 1 read outstanding per cluster read port, 2 reads in flight per bank, one DMA descriptor of 2 rows
     - 551,808
     - 30,212,928
     - 93 s
   * - Pipeline
     - EFFECT_DELAY 2, READ_LATENCY 3, 9 command inputs per master, 36 step inputs
     - 12,808
     - 468,620
     - 31 s

Both runs ended with no error found.

Left out
========

The message model leaves out:

* the cycle timing, which the pipeline model covers
* the front end and its ports, the B ports and more than 2 banks
* more than one read outstanding per cluster read port, because a run with
  a limit of 2 had not finished within five minutes
* descriptor lists, prefetch, overlapping descriptors, AXI error responses
  and abort
* the core reset, which frees the banks of both clusters
* bank contents, and any difference between the controller and the host

The pipeline model leaves out:

* refused steps and the faults they raise, which the message model covers
* two steps entering one bank in one cycle, which the Interface
  Specification settles in section Sample memory and crossbar, Crossbar
  details
* the DMA's descriptors and the clusters' fault handling
* the core reset, the front end and bank contents

Decisions for the specification
===============================

The protocol rules leave the points below open, and the models assume them.
OM-5 and OM-8 restate rules that the Interface Specification already has,
OM-6 and OM-7 differ from it as their rows say, and the others must be added
to it.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - ID
     - Decision
     - Reason
   * - OM-1
     - A RELEASE or TRANSFER that names NONE as the current owner is rejected. With the rejection of a CLAIM or TRANSFER to NONE and of a TRANSFER to the current owner, every accepted command changes the owner.
     - xbar_cex_1
   * - OM-2
     - A change made in cycle m is in effect for steps and for commands from m+2. A command on the same bank in m+1 is rejected, and one in m+2 is checked against the new owner and takes effect in m+4.
     - Two changes of one bank are at least two cycles apart, which OM-5 relies on
   * - OM-3
     - The 3-cycle read latency counts from the cycle the port presents the step. A read and a write both reach the SRAM in the cycle the step enters its bank, p+1.
     - xbar_cex_2
   * - OM-4
     - Read data of an accepted step returns to the tagged port even when its owner has faulted. A faulted cluster keeps count of its outstanding reads and drops their data. A CLEAR of its fault takes effect only when none is outstanding, which holds from p+6 at the latest when the refused step was presented in p.
     - vseq_cex_1
   * - OM-5
     - No DMA step is accepted after a refused DMA step of the same list. Two rules of the Interface Specification give this and must stay. The DMA starts a descriptor's transfers only on a bank that it owns, so its steps are refused only in cycles m+2 and m+3 after a change made in m takes the bank, and it presents no bank step after m+2. The message model stands for both by stopping the DMA in the step of a refusal.
     - dma_cex_1
   * - OM-6
     - When a change takes a bank from the DMA, the descriptor on that bank is unfinished if one of its rows has no accepted bank step by cycle m+1. The DMA then fails its list in m+2.
     - The Interface Specification counts a SAVE as incomplete until its last B response. That is stricter and also safe
   * - OM-7
     - After a failed SAVE, every W beat still owed goes out with all strobes low, including rows whose bank read was accepted before the change. Their data still drains to the DMA port and is dropped.
     - The Interface Specification lowers the strobes of the W beats first presented from the second cycle after the fault's cycle. A beat presented earlier carries a row read while the DMA owned the bank, which is also safe
   * - OM-8
     - The DMA leaves a failed list only after every read beat of the list has arrived and been discarded and every owed write burst has had its beats and its B response.
     - dma_cex_2

Counterexamples and tests
=========================

Each counterexample below was found with the model changed in one rule, to
the reading given at the top of its trace in ``dv/murphi/cex/<test>.txt``,
and led to the decision named in its row. The models as committed give none.
The table below gives the test that each becomes and the testbench it runs
in. Cycles are those of the Interface Specification, with commands made in
cycle m and steps presented in cycle p.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Test
     - Sequence
     - Expected outcome
   * - xbar_cex_1 (crossbar unit)
     - After reset, all banks free. Cycle 0: controller RELEASE(bank 0, NONE). Cycle 1: controller CLAIM(bank 0, ALU). Cycle 2: host TRANSFER(bank 1, NONE, MAC). Cycle 3: ALU A read step presented on bank 0.
     - Cycle 0 is a store access fault and bank 0 shows no change in flight in cycle 1. The CLAIM in cycle 1 is accepted. The host gets SLVERR in cycle 2 and bank 1 stays free. The step of cycle 3 is accepted and its data is at ALU A in cycle 6
   * - xbar_cex_2 (crossbar unit)
     - Bank 0 owned by DMA, word X holding A. Cycle m: host TRANSFER(bank 0, DMA, MAC). DMA read step of X presented in m, MAC S write step of B to X presented in m+1. Also with one owner: MAC A read of X in p, MAC S write of B to X in p+1.
     - Both steps are accepted and nothing is refused. The DMA port gets A in m+3 (the MAC A port gets A in p+3) and X holds B afterwards. The bank's SRAM takes one access per cycle
   * - vseq_cex_1 (top level)
     - Bank 1 owned by ALU, bank 0 free. ALU A read step on bank 0 presented in p, and on bank 1 in p+1. A CLEAR of the ALU fault as soon as the controller sees it, then an operation reading bank 1.
     - The first step is refused and the ALU cluster faults. The second is accepted, and its data reaches ALU A in p+4 and is dropped. The CLEAR takes effect no earlier than p+5, and the new operation gets only its own data
   * - dma_cex_1 (DMA unit)
     - Bank 1 free. Cycle m: controller CLAIM(bank 1, DMA). A LOAD of 2 rows on bank 1 whose transfers would start in m+1, while the claim is in flight, as the first descriptor of the list.
     - The list stops with cause BANK, no AR is issued and no step is presented, so bank 1 keeps its words after the claim takes effect in m+2. The same LOAD started from m+2 on completes
   * - dma_cex_2 (DMA unit)
     - Bank 0 owned by DMA. A LOAD of 2 rows on bank 0, with the system memory slave holding both read beats. Cycle m: controller RELEASE(bank 0, DMA). A START is written while the beats are held, then the slave returns them.
     - The DMA fails the list with cause BANK in m+2 and stays BUSY until the second beat has arrived. Neither beat is written to any bank and the START is ignored. ERROR is set in the first cycle with BUSY at 0, and a START from then on is taken
