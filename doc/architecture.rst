================================
Marbach-BBP Microarchitecture
================================

.. sectnum::

Overview
========

Marbach-BBP runs on one clock of 368.64 MHz, six cycles per antenna sample
at 61.44 Msps. A five-stage RV32IM controller issues one instruction per
cycle. Vector instructions leave its execute stage into one of two cluster
queues and run over whole vectors with the sample banks as operand buffers,
while scalar code continues in their shadow. Nothing on the path of a vector
instruction waits on a dynamic event. The crossbar refuses an access that
breaks ownership instead of arbitrating it, the sequencers never stall on
memory, and the controller waits only for a slot in a full queue. The
retire cycle of every vector instruction therefore follows from the program
and the antenna arrival cycles, which is what lets a Python model predict it.

The units and their instances are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Unit
     - Count
     - Contents
   * - mbp_ctl
     - 1
     - Controller, 64 KiB ITCM, 8 KiB DTCM, vector issue, hardware loops, job wait
   * - mbp_vseq
     - 2
     - Cluster queue, configuration, start rule, element rate, step issue, dumps, retire, faults
   * - mbp_vlsu
     - 2
     - Load paths (bank-parallel, broadcast delay line) and the store path
   * - mbp_calu
     - 1
     - 8 lanes of short complex multipliers and 8 accumulators per lane, dump datapath
   * - mbp_cmac
     - 1
     - 4 full complex MAC lanes, butterflies, magnitude, running maximum
   * - mbp_mem
     - 1
     - 8 banks of four 1024 x 32 sub-blocks, one address generator per bank
   * - mbp_xbar
     - 1
     - Ownership table and the registered port-to-bank paths
   * - mbp_dfe
     - 1
     - Two antenna channels with FIR, decimation, counter and buffer writer
   * - mbp_cgen
     - 1
     - Eight Gold and OVSF code contexts
   * - mbp_evt
     - 1
     - Sixteen triggers and the interrupt controller
   * - mbp_dma
     - 1
     - AXI4 descriptor DMA, the AXI4-Lite host slave and the mailbox

The top level ``mbp_top`` has flat ports. It holds the register bus decoder,
the global page with the core reset, and the wiring of the units, which
connect through SystemVerilog interfaces with modports.

Register bus
============

One register bus reaches every unit's page. Its masters are the controller's
memory stage and the host slave. The controller always wins. The decoder
gives each page a request in the cycle it is made, and the page answers an
error in the same cycle and read data in the next one. The error path is
combinational on purpose, because a rejected ownership command must become
a precise store fault before the instruction behind the store can push a
vector instruction. Pages of the core reset scope refuse the host while the
core is in reset. A page whose unit is absent reads as zero.

Controller
==========

The controller has the classic five stages. The ITCM address for the next
fetch is formed in the cycle before fetch from the next-PC logic, which
also holds the two hardware-loop end comparators, so a loop redirect costs
nothing. Branches resolve in execute. The 32 x 32 multiplier forms partial
products in execute and sums them in the memory stage. The divider is a
radix-2 unit that runs a fixed 34 cycles in execute. Traps are taken in the
memory stage, which is also where the register bus answers, so every
exception, including a rejected ownership command, is precise. DTCM load
data is forwarded into execute in writeback, except into a branch or JALR,
which waits one more cycle in decode so that load data never reaches the
fetch address in the cycle it arrives. Register-bus read data is
only written to the register file there, because its path through the page
multiplexer leaves no time for the ALU, so a register load costs one cycle
more than a DTCM load.

Vector instructions are checked in execute and pushed into the cluster
queue at its end. The queue's full and faulted levels are registered in the
sequencer, so the check is a short path. The ITCM is 16384 words built from
eight 2048 x 39 macros. The DTCM is four byte lanes of 2048 x 8, each of
four 512 x 8 macros, because the macros have no write mask.

Vector clusters
===============

A sequencer holds a four-entry queue of operations and configuration writes.
Configuration writes update a shadow set when they reach the head, and an
operation latches the shadow at its start. The start rule compares the new
operation's banks and first store cycle with per-bank and S-port countdown
registers that earlier operations set when they scheduled their last
accesses, so the rule needs no search. The element rate is chosen at start
from the descriptors' strides and the dump geometry with shifts and
compares. Steps then leave at a fixed interval, and every later event of
the operation, from the bank access to the accumulator update, the dump and
the retire, sits at a fixed offset from its step.

The load path registers the three port returns, distributes them over the
lanes and masks unused lanes, whose input registers hold. In broadcast mode
an 8-sample delay line shifts one sample per step. The ALU datapath
multiplies by i^r or zero per accumulator, which is a swap and two saturating
negations, then accumulates with 32-bit saturation. Dumps pass through a lane
adder, a rounding shifter and a saturator into a small store buffer, which
drains into the S port at the stream's own rate.

In the MAC cluster the load path fills the lane registers with the
multiplier operands themselves: A and B, A twice for MAG2 and SEARCH, and
for a butterfly its B with the twiddle that the datapath looked up from the
step record while the data was read. Each lane forms its four real products
as two partial products each, adds them in carry-save rows with a
carry-select adder, and accumulates in 40 bits, where the upper bits move by
one at most and are taken from the old value. Butterflies add the scaled A in
the same stage, and a last stage rounds and saturates every element result.
A radix-4 butterfly uses that adder for the first additions of its 4-point
DFT, each lane taking its second term from the lane it pairs with, and a
stage of its own for the second additions ahead of the rounding. The adds
of both stages are carry-select adds whose operand selects are decoded a
stage early.
SEARCH compares all lane pairs at once and keeps its running maximum in the
next cycle, which is the cycle of its retire and its push into the
eight-entry result FIFO. Dumps sum the four lanes in carry-save form, then
shift, round and saturate one result.

MAC cluster radix-4 butterflies
-------------------------------

BFLY4 is split between the sequencer and the datapath at the step record.
The sequencer issues the operation's L read steps like those of any
element operation, and the datapath alone knows that a pair of steps
carries two butterflies. The sequencer sends no element group for the
second butterfly of the last pair.

The sequencer fills the step record of BFLY4 step g in its decision cycle t
= s + g. The step is presented at the ports in t+1, and its data reaches the
ports in t+4, where the load path takes it into its registers. The table
below gives the fields that the datapath uses.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - BFLY4 content
   * - ``op``
     - ``MAC_BFLY4``, 6 (``mac_op_e`` in ``mbp_pkg``)
   * - ``operand``
     - The operand word. Bits 3:0 hold the stage s
   * - ``bfly_base``
     - n0, operand bits 24:16
   * - ``index``
     - g, the step number, which is also the index n of the butterfly whose results the step's group stores. The pair phase is index bit 0 (0 for x0 and x2, 1 for x1 and x3). The step's elements are 2g and 2g+1 of A and B
   * - ``conj``
     - CONJ, modifier bit 0
   * - ``count``
     - 2
   * - ``first``, ``last``
     - g = 0 and g = L - 1
   * - ``store``, ``use_b``
     - 1
   * - ``bank_s``, ``desc_s``, ``pc``
     - The S stream and the operation's PC, as for every element operation

The datapath computes k of butterfly g from the record in cycle t and hands
W(k), W(2k) and W(3k) to the load path in t+5. The load path, which belongs
to the datapath side for BFLY4, holds the x0 and x2 of a pair for two cycles
and the x1 and x3 of the pair's second butterfly for one. Butterfly n is in
the lane operand registers in s + 6 + n. For an even n that is the cycle
after the data of step n+1 reaches the ports, and for an odd n the second
cycle after the data of step n. The products, their sums, the first and the
second additions of the 4-point DFT and the rounding then take one cycle
each, and the load path's store register presents the four results of
butterfly n at the S port in s + 11 + n, with a count of 4 and the open flag
on butterfly 0.

For the sequencer the BFLY4 depth is therefore 11 cycles from the decision
cycle of step n to the S step of butterfly n, against 9 for the other
element operations, and the retire is 12 cycles after the decision of the
last step. Its last element group is counted in s + L + 1 toward the start
of any operation other than BFLY4. A paired stream is ``AMODE_PAIRED``, 3,
in ``amode_e``, with log2 J in the span field.

MAC cluster soft-bit demapper
-----------------------------

DEMAP is split between the sequencer and the datapath at the step record,
as BFLY4 is. The sequencer issues the read steps of an ordinary element
operation, with the rate taken from A and, for weights from B, from B, and
at most two symbols a step at 64QAM. It latches ``DEMAP_SCALE`` and
``DEMAP_WEIGHT`` into the record's ``demap_amp``, ``demap_shift`` and
``demap_weight`` fields at the start. For the start rules every step holds
the S bank and the S port 12 cycles after its decision cycle t, whether or
not it completes a word, and the last step retires in t + 13. A countdown
beside the BFLY4 one marks how far the retire of the last DEMAP lies ahead,
and the decode marks operations that would retire within 7 to 10 cycles of
their start, so that rule 5 is one compare of two registered bit vectors.

The load path gives lane i the symbol x of element i and puts the weight
w', the I part of B or the constant, with a negative value replaced by 0,
into both parts of the lane's second operand. A cross register beside the
first operand feeds the multiplier of x.I y.Q. It holds x.I for every other
operation and the amplitude a for DEMAP, so the three products w' x.I,
w' x.Q and w' a come from the existing multipliers without a select in
front of them, and the sum stage completes each product alone. The
fourth product is unused.

The term network in ``mbp_cmac_demap`` has four term units a lane. In t+5
it compares abs(x.I) and abs(x.Q) with 2a, 4a and 6a, and in t+6 it turns
the regions and the constellation into one-hot row selects. In t+7 each
unit adds four rows of shifted and possibly inverted products in two
carry-save steps and a parallel-prefix adder, which gives V exactly in 34
bits. At 64QAM the first two units of lanes 2 and 3 form bits 4 and 5 of the
symbols of lanes 0 and 1. In t+8 V is shifted with its rounding flags, and
in t+9 the bytes are saturated and put in stream order. In t+10 the packer
appends them to the 0 to 3 bytes held from earlier steps, sends every
complete word, and on the last step the padded last word too. The words
leave through the store register in t+11 and are presented at the S port
in t+12. Every data register of the network loads only for valid DEMAP
data. A fault empties the stages and the packer, and symbols that still
reach the lanes in the four cycles after it are dropped.

Code generator
==============

Each of the eight contexts keeps its settings in effect, two LFSR states and
an OVSF chip counter, and presents the four chips ahead of its phase as
logic of those registers alone. The carries of the next four Galois steps,
or the four new Fibonacci bits, are formed in parallel from the top bits of
the state, and each masked parity is moved onto the current state, so a
carry enters a chip through a single gate. The degree mask and the shift
that aligns bit d-1 with the top bit are decoded on the write path and kept
per polynomial, which keeps the priority encode off the chip and advance
paths.

A register write passes two pipeline registers and lands at the end of
cycle m+2, so the steps of m+1 and m+2 still use and advance the old
settings. Reads and jumps look through the two pipeline registers for the
settings written in the two cycles before.

A jump takes three stages. In the write cycle the context's polynomials,
forms and jump registers are captured, and J and q are shifted so that bit
d-1 sits at the top. The top bits of the rows G(r) obey a linear recurrence
in the polynomial's coefficients, so they are the product of J with the
inverse power series of the reversed polynomial. A polynomial write forms
that series by five Newton steps (g = f g^2) on its way through the write
pipeline, and the jump's second stage forms the top bits as one product.
A row is J shifted plus q shifted once for every set top bit above it, so
in the landing cycle the state is correlated with J, q and the top bits
directly, and the rows themselves are never formed. The step's count c
picks the rows G(i+c): advancing and jumping commute, so the landing takes
the place of that cycle's advance.

Parities on these paths are written as balanced trees, because synthesis
keeps the order in which an XOR reduction is written.

The landing context's state is picked with its own copies of the landing
select, one for each LFSR and group of five state bits, and the contexts'
jump strobes take another. The copies are marked to be kept, because
synthesis joins equal registers and the joined select would again drive
every pick gate.

Sample memory and crossbar
==========================

Each bank is four sub-blocks of 1024 x 32, and each sub-block is four
256 x 32 macros behind the RAM wrapper, so a step of up to four elements
with distinct residues modulo 4 reads or writes in one cycle. The address
generator keeps the running offset and its stride multiples in registers and
wraps circular streams with one compare and subtract per element.

The crossbar registers the port requests, checks ownership in the bank
cycle, drives the sub-blocks, and registers the return data through a
multiplexer whose select is the requesting port captured at acceptance.
That tag is what lets a hand-over take two cycles while the old owner's data
drains. The bank grant is decided a cycle ahead from the ownership table's
next state, which is the owner in effect in the entry cycle, so among the
ports entering a bank only those of that owner compete, lowest first. The
old owner's last steps then meet the new owner's first steps without taking
the bank from them. Each bank also keeps a 2-bit register, set when a stream opens, with
the number of elements per step that its stride places in distinct
sub-blocks. A step that carries more is refused in the bank cycle like a step
on a bank its owner does not hold. The stride and the step's count are both
decoded when the step is presented, which keeps the refusal off the path to
the macro enables. The ownership table applies an accepted command two
cycles after it is made, through a pending-change register per bank. The
command check reads a one-hot copy of each bank's owner that is registered
from the table's next state, so a rejection needs only a bank select of
flop outputs and the command fields.

DMA and host slave
==================

The DMA keeps up to eight bursts in flight with a descriptor prefetch, moves
one bank row per beat through the DMA port, and watches the ownership of the
banks of its descriptors so that a bank taken back mid-list faults at once.
A descriptor starts at the registered address handshake of its first burst,
and it opens only on an idle address channel, so that the first request
follows its planning by a fixed 2 cycles. The host
slave serves one read and one write at a time, reaches the TCMs while the
core is in reset and the registers through the register bus, and holds the
mailbox page.

Front end
=========

Each channel takes antenna beats into a four-entry input FIFO and shifts one
entry per free cycle into two delay lines. The newest line holds the last 32
inputs with the newest first. The oldest line takes each new input at entry
64 - T, so the oldest tap x(kD - T + 1) always sits at its last entry and
both halves of a symmetric pair are found at fixed positions for any T.
Neither line needs a multiplexer that depends on the tap count.

An input that completes an output starts six slots. In slot s, multiplier m
takes pair 6s + m, adds its two samples for I and Q and forms the product
with the shared coefficient, so each multiplier applies one real coefficient
to both parts. Pairs past T/2 leave their multiplier idle, and its operand
registers hold. The pipeline below keeps the output 11 cycles behind the
take of its completing input.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Work
   * - u + s
     - Pair select from the line as shifted in that cycle, pre-add
   * - u + s + 1
     - Two partial products per part, split at bit 9 of the pre-added sum
   * - u + s + 2
     - Product from the partial products
   * - u + s + 3
     - One 38-bit accumulator per multiplier
   * - u + 9
     - Carry-save sum of the six accumulators
   * - u + 10
     - Convergent rounding and saturation, straight into the buffer writer

The buffer writer presents the oldest output when the front end holds its
bank in the next cycle. It reads the owner in effect, and for a bank with a
change in flight the owner that the change installs, both from the crossbar.

The front end has four such channels, ``u_chan0`` to ``u_chan3``, each on a
crossbar port of its own (FE0 to FE3). Channels that share a bank are kept
apart by a fixed priority in ``mbp_dfe``. Each channel offers the bank of
its oldest output as a one-hot vector, and a channel yields when a
lower-numbered channel offers the same bank in that cycle. Channels on one
bank see the same owner, so the compare needs no ownership check of the
lower channels and no grant ripples from channel to channel. A channel that
yields keeps its output in the output FIFO. The output FIFO keeps its empty
and full flags and the bank of its oldest output in flops, and an arriving
output is written into the free entry whether or not it is stored at once,
so only the FIFO's pointers and flags wait for the store decision. A
checker binds to ``mbp_dfe`` and asserts one store per bank per cycle,
lowest channel first.

Fractional resampler
--------------------

``mbp_dfe_resamp`` sits between the filter and the buffer writer of each
channel and is bypassed while ``DFE_RS_CTRL.ENABLE`` is 0. It keeps the last
three filter outputs and, in the cycle f in which a new one arrives, forms
the three branch sums d3, d2 and d1 of both parts and decides from the time
register which outputs the new filter output completes. The time is held as
a 32-bit filter output number, a 32-bit fraction and a 2-bit count of the
filter outputs still to come before the next output, so the decision needs
no wide compare. The sums with r and with 2r are formed side by side.

The two real multipliers, one for I and one for Q, make the three Horner
products of each output. Each product is split into two half products over
the 10 low and 9 high bits of the multiplier operand and summed with the
next coefficient in the following cycle, so a result is back two cycles
after its slot. The first output uses slots f+1, f+3 and f+5 and the second
f+2, f+4 and f+6, so a filter output holds the multipliers for six cycles
and filter outputs six or more cycles apart never meet on them. The
operands of the second output are held apart from those of the next filter
output, which can arrive in f+6, and d1 takes its last term from the delay
line in f+1 to keep the filter's result off that path. One fraction
register holds u of the first output until f+2 and of the second from f+3.
The scaling by 1/6 is the exact quotient floor(4u/3), a constant multiply
of shifts and adds whose carry-save rows are registered before the final
add. The last stage rounds, adds y(i) and saturates. The first output leaves in f+8. The
second is ready in f+9 and waits in the output register until f+11, so the
two outputs of one filter output are stored 3 cycles apart.

The channel counts ``DFE_COUNT`` at the resampler's start pulses instead of
the filter's, and its front index at the resampler's outputs. The guard
index that goes to the trigger unit is the front index, or the stored index
in a store cycle with an empty output FIFO. A second subtraction per trigger
in ``mbp_evt`` compares it with the trigger index, beside the one that
serves the stale check with the next index.
