=======================================
Marbach-BBP Interface Specification
=======================================

.. sectnum::

Marbach-BBP is a complex-SIMD baseband processor subsystem on one clock. An
RV32IM controller runs programs from its own instruction memory and issues
vector instructions to an 8-lane ALU cluster and a 4-lane MAC cluster. Both
clusters use 128 KiB of banked single-port sample memory as operand buffers
through a statically scheduled crossbar. A DMA engine, a four-antenna front
end, a code generator with eight contexts and a trigger unit complete the
block. Every unit on the path of an instruction has a fixed latency, so the
completion cycle of every vector instruction follows from the program and
the cycles at which antenna samples arrive.

This document specifies what is seen at the ports and in the registers. It
is the contract for the RTL, the reference model and the tests. Where two
requests can meet on one address or resource, the outcome is given in
section `Ordering and collisions`_.

Ports and parameters
====================

All ports are synchronous to ``clk_i``. The table below lists the ports of
``mbp_top``.

.. list-table::
   :header-rows: 1
   :widths: 26 6 7 61

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - Clock, 368.64 MHz in the reference flow
   * - ``rst_ni``
     - in
     - 1
     - Hard reset, active low, synchronized to ``clk_i`` by the integrator
   * - ``s_axil_aw{addr,valid,ready}``
     - in/out
     - 18, 1, 1
     - Host AXI4-Lite write address, a byte address in the block's 256 KiB window
   * - ``s_axil_w{data,strb,valid,ready}``
     - in/out
     - 32, 4, 1, 1
     - Host write data
   * - ``s_axil_b{resp,valid,ready}``
     - out/in
     - 2, 1, 1
     - Host write response (OKAY 0, SLVERR 2, DECERR 3)
   * - ``s_axil_ar{addr,valid,ready}``
     - in/out
     - 18, 1, 1
     - Host read address
   * - ``s_axil_r{data,resp,valid,ready}``
     - out/in
     - 32, 2, 1, 1
     - Host read data and response
   * - ``m_axi_aw{id,addr,len,size,burst,cache,prot,valid,ready}``
     - out/in
     - 4, 32, 8, 3, 2, 4, 3, 1, 1
     - DMA write address. ID 0, size 4 (16 bytes), INCR, cache 0011, prot 000
   * - ``m_axi_w{data,strb,last,valid,ready}``
     - out/in
     - 128, 16, 1, 1, 1
     - DMA write data. One beat is one bank row
   * - ``m_axi_b{id,resp,valid,ready}``
     - in/out
     - 4, 2, 1, 1
     - DMA write response
   * - ``m_axi_ar{id,addr,len,size,burst,cache,prot,valid,ready}``
     - out/in
     - 4, 32, 8, 3, 2, 4, 3, 1, 1
     - DMA read address, with the same fixed fields as the write address
   * - ``m_axi_r{id,data,resp,last,valid,ready}``
     - in/out
     - 4, 128, 2, 1, 1, 1
     - DMA read data
   * - ``s_axis_ant0_t{data,valid,ready}``
     - in/out
     - 32, 1, 1
     - Antenna 0 samples, I in bits 31:16 and Q in bits 15:0
   * - ``s_axis_ant1_t{data,valid,ready}``
     - in/out
     - 32, 1, 1
     - Antenna 1 samples
   * - ``s_axis_ant2_t{data,valid,ready}``
     - in/out
     - 32, 1, 1
     - Antenna 2 samples
   * - ``s_axis_ant3_t{data,valid,ready}``
     - in/out
     - 32, 1, 1
     - Antenna 3 samples
   * - ``irq_o``
     - out
     - 1
     - Level interrupt to the host, the OR of the enabled interrupt status bits

Three parameters remove optional hardware. The table below gives their
effect.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Parameter
     - Default
     - Effect when 0
   * - ``HAS_DFE``
     - 1
     - The front end is absent. All four ``tready`` outputs stay low, the DFE page reads as zero and ignores writes, and no trigger fires
   * - ``HAS_CGEN``
     - 1
     - The code generator is absent. ALU instructions whose code source is not the instruction trap as illegal, and the CGEN page reads as zero
   * - ``HAS_BUTTERFLY``
     - 1
     - The butterfly modes and twiddle ROM of the MAC cluster are absent, and ``MAC_BFLY`` and ``MAC_BFLY4`` trap as illegal

A page removed by a build option answers OKAY and reads zero at every
offset, including offsets that name no register. The pages of the core
reset scope (VALU, VMAC, CGEN and the EVT trigger registers) answer SLVERR
to the host during a core reset whether or not their unit is built.

Data formats
------------

A sample is one 32-bit word with the in-phase part I in bits 31:16 and the
quadrature part Q in bits 15:0, each a two's complement 16-bit number. A
bank row is four consecutive samples starting at an offset that is a
multiple of 4. On the AXI4 master, the sample at row offset k occupies bits
32k+31 to 32k of the beat, and system memory is little endian.

Clock and reset
===============

All logic runs on ``clk_i``. The antenna sample period at 61.44 Msps is 6
cycles. Every flop that holds control state is reset synchronously, and no
behaviour depends on initial values. Memory contents are undefined after a
hard reset.

Four reset scopes exist. The table below gives what each one resets and
what it leaves running.

.. list-table::
   :header-rows: 1
   :widths: 14 22 34 30

   * - Scope
     - Source
     - Resets
     - Keeps
   * - Hard
     - ``rst_ni`` low
     - Everything, including bank ownership and all registers
     - Nothing. Memory contents are undefined
   * - Core
     - ``GLB_CTRL.CORE_RST`` = 1
     - Controller, both sequencers and queues, both datapaths and accumulators, the code contexts, the trigger table and trigger status (see `Trigger timing`_), the fault state of both clusters, and the ownership of every bank owned by the ALU or MAC cluster (it becomes free)
     - DMA, front end, interrupt controller, mailbox, banks owned by the DMA or the front end, TCM and bank contents
   * - Channel
     - ``DFE_CTRL.RESET`` = 1 of one channel, also written through ``DFE_GROUP_CTRL``
     - That channel's FIR and resampler state, input and output FIFOs, buffer writer and sample counter state other than a preset value
     - The other channels and every register of the DFE page
   * - DMA abort
     - ``DMA_CTRL.ABORT`` written 1
     - Stops issuing AXI requests and bank accesses, waits for every outstanding response, then goes idle with cause ABORT
     - Everything else

``GLB_CTRL.CORE_RST`` is 1 after a hard reset, so the core is held in reset
until the host writes 0. No port accepts a transfer while the logic behind
it is in reset. ``rst_ni`` acts at the rising edges of ``clk_i``, so during a
hard reset every ``ready`` and ``valid`` output is low from the cycle after
the first edge with ``rst_ni`` low. Every ``valid`` output is also low in
the first cycle after a hard reset, because no request is pending then.
During a core reset the host gets SLVERR for the VALU, VMAC and CGEN pages
and for the trigger registers of the EVT page (offsets 0x100 to 0x1FF). A
front-end channel in reset or disabled holds its ``tready`` low. While a DMA
abort is in progress the DMA accepts no new start. The first cycle after a
reset ends is a normal cycle: a request presented in it is served.

Address map
===========

The controller's data accesses and the host use one address map, so one
register header serves both. The table below lists the regions.

.. list-table::
   :header-rows: 1
   :widths: 18 16 10 28 28

   * - Region
     - Base
     - Size
     - Controller
     - Host
   * - ITCM
     - 0x0_0000
     - 64 KiB
     - Fetch only. A load or store is an access fault
     - Read and write while the core is in reset, SLVERR otherwise
   * - DTCM
     - 0x1_0000
     - 8 KiB
     - Byte, halfword and word loads and stores
     - Read and write while the core is in reset, SLVERR otherwise
   * - Unmapped
     - 0x1_2000
     - 56 KiB
     - Access fault
     - DECERR
   * - Registers
     - 0x2_0000
     - 64 KiB
     - Word loads and stores
     - Word reads and writes
   * - Unmapped
     - 0x3_0000
     - 64 KiB
     - Access fault
     - DECERR

The register region holds one 4 KiB page per unit. The table below gives
the pages.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Page
     - Base
     - Contents
   * - GLB
     - 0x2_0000
     - Identification, build options, core reset
   * - EVT
     - 0x2_1000
     - Interrupt controller and the 16 triggers
   * - XBAR
     - 0x2_2000
     - Bank ownership commands and table, bank sample counters
   * - DMA
     - 0x2_3000
     - Descriptor DMA control and status
   * - VALU
     - 0x2_4000
     - ALU cluster status, fault record and retire counter
   * - VMAC
     - 0x2_5000
     - MAC cluster status, fault record, retire counter and result FIFO
   * - CGEN
     - 0x2_6000
     - Eight code contexts
   * - DFE
     - 0x2_7000
     - Four front-end channels and their group control
   * - MBX
     - 0x2_8000
     - Mailbox
   * - (none)
     - 0x2_9000
     - Unmapped pages. Access fault for the controller, DECERR for the host

Register access rules
---------------------

Registers are 32 bits wide and only word accesses are defined. A byte or
halfword access to the register region is an access fault for the
controller, and a host write with a strobe other than 1111 gets SLVERR. An
offset inside a page that names no register is an access fault for the
controller and SLVERR for the host. Reserved bits read as zero and ignore
writes. Access types are RO (read only, writes ignored), RW, W1C (write one
to clear), WO (reads return zero) and RC (read has a side effect, given in
the description).

The controller and the host share one register bus. The controller always
wins, and a host access waits until a cycle in which the controller makes
none, so host traffic never changes the controller's timing. The
controller uses the bus only in the memory stage of a register load or
store. A register store takes effect at the end of that cycle. A register
load's data is written to the register file in writeback and reaches a
later instruction one cycle later than DTCM data (section `Controller
timing`_).

Registers
=========

GLB page
--------

The global page identifies the block and holds the core reset. The table
below lists its registers.

.. list-table::
   :header-rows: 1
   :widths: 8 14 8 14 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``GLB_ID``
     - RO
     - 0x4D42_5001
     - Block identifier
   * - 0x004
     - ``GLB_BUILD``
     - RO
     - build
     - Bit 0 HAS_DFE, bit 1 HAS_CGEN, bit 2 HAS_BUTTERFLY, as built
   * - 0x008
     - ``GLB_CTRL``
     - RW
     - 0x0000_0001
     - Bit 0 CORE_RST. While 1 the core is in reset. Only the host can write it. A controller write is an access fault
   * - 0x00C
     - ``GLB_STATUS``
     - RO
     - 0x0000_0001
     - Bit 0 core in reset, bit 1 ALU cluster faulted, bit 2 MAC cluster faulted, bit 3 DMA busy
   * - 0x010
     - ``GLB_VERSION``
     - RO
     - 0x0000_0100
     - Release of the block. Bits 15:8 major, bits 7:0 minor (1.0)

EVT page
--------

The EVT page holds the interrupt controller and the triggers. The interrupt
sources and their bit positions in ``EVT_IRQ_STATUS`` and both enable
registers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Bit
     - Source
     - Set when
   * - 0
     - ALU_FAULT
     - The ALU cluster faults
   * - 1
     - MAC_FAULT
     - The MAC cluster faults
   * - 2
     - DMA_DONE
     - A descriptor with its interrupt flag completes
   * - 3
     - DMA_ERROR
     - The DMA stops on an error or after an abort
   * - 4
     - FE0_OVR
     - Front-end channel 0 overruns
   * - 5
     - FE1_OVR
     - Front-end channel 1 overruns
   * - 6
     - TRIG_MISS
     - A trigger fires on a later sample than its index
   * - 7
     - TRIG_LATE
     - A job starts later than 9 cycles after its trigger sample
   * - 8
     - TRIG_STALE
     - A trigger is armed for a sample already stored
   * - 9
     - H2C_BELL
     - The host writes ``MBX_H2C_BELL``
   * - 10
     - C2H_BELL
     - The controller writes ``MBX_C2H_BELL``
   * - 11
     - MAC_FIFO
     - A push into the full MAC result FIFO is dropped
   * - 12
     - FE2_OVR
     - Front-end channel 2 overruns
   * - 13
     - FE3_OVR
     - Front-end channel 3 overruns

The table below lists the EVT registers. Trigger t has its four registers
at 0x100 + 16t.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``EVT_IRQ_STATUS``
     - W1C
     - 0
     - Sticky status, one bit per source. A source event in the same cycle as a clear sets the bit
   * - 0x004
     - ``EVT_IRQ_EN_HOST``
     - RW
     - 0
     - Enables of ``irq_o``. ``irq_o`` is the OR of status AND this mask, registered
   * - 0x008
     - ``EVT_IRQ_EN_CTL``
     - RW
     - 0
     - Enables of the controller's external interrupt (mip.MEIP)
   * - 0x00C
     - ``EVT_GUARD``
     - RW
     - 0
     - Bits 15:0 interrupt guard in samples (see `Jobs and interrupts`_)
   * - 0x010
     - ``EVT_ARMED``
     - RO
     - 0
     - Bit t is trigger t's armed bit
   * - 0x014
     - ``EVT_MISSED``
     - W1C
     - 0
     - Bit t set when trigger t fired on a later sample than its index
   * - 0x018
     - ``EVT_LATE``
     - W1C
     - 0
     - Bit t set when trigger t's job started late
   * - 0x01C
     - ``EVT_STALE``
     - W1C
     - 0
     - Bit t set when trigger t was armed for a sample already stored
   * - 0x020
     - ``EVT_JOB``
     - RO
     - 0
     - Bits 3:0 number of the trigger that started the current job, bit 8 a job is running
   * - 0x024
     - ``EVT_JOB_LATE``
     - RO
     - 0
     - Cycles by which the most recent job start was late, saturating at 0xFFFF_FFFF
   * - 0x100+16t
     - ``EVT_TRIG_CFG``
     - RW
     - 0
     - Bit 0 ARM. Writing 1 arms the trigger, writing 0 disarms it, and it reads 0 once the trigger has fired. Bits 5:4 channel
   * - 0x104+16t
     - ``EVT_TRIG_INDEX_LO``
     - RW
     - 0
     - Sample index bits 31:0
   * - 0x108+16t
     - ``EVT_TRIG_INDEX_HI``
     - RW
     - 0
     - Sample index bits 47:32 in bits 15:0
   * - 0x10C+16t
     - ``EVT_TRIG_ENTRY``
     - RW
     - 0
     - Job entry address in the ITCM, bits 15:2

XBAR page
---------

The XBAR page changes and shows bank ownership and holds the bank sample
counters. The owner codes are NONE 0, ALU 1, MAC 2, DMA 3 and FE 4. The
table below lists the registers.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``XBAR_OWN_CMD``
     - WO
     - \-
     - Bits 1:0 operation (CLAIM 0, RELEASE 1, TRANSFER 2), bits 6:4 bank, bits 10:8 named current owner (RELEASE, TRANSFER), bits 14:12 new owner (CLAIM, TRANSFER). A rejected command is an access fault for the controller and SLVERR for the host
   * - 0x004
     - ``XBAR_OWN_TABLE``
     - RO
     - 0
     - Bits 4b+2:4b owner of bank b in effect, bit 4b+3 a change of bank b is in flight
   * - 0x040+8b
     - ``XBAR_RD_COUNT``
     - RW
     - 0
     - Samples read from bank b by accepted steps. A write sets the count
   * - 0x044+8b
     - ``XBAR_WR_COUNT``
     - RW
     - 0
     - Samples written to bank b by accepted steps. A write sets the count

DMA page
--------

The DMA page starts and watches the descriptor engine. The table below
lists its registers.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``DMA_CTRL``
     - WO
     - \-
     - Bit 0 START (starts the list at ``DMA_HEAD``, ignored while busy), bit 1 ABORT
   * - 0x004
     - ``DMA_HEAD``
     - RW
     - 0
     - System address of the first descriptor, bits 3:0 read as zero
   * - 0x008
     - ``DMA_STATUS``
     - RO
     - 0
     - Bit 0 BUSY, bit 1 DONE (the last list finished without error), bit 2 ERROR, bits 6:4 cause (NONE 0, SLVERR 1, DECERR 2, BANK 3, ABORT 4, DESC 5). START clears DONE, ERROR and cause
   * - 0x00C
     - ``DMA_CUR_DESC``
     - RO
     - 0
     - Address of the descriptor being transferred
   * - 0x010
     - ``DMA_ERR_DESC``
     - RO
     - 0
     - Address of the descriptor at which the list stopped on an error
   * - 0x014
     - ``DMA_DONE_COUNT``
     - RO
     - 0
     - Descriptors completed since the last START

VALU and VMAC pages
-------------------

Both cluster pages have the same layout. The result FIFO registers exist
only in the VMAC page. The table below lists the registers.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``VSEQ_STATUS``
     - RO
     - 0
     - Bit 0 FAULT, bit 1 BUSY (an instruction is queued or in flight), bits 5:4 cause (REFUSED 1, CONFIG 2), bits 10:8 queue level
   * - 0x004
     - ``VSEQ_FAULT_PC``
     - RO
     - 0
     - PC of the instruction that faulted
   * - 0x008
     - ``VSEQ_CTRL``
     - WO
     - \-
     - Bit 0 CLEAR. Clears FAULT, cause and the fault PC
   * - 0x00C
     - ``VSEQ_RETIRED``
     - RO
     - 0
     - Vector operations retired since the core reset, wrapping at 2^32. It increments in the retire cycle and a load in the next cycle sees it
   * - 0x010
     - ``VSEQ_ACC_OVF``
     - W1C
     - 0
     - Bit j set when accumulator j of any lane saturated (ALU, 8 bits) or when lane j's accumulator saturated (MAC, 4 bits). A read sees a saturating update from the cycle after it
   * - 0x020
     - ``VMAC_RES_MAX``
     - RO
     - 0
     - Magnitude squared of the oldest result FIFO entry
   * - 0x024
     - ``VMAC_RES_INDEX``
     - RC
     - 0
     - Bits 11:0 element index of the oldest entry. Reading it pops the FIFO
   * - 0x028
     - ``VMAC_RES_STATUS``
     - RW
     - 0
     - Bits 3:0 FIFO level (RO), bit 8 overflow (W1C)

``VSEQ_STATUS.BUSY`` is 1 while an operation is queued, or started and not
yet retired. A read in cycle m sees an entry pushed at the end of cycle m-1
or earlier, and an operation up to and including its retire cycle. After a
fault in cycle F (section `Faults`_), the queued entries and every operation
that the fault keeps from retiring count up to F, including an operation
whose configuration error is the fault. An operation that retires in F+1
counts up to F+1. BUSY therefore reads 1 in F+1 only when an operation
retires in F+1, and 0 from F+2 until a push is taken after the clear.

CGEN page
---------

Context c has its registers at 64c. A context holds two LFSRs A and B of up
to 25 bits, combined as a Gold code, and an OVSF generator. The table below
lists the registers of one context.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CGEN_POLY_A``
     - RW
     - 0
     - Bits 24:0 feedback taps of LFSR A, bit k the coefficient of x^(k+1). The degree is the highest set bit plus one
   * - 0x04
     - ``CGEN_POLY_B``
     - RW
     - 0
     - Feedback taps of LFSR B
   * - 0x08
     - ``CGEN_STATE_A``
     - RW
     - 0
     - Bits 24:0 state of LFSR A. A write loads the phase, a read returns the current state
   * - 0x0C
     - ``CGEN_STATE_B``
     - RW
     - 0
     - State of LFSR B
   * - 0x10
     - ``CGEN_MASK_AI``
     - RW
     - 0
     - Output mask of A for the I branch. The I chip is parity(A AND MASK_AI) XOR parity(B AND MASK_BI)
   * - 0x14
     - ``CGEN_MASK_BI``
     - RW
     - 0
     - Output mask of B for the I branch
   * - 0x18
     - ``CGEN_MASK_AQ``
     - RW
     - 0
     - Output mask of A for the Q branch
   * - 0x1C
     - ``CGEN_MASK_BQ``
     - RW
     - 0
     - Output mask of B for the Q branch
   * - 0x20
     - ``CGEN_OVSF``
     - RW
     - 0
     - Bits 8:0 code number, bits 19:16 log2 of the spreading factor (every value v gives SF = 2^v, and 2 to 9 are the factors 4 to 512 of section Code generator), bits 28:20 chip counter (read returns the current one, write loads it)
   * - 0x24
     - ``CGEN_JUMP_A``
     - RW
     - 0
     - x^N mod p_A(x) for the next jump
   * - 0x28
     - ``CGEN_JUMP_B``
     - RW
     - 0
     - x^N mod p_B(x) for the next jump
   * - 0x2C
     - ``CGEN_JUMP_N``
     - WO
     - \-
     - Writing N starts a jump. Both LFSR states are multiplied by their jump polynomial modulo their feedback polynomial and the OVSF chip counter advances by N
   * - 0x30
     - ``CGEN_CFG``
     - RW
     - 0
     - Bit 0 Gold enable (0 gives a constant +1 chip), bit 1 OVSF enable, bit 2 zero code (every chip reads as zero), bit 3 Fibonacci form of LFSR A, bit 4 Fibonacci form of LFSR B

DFE page
--------

Channel ch (0 to 3) has its registers at 256ch, and the group registers
follow at 0x400. The table below lists the registers of one channel.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``DFE_CTRL``
     - RW
     - 0x0000_0002
     - Bit 0 ENABLE, bit 1 RESET (channel reset), bits 3:2 log2 of the decimation (1, 2, 4, 8)
   * - 0x04
     - ``DFE_TAPS``
     - RW
     - 1
     - Bits 6:0 number of taps, 1 to 32 at decimation 1 and 1 to 64 at decimation 2, 4 or 8
   * - 0x08
     - ``DFE_BUF``
     - RW
     - 0
     - Bits 2:0 first bank, bits 6:4 second bank, bits 11:8 log2 of the segment length (6 to 12)
   * - 0x0C
     - ``DFE_BUF_BASE``
     - RW
     - 0
     - Bits 11:0 segment base offset, a multiple of the segment length
   * - 0x10
     - ``DFE_COUNT_LO``
     - RW
     - 0
     - Index of the next output sample, bits 31:0. Writable while the channel is in reset
   * - 0x14
     - ``DFE_COUNT_HI``
     - RW
     - 0
     - Bits 15:0 index bits 47:32
   * - 0x18
     - ``DFE_STATUS``
     - W1C
     - 0
     - Bit 0 overrun (sticky)
   * - 0x1C
     - ``DFE_LOST_LO``
     - RO
     - 0
     - First lost index bits 31:0
   * - 0x20
     - ``DFE_LOST_HI``
     - RO
     - 0
     - First lost index bits 47:32
   * - 0x40+4k
     - ``DFE_COEF``
     - RW
     - 0
     - Bits 15:0 coefficient k (k = 0 to 31) of the symmetric FIR, two's complement
   * - 0xE0
     - ``DFE_RS_CTRL``
     - RW
     - 0
     - Bit 0 ENABLE of the resampler
   * - 0xE4
     - ``DFE_RS_STEP``
     - RW
     - 0x8000_0000
     - Ratio r = 1/2 + STEP / 2^32 in filter outputs per output
   * - 0xE8
     - ``DFE_RS_TAU0``
     - RW
     - 0
     - Fraction of tau(0), in units of 2^-32
   * - 0xEC
     - ``DFE_RS_TIME_INT``
     - RO
     - 0
     - Filter output number of the next output's time, modulo 2^32. A read captures the fraction for ``DFE_RS_TIME_FRAC``
   * - 0xF0
     - ``DFE_RS_TIME_FRAC``
     - RO
     - 0
     - Fraction of the next output's time, as captured by the last read of ``DFE_RS_TIME_INT``

The table below lists the group registers, which act on several channels in
one write.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x400
     - ``DFE_GROUP_CTRL``
     - WO
     - 0
     - Bits 3:0 CHANNELS, bit 8 ENABLE, bit 9 RESET, bit 12 WRITE_ENABLE, bit 13 WRITE_RESET. Each selected channel takes ENABLE when WRITE_ENABLE is 1 and RESET when WRITE_RESET is 1
   * - 0x404
     - ``DFE_GROUP_MASK``
     - RW
     - 0
     - Bits 3:0 channels that a ``DFE_GROUP_STEP`` write reaches
   * - 0x408
     - ``DFE_GROUP_STEP``
     - WO
     - 0
     - Written to ``DFE_RS_STEP`` of every channel in ``DFE_GROUP_MASK`` in one cycle

MBX page
--------

The mailbox carries four message words in each direction. The table below
lists its registers.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 10 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00+4i
     - ``MBX_H2C_MSG``
     - RW
     - 0
     - Host to controller word i. Written by the host, read by both
   * - 0x10+4i
     - ``MBX_C2H_MSG``
     - RW
     - 0
     - Controller to host word i. Written by the controller, read by both
   * - 0x20
     - ``MBX_H2C_BELL``
     - WO
     - \-
     - A host write sets H2C_BELL in ``EVT_IRQ_STATUS``
   * - 0x24
     - ``MBX_C2H_BELL``
     - WO
     - \-
     - A controller write sets C2H_BELL in ``EVT_IRQ_STATUS``

A write by the wrong side to a message word or doorbell is ignored and
answers OKAY. The test programs of the project end by writing a nonzero
word to ``MBX_C2H_MSG0`` (1 for pass, any other value a fail code).

Controller
==========

The controller implements RV32IM with Zicsr in machine mode. It has five
stages: fetch (IF), decode (ID), execute (EX), memory (MEM) and writeback
(WB). It issues at most one instruction per cycle, forwards every result
that exists, and stalls only for the hazards listed in
`Controller timing`_.

Instructions come from the ITCM. A fetch outside the ITCM is an instruction
access fault. Data accesses go to the DTCM or the register region. A
misaligned load or store traps with the misaligned cause, and is never split.

CSRs
----

The table below lists the CSRs. Any other CSR number, and a write to a read
only CSR, is an illegal instruction.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - Number
     - Name
     - Access
     - Contents
   * - 0x300
     - ``mstatus``
     - RW
     - MIE (bit 3), MPIE (bit 7). MPP (bits 12:11) reads 11. Other bits read 0
   * - 0x301
     - ``misa``
     - RO
     - 0x4000_1100 (RV32, I, M)
   * - 0x304
     - ``mie``
     - RW
     - MEIE (bit 11), ALU fault (bit 16), MAC fault (bit 17)
   * - 0x305
     - ``mtvec``
     - RW
     - Trap vector, direct mode only. Bits 1:0 read 0
   * - 0x340
     - ``mscratch``
     - RW
     - Scratch
   * - 0x341
     - ``mepc``
     - RW
     - Exception PC. Bits 1:0 read 0
   * - 0x342
     - ``mcause``
     - RW
     - Trap cause
   * - 0x343
     - ``mtval``
     - RW
     - Faulting address, or the instruction word for an illegal instruction, or the PC for EBREAK, else 0
   * - 0x344
     - ``mip``
     - RO
     - MEIP (bit 11), ALU fault pending (bit 16), MAC fault pending (bit 17)
   * - 0xB00, 0xB80
     - ``mcycle``, ``mcycleh``
     - RW
     - Cycles since the core reset ended
   * - 0xB02, 0xB82
     - ``minstret``, ``minstreth``
     - RW
     - Instructions retired. A read returns the count of instructions retired before the reading one
   * - 0xF11 to 0xF14
     - ``mvendorid``, ``marchid``, ``mimpid``, ``mhartid``
     - RO
     - 0
   * - 0x7C0, 0x7C1, 0x7C2
     - ``lp0start``, ``lp0end``, ``lp0count``
     - RW
     - Hardware loop 0 (inner): first instruction, last instruction, iterations left
   * - 0x7C4, 0x7C5, 0x7C6
     - ``lp1start``, ``lp1end``, ``lp1count``
     - RW
     - Hardware loop 1 (outer)

Traps
-----

Exceptions are precise. The table below lists the trap causes written to
``mcause``.

.. list-table::
   :header-rows: 1
   :widths: 14 28 58

   * - mcause
     - Cause
     - Raised by
   * - 0
     - Instruction misaligned
     - A taken branch or jump whose target is not a multiple of 4. The branch traps, mtval is the target
   * - 1
     - Instruction access fault
     - Fetch outside the ITCM
   * - 2
     - Illegal instruction
     - An unknown or reserved encoding, an unknown CSR, a write to a read-only CSR, and every failed vector check of `Vector instruction checks`_
   * - 3
     - Breakpoint
     - EBREAK
   * - 4, 6
     - Load, store misaligned
     - Natural alignment violated
   * - 5, 7
     - Load, store access fault
     - An unmapped address, a load or store to the ITCM, a byte or halfword access to the register region, an offset that names no register, a controller write to ``GLB_CTRL``, and a rejected ownership command
   * - 11
     - ECALL
     - ECALL
   * - 0x8000_000B
     - External interrupt
     - Enabled EVT sources (mip.MEIP)
   * - 0x8000_0010
     - ALU cluster fault
     - ``VSEQ_STATUS.FAULT`` of the ALU cluster
   * - 0x8000_0011
     - MAC cluster fault
     - ``VSEQ_STATUS.FAULT`` of the MAC cluster

A trap saves the PC of the trapping instruction in ``mepc``, copies MIE to
MPIE and clears MIE, and continues at ``mtvec``. MRET restores MIE from
MPIE, sets MPIE and continues at ``mepc``. When several interrupts are
pending, the ALU fault is taken first, then the MAC fault, then the external
interrupt.

Hardware loops
--------------

Two hardware loops run without overhead. Loop l repeats the instructions
from ``lplstart`` to ``lplend`` (both inclusive). When the fetch stage
fetches the instruction at ``lplend`` while ``lplcount`` is greater than 1,
it fetches ``lplstart`` next without a bubble and the count decreases by
one when that instruction leaves execute. When the count is 1 the loop
falls through and the count becomes 0. A count of 0 disables the loop.
Loop 0 is checked before loop 1, so loop 0 is the inner loop. When both
end on one instruction and loop 0 falls through, loop 1 takes its redirect
in the same fetch.

A taken branch or jump at ``lplend`` goes to its target and leaves the
count unchanged. A trap taken on the instruction at ``lplend`` leaves the
count unchanged, so the loop continues after MRET returns to it. A loop
CSR written by an instruction at address a takes effect for fetches from
a+12 on, so the last write to a loop's CSRs must come at least two
instructions before its ``lplend`` instruction is reached.

Vector issue
------------

Opcode custom-0 carries ALU cluster instructions and custom-1 MAC cluster
instructions (section `Vector instructions`_). The rs1 and rs2 values are
read in execute, with forwarding as for any instruction. The checks of
`Vector instruction checks`_ are made in execute. A failing check is an
illegal-instruction trap. A passing instruction enters its cluster queue
at the end of execute.

When the queue is full, the instruction waits in execute. It enters the
queue at the end of the cycle after the cluster starts its oldest entry.
The faulted check is repeated in every cycle of the wait and in the push
cycle, so a fault raised during the wait turns the waiting instruction into
its trap. A faulted cluster's queue takes no writes. This wait is the only
data-dependent wait of the controller, and the reference model computes it
from the cluster's start cycles.

Jobs and interrupts
-------------------

A job is the code that a trigger starts. The controller waits for a job
with WFI. When a trigger fires while the controller waits, the job's first
instruction, at the trigger's entry address, is in execute exactly 9 cycles
after the trigger sample entered its bank. A job runs until the next WFI
enters execute. A job start wins over an interrupt in the same cycle. From
a job start to the WFI that ends the job, the external interrupt is held
pending and is taken only after that WFI.

The external interrupt is taken only while no job runs and while every
armed trigger's index is more than ``EVT_GUARD`` samples ahead of its
channel's guard index (section `Indices for the trigger unit`_). Otherwise it stays pending. A trigger whose
channel is not running (section `Channel control`_) does not hold the
interrupt, because such a channel stores no further sample. A handler that
returns to WFI within s x ``EVT_GUARD`` - 10 cycles of being taken keeps
every job start on time, where s is the shortest spacing in cycles between
the ready cycles of the channel's outputs. At 61.44 Msps s is 6D with the
resampler off or with r of 1 or more, and 3 with r below 1, because the two
outputs that one filter output completes are ready 3 cycles apart.

The ALU and MAC fault interrupts are never held by a job. A cluster fault
is taken at a latency that follows from the program, so a job that waits
for a retire counter of a faulted cluster reaches its handler instead of
hanging.

Controller timing
-----------------

Every hazard has a fixed penalty. The table below gives the cycles lost
against one instruction per cycle. A penalty is the number of cycles for
which execute holds no instruction, or holds one instruction longer than one
cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Case
     - Cycles
     - Rule
   * - Taken branch, JAL, JALR, MRET
     - 2
     - Resolved in execute. The target is in execute 3 cycles after the branch
   * - Not taken branch
     - 0
     - Fetch continues in sequence
   * - DTCM load followed by a dependent instruction
     - 1
     - The dependent instruction is in execute 2 cycles after the load. A dependent branch or JALR is given in the next row
   * - DTCM load followed by a dependent branch or JALR
     - 2
     - The branch or JALR is in execute 3 cycles after the load, so one instruction between them leaves 1 cycle
   * - Register load followed by a dependent instruction
     - 2
     - The read data is not forwarded. The dependent instruction is in execute 3 cycles after the load, so one instruction between them leaves 1 cycle
   * - MUL, MULH, MULHSU, MULHU followed by a dependent instruction
     - 1
     - The product is forwarded from the memory stage's end
   * - DIV, DIVU, REM, REMU
     - 33
     - The divide stays 34 cycles in execute, for every operand value including division by zero and overflow
   * - CSR instruction
     - 0
     - Read and written in execute. The next instruction sees the new value
   * - Hardware loop redirect
     - 0
     - See `Hardware loops`_
   * - Exception
     - 3
     - Taken in the memory stage. The handler's first instruction is in execute 3 cycles after the trapping instruction's memory stage
   * - Interrupt
     - 3
     - Taken on the instruction in execute, which does not complete. The handler's first instruction is in execute 4 cycles later. A divide in execute completes first, and a bubble in execute delays the interrupt to the next instruction
   * - Full cluster queue
     - data
     - See `Vector issue`_
   * - WFI with a job start due
     - \-
     - The job's first instruction is in execute 4 cycles after the WFI's execute cycle, or 9 cycles after the trigger sample, whichever is later

A job start is on time when the WFI enters execute no later than 5 cycles
after the trigger sample entered its bank. A WFI that enters execute while
no job start or interrupt is due makes the controller wait from the next
cycle. An interrupt that arrives during the wait is taken with ``mepc`` set
to the instruction after the WFI, and its handler's first instruction is
in execute 4 cycles after the cycle in which it became pending, enabled and
allowed. While ``mstatus.MIE`` is 0, an interrupt that is pending, enabled
in ``mie`` and allowed ends the wait without a trap. The instruction after
the WFI is then in execute 4 cycles after the cycle in which the interrupt
became pending, enabled and allowed. If that cycle is the WFI's execute
cycle or earlier, the controller waits for one cycle, and the instruction
after the WFI is in execute 5 cycles after the WFI.

Controller details
------------------

The rules below complete the controller's timing and behaviour.

* Address 0 is presented to the ITCM in cycle 0, the first cycle after the
  core reset ends. That instruction is in execute in cycle 3 and in
  writeback in cycle 5. A job start presents the entry address in the cycle
  of the start pulse, so the entry instruction is in execute 3 cycles later.
* Only registers that an instruction reads count as uses for the load-use
  and multiply-use penalty. Store data and branch operands are uses. A
  destination of x0 creates no hazard, and an instruction that decodes as
  illegal never waits. An illegality that follows from the instruction word
  and the build alone is found in decode. This covers an unknown CSR, a
  write to a read-only CSR, and every vector check except the length, the
  MAC product shift and the faulted check.
* A register load holds its dependent instruction in decode while the load
  is in execute and in the memory stage, and execute holds a bubble in those
  cycles. A DTCM load holds a dependent branch or JALR in the same way. A
  younger instruction that writes the same register between them hides the
  load, and the dependent instruction then waits only for that
  instruction. Store data and store addresses, vector operands, branch and
  JALR operands, CSR sources and multiply and divide operands all count as
  uses. The penalty follows program order across a hardware loop redirect,
  so a register load at ``lplend`` delays a dependent instruction at
  ``lplstart`` by 2 cycles.
* A register load is in writeback and retires in the same cycles as a DTCM
  load. Its bubbles count in ``mcycle`` and not in ``minstret``. An
  interrupt that becomes due in a bubble is taken on the dependent
  instruction when it enters execute, with ``mepc`` set to that instruction.
  A register load that traps adds no penalty, because the trap flushes the
  dependent instruction. A load into x0 still reads the register.
* A read of ``mcycle`` in execute in cycle t returns t. A write of X in
  cycle t makes a read in cycle t+k return X+k-1, and ``mcycleh`` works the
  same on bits 63:32. A write to one half loads that half and keeps the
  other, so the 64-bit counter does not advance in the write cycle. The
  same holds for ``minstret`` and ``minstreth``. An instruction retires when it leaves the memory stage
  without a trap, and WFI retires. A write of X to ``minstret`` makes the
  next instruction read X.
* An interrupt is taken in preference to an exception detected in execute
  on the same instruction, with ``mepc`` set to its PC. An interrupt that is
  due while a WFI is in execute is taken on the WFI, with ``mepc`` set to
  the WFI. A job still runs in its WFI's execute cycle w, so a held external
  interrupt is taken from w+1, with ``mepc`` set to the instruction after
  the WFI. With ``mstatus.MIE`` at 0, such a held interrupt ends the wait
  in w+1 without a trap. An external interrupt held by the interrupt guard
  does not end a wait until the guard lets it through.
* ``in_job`` rises in the cycle after the start pulse and falls in the cycle
  after the WFI's execute cycle. The controller waits from the cycle after
  the WFI's execute cycle through the cycle of the start pulse or of the
  waking interrupt. Entry bits 1:0 are ignored.
* In the register region a misaligned access takes the misaligned cause.
  An aligned byte or halfword access is an access fault decided in execute,
  and it never reaches the bus. Every data address at or above 0x4_0000 is
  an access fault.
* A trap in the memory stage on the instruction at ``lplend`` (a refused
  register access or a dropped push) gives back the loop count it took in
  execute. MRET at ``lplend`` counts as a jump and keeps the count.
  ``lplstart`` and ``lplend`` hold bits 15:2, and the other bits read 0.
  ``lplcount`` holds all 32 bits.
* FENCE is a no-op. FENCE.I and the other MISC-MEM encodings are illegal,
  and so is a write to ``misa``.
* ``mtval`` is the PC for a fetch access fault and the target for a
  misaligned jump or branch, which writes no link register.
* The controller pushes in any execute cycle in which the queue is neither
  full nor faulted. The queue entry holds ``len`` = rs1 bits 12:0, ``data``
  = rs1, ``operand`` = rs2 and ``mods`` = the rd field.
* A pushed instruction that the cluster reports as dropped (see `Faults`_)
  traps as illegal in its memory stage, with ``mtval`` holding the
  instruction.
* The host TCM port returns read data in the next cycle. A host ITCM write
  with a strobe other than 1111 is a read and a merged write in the next
  cycle, and the host slave presents no request in that cycle.

Vector instructions
===================

Encoding
--------

Vector instructions use the R-type layout. The table below gives the
fields.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Bits
     - Field
     - Use
   * - 6:0
     - opcode
     - 0001011 custom-0 (ALU cluster), 0101011 custom-1 (MAC cluster)
   * - 11:7
     - rd
     - Modifiers of an operation. Must be 0 for a configuration write
   * - 14:12
     - funct3
     - 000 operation, 001 configuration write. Others are illegal
   * - 19:15
     - rs1
     - Operation: length L (2 to 4096). Configuration write: the data word
   * - 24:20
     - rs2
     - Operation: the operand word. Must be 0 for a configuration write
   * - 31:25
     - funct7
     - Operation number, or the configuration register index

In assembly a vector operation is written with ``.insn r``, for example
``.insn r 0x0b, 0, 0, x1, a0, a1`` for an ALU correlate of length a0 in one
stream mode with operand a1.

ALU operations
--------------

The ALU operations are listed below. A, B and S are the cluster's streams,
and code_j(n) is the code of accumulator j for element n (section
`Codes`_).

.. list-table::
   :header-rows: 1
   :widths: 8 10 22 60

   * - funct7
     - Name
     - Load modes
     - Function
   * - 0
     - CORR
     - ONE, TWO, BCAST
     - Correlate: acc[lane][j] += code_j(n) x sample, for all 8 j, with dumps (section `Dumps`_)
   * - 1
     - DESCR
     - ONE
     - Descramble: S[n] = sat16(code_0(n) x A[n])
   * - 2
     - ADD
     - OPND
     - S[n] = sat16(A[n] + i^r x B[n])
   * - 3
     - SUB
     - OPND
     - S[n] = sat16(A[n] - i^r x B[n])
   * - 4
     - MAX
     - OPND
     - S[n] = (max(A.I, B.I), max(A.Q, B.Q))
   * - 5
     - MIN
     - OPND
     - S[n] = (min(A.I, B.I), min(A.Q, B.Q))
   * - 6
     - THR
     - ONE
     - S[n] = A[n] when abs(A.I) + abs(A.Q) >= T, else 0

sat16 saturates I and Q separately to the range -32768 to 32767. The
operand word gives r in bits 1:0 for ADD and SUB, and the threshold T in
bits 16:0 for THR. For CORR and DESCR, operand bit 31 conjugates context
codes in composition. Other operand bits are ignored.

The modifier field of an ALU operation holds the load mode in bits 1:0
(ONE 0, TWO 1, OPND 2, BCAST 3), the code source in bits 3:2 (INSTR 0, CTX
1, CTXB 2, COMP 3) and CLR in bit 4, which clears every accumulator before
the first update. The load modes are given in `Load modes`_.

MAC operations
--------------

The MAC operations are listed below. The product shift sh of CMAC and MAG2
is operand bits 2:0 and must be 0 to 4. The modifier field holds CONJ in bit 0, which
conjugates B, and CLR in bit 1. Bits 4:2 must be 0. Operation number 7 is
not used. DEMAP takes its constellation and weight source from the operand
word (section `Soft-bit demapper`_), and CONJ and CLR have no effect on it.

.. list-table::
   :header-rows: 1
   :widths: 8 10 82

   * - funct7
     - Name
     - Function
   * - 0
     - CMAC
     - acc[lane] += (A[n] x B[n]) >> sh, with dumps
   * - 1
     - CMUL
     - S[n] = sat16(round(A[n] x B[n] / 2^15))
   * - 2
     - MAG2
     - acc[lane] += (A.I^2 + A.Q^2) >> sh, with dumps
   * - 3
     - SEARCH
     - Running maximum of A.I^2 + A.Q^2 over the vector with its element index, earliest index on a tie. At retire the maximum and index enter the result FIFO
   * - 4
     - BFLY
     - Butterfly n of one radix-2 decimation-in-time stage: S[2n] and S[2n+1] from A[n] and B[n] (section `Butterflies`_)
   * - 5
     - COPY
     - S[n] = A[n]. With a bit-reversed A stream this is the FFT reorder pass
   * - 6
     - BFLY4
     - Butterfly n of one radix-4 decimation-in-time stage: S[4n] to S[4n+3] from two elements each of paired A and B streams (section `Radix-4 butterflies`_)
   * - 8
     - DEMAP
     - Soft bits of the symbols A[n] as signed 8-bit LLRs, packed four to an S word (section `Soft-bit demapper`_)

Configuration registers
-----------------------

A configuration write (funct3 001) writes the rs1 value to the cluster's
configuration register named by funct7. It travels through the queue in
program order and applies to the next operation that starts after it. The
table below lists the configuration registers. An index not listed is
illegal.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Index
     - Name
     - Fields
   * - 0, 2, 4
     - ``DESC_A0``, ``DESC_B0``, ``DESC_S0``
     - Bits 11:0 start offset, bits 14:12 bank, bits 17:16 mode (LINEAR 0, CIRC 1, BITREV 2, PAIRED 3), bits 29:18 stride (two's complement, -2048 to 2047)
   * - 1, 3, 5
     - ``DESC_A1``, ``DESC_B1``, ``DESC_S1``
     - Bits 11:0 circular base, bits 28:16 circular length in samples (CIRC), bits 19:16 log2 span (BITREV, 1 to 12), or bits 19:16 log2 J (PAIRED, 2 to 11)
   * - 6
     - ``POST``
     - Bits 12:0 dump period P (0 for no dump, up to 4096), bits 20:16 dump shift (0 to 31)
   * - 7
     - ``CODE``
     - ALU only. Bits 3j+2:3j the instruction code of accumulator j
   * - 8
     - ``CTXBASE``
     - ALU only. Bits 2:0 context base
   * - 9
     - ``DEMAP_SCALE``
     - MAC only. Bits 14:0 amplitude a of the demapper's constellation (1 to 32767), bits 20:16 LLR shift sh (0 to 31)
   * - 10
     - ``DEMAP_WEIGHT``
     - MAC only. Bits 15:0 constant weight of the demapper, two's complement

Every configuration register is 0 after a core reset.

Vector instruction checks
-------------------------

The controller checks every vector instruction in execute. Any of the
following is an illegal-instruction trap:

* funct3 other than 000 and 001, or a nonzero rd or rs2 field of a
  configuration write, or a configuration index not listed for the cluster
  (0 to 8 for the ALU cluster, 0 to 6, 9 and 10 for the MAC cluster);
* an operation number that the cluster does not have (the MAC cluster has
  0 to 6 and 8), or ``MAC_BFLY`` or ``MAC_BFLY4`` in a build without the
  butterfly. ``MAC_DEMAP`` is part of every build with the MAC cluster;
* for an operation, a length L outside 2 to 4096 (the full 32-bit rs1 value
  is compared);
* an ALU load mode not listed for the operation, a code source other than
  INSTR for an operation other than CORR and DESCR, or a code source other
  than INSTR in a build without the code generator;
* a MAC product shift above 4 for CMAC and MAG2, or nonzero MAC modifier
  bits 4:2 (BFLY4 included);
* a cluster that is absent from the build, or whose ``VSEQ_STATUS.FAULT``
  is set.

Stream descriptors
------------------

A stream descriptor names a bank, a start offset, a stride and a mode.
Element n of a stream has the offset given below, where o is the start
offset, s the stride, c the circular base and len the circular length.

.. list-table::
   :header-rows: 1
   :widths: 14 44 42

   * - Mode
     - Offset of element n
     - Rules
   * - LINEAR
     - (o + n x s) mod 4096
     - Any stride
   * - CIRC
     - c + ((o - c + n x s) mod len)
     - c and len multiples of 4, c + len <= 4096, c <= o < c + len, 4 x abs(s) <= len
   * - BITREV
     - (o + rev(n mod 2^span) + (n - n mod 2^span)) mod 4096, where rev reverses the low span bits
     - Stride ignored
   * - PAIRED
     - (o + 2 floor(n / 4) + J (floor(n / 2) mod 2) + (n mod 2)) mod 4096
     - J = 2^j with j from 2 to 11. Stride ignored. Only BFLY4 A and B streams

A paired stream reads runs of two consecutive samples that alternate
between offset o and offset o + J: elements 0 to 7 are at o, o+1, o+J,
o+J+1, o+2, o+3, o+J+2 and o+J+3. Its offsets wrap modulo 4096 like those
of a LINEAR stream, so a run may end at 4095 and continue at 0. The two
samples of a run are consecutive offsets, which lie in different
sub-blocks, so a step of two elements never meets itself at a sub-block.

A descriptor that breaks its rules, a reserved mode, or two streams of one
instruction on one bank is a configuration error that faults the cluster
at the instruction's start. Only the streams that an operation uses are
checked. A PAIRED stream used by any operation other than BFLY4 (ALU
operations included) is a configuration error.

Load modes
----------

The ALU load modes are listed below. Unused lanes are masked, and their
input registers hold their value.

.. list-table::
   :header-rows: 1
   :widths: 12 30 30 28

   * - Mode
     - Lanes 0 to 3
     - Lanes 4 to 7
     - Streams
   * - ONE
     - Elements 4g to 4g+3 of A
     - Masked
     - A, and S for DESCR and THR
   * - TWO
     - Elements of A
     - The same elements of B, same code phase
     - A, B
   * - OPND
     - A as input, B as second operand
     - Masked
     - A, B, S
   * - BCAST
     - Lane k holds A[n-7+k] from an 8-sample delay line
     - Same
     - A (one sample per step)

In BCAST the delay line is cleared at the start, so lane k holds zero while
n-7+k is negative.

Element rate
------------

The element rate of an operation is fixed at its start. Each stream allows a
rate from its descriptor: 4 elements per cycle for an odd stride, 2 for a
stride of 2 modulo 4 and for PAIRED, and 1 for a stride of 0 modulo 4 and
for BITREV. BCAST allows 1. The rate is the largest of 4, 2, 1, 1/2, 1/4,
1/8 and 1/16 elements per cycle that all of these hold for:

* every stream of the operation allows it (A, B and S of element
  operations, and only the read streams of CORR, CMAC, MAG2 and SEARCH,
  whose S stream is paced by the dump rule below, and of DEMAP, whose S
  stream is paced by its byte packing);
* for DEMAP at 64QAM, the rate is at most 2;
* for CORR with a dump period P > 0 in ONE or TWO mode, the elements per
  step divide P, and rate x R / P <= c, where R is 8 in ONE mode and 16 in
  TWO mode and c is the rate the S stream allows;
* for CMAC and MAG2 with a dump period P > 0, the elements per step divide
  P, and rate / P <= c.

BFLY and BFLY4 are the exceptions to these rules. BFLY runs at 2
butterflies per cycle, and it needs A and B streams that allow at least 2
elements per cycle and an S stream that allows 4. Any other combination is
a configuration error.

BFLY4 runs at 1 butterfly per cycle. Its length L is the number of
butterflies, and it issues L steps of 2 elements at A and B, so each of
them reads 2L elements. The configuration errors of a BFLY4 are listed
below. Each one faults the cluster at the start with cause CONFIG:

* an A or B stream that is not PAIRED;
* A and B streams with different J;
* a PAIRED stream whose log2 J is outside 2 to 11;
* an S stream that does not allow 4 elements per cycle (PAIRED included);
* an odd L;
* a stage s above 8;
* the configuration errors of every operation: a descriptor that breaks its
  rules, two streams on one bank, and a dump period above 4096.

A rate of 4, 2 or 1 issues one step of 4, 2 or 1 elements per cycle. A
rate of 1/2, 1/4, 1/8 or 1/16 issues one step of 1 element every 2, 4, 8 or
16 cycles. An operation of length L has G = ceil(L / e) steps of e elements,
the last one possibly partial.

Codes
-----

A code is 3 bits: a zero flag in bit 2 and a rotation r in bits 1:0. It
multiplies a sample by i^r, or by zero when the zero flag is set, so
i x (I, Q) = (-Q, I). Negation saturates, so -(-32768) is 32767. The code
of accumulator j for element n comes from the source given by the
operation's code source:

* INSTR: ``CODE`` bits 3j+2:3j, the same for every element;
* CTX: chip n of context j;
* CTXB: chip n of context (``CTXBASE`` + j) mod 8;
* COMP: the instruction code composed with chip n of context (``CTXBASE``
  + j) mod 8. The zero flags are ORed and the rotations add modulo 4. With
  operand bit 31 set, the context's rotation is negated first.

Chip n means the n-th chip that the context delivers after the operation
starts. In ONE and TWO mode a context delivers one chip per element and A
and B of one element share a chip. In BCAST it delivers one chip per
element, and every lane takes the same chip.

Dumps
-----

A CORR with a dump period P > 0 dumps its accumulators at the end of every
period. A dump sums the lanes of each stream separately (lanes 0 to 3 for
A, lanes 4 to 7 for B in TWO mode), shifts right arithmetically by the
``POST`` shift with convergent rounding (round half to even), saturates to
16 bits per part, sends the results to the S stream in order (stream A
codes 0 to 7, then stream B codes 0 to 7) and clears the dumped
accumulators. Elements after the last full period stay in the accumulators.
With P = 0 nothing is dumped, and accumulation continues across
instructions until an operation with CLR.

In BCAST mode there is no lane sum. Accumulator j accumulates elements n
with n >= 7 + 8j only, and it is dumped after element n whenever
n - 6 - 8j is a positive multiple of P. P must then be a multiple of 8 and
at least 64, otherwise the operation is a configuration error. A dump of
accumulator j sends lanes 0 to 7 in order, so the results come in lag order
8j + k.

The accumulators saturate at 32 bits per part. A saturating update sets
the sticky bit j of ``VSEQ_ACC_OVF``.

Vector timing
=============

The cycle numbers in this section are relative to the start cycle s of one
operation. A step is presented at a crossbar port in cycle p, enters its
bank in cycle p+1, and returns read data at the port in cycle p+3.

Queue and start
---------------

Each cluster has a queue of 4 entries for operations and configuration
writes. An entry pushed at the end of execute cycle e can start in cycle
e+1 at the earliest. A configuration write at the head of the queue starts
in the first cycle it is there and frees its entry. An operation at the
head starts in the first cycle s that meets all of the following rules:

#. s is after the cycle in which the previous operation of the cluster
   presented its last read step. When the previous operation is a BFLY4 and
   the new one is not, its last element group counts in the cycle after its
   last read step, so s is at least two cycles after that step;
#. every bank read by the operation has no access of an earlier operation
   presented at or after s+1;
#. the operation's S bank has no access of an earlier operation presented
   at or after its first store cycle;
#. the S port has no store of an earlier operation presented at or after
   the operation's first store cycle;
#. the operation's retire cycle is not earlier than the retire cycle of any
   earlier BFLY4 or DEMAP of the cluster that has not retired.

Rule 5 keeps retires in program order behind a BFLY4 or a DEMAP, whose
results come later than those of the other MAC operations, so a poll of
``VSEQ_RETIRED`` that counts a younger operation also sees every result of
the BFLY4 or DEMAP in its bank. An operation held by it starts in the first
cycle in which its own retire cycle is at or after the BFLY4's or
DEMAP's. Retires of other operations need not be in program order: an
operation without stores may retire before an earlier one that stores. A BFLY4 followed by a BFLY4 needs no gap, because the
first step of a BFLY4 forms no butterfly. Every rule uses each operation's
own cycles from the pipeline tables below.

The accumulator rule of the architecture (no accumulator still being
updated) follows from rule 1, because every operation updates its
accumulators at the same depth. A queue entry frees in its start cycle. An
operation that meets a configuration error faults in its start cycle and
presents nothing. Its start cycle follows rules 1 to 5 with the cycles that
its fields give.

ALU cluster pipeline
--------------------

The table below gives the cycles of the ALU cluster. Step g is presented
at the read ports in cycle s + 1 + g x k, where k is the step interval (1
for rates of 1 and more).

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycle
   * - Read step g presented at the A and B ports
     - s + 1 + g k
   * - Read step g enters its bank
     - s + 2 + g k
   * - Read data of step g at the port
     - s + 4 + g k
   * - Element results of step g presented at the S port
     - s + 7 + g k
   * - Accumulator update of step g
     - s + 6 + g k
   * - First result of a dump after step g presented at the S port
     - s + 10 + g k

Dump results leave at c results per cycle, where c is the rate that the S
stream allows, so a dump of R results occupies the S port for ceil(R / c)
cycles.

An operation retires in the cycle its last result enters its bank, or in
the cycle of its last accumulator update if that is later. The retire
increments ``VSEQ_RETIRED``.

MAC cluster pipeline
--------------------

The MAC cluster uses the same step timing through four stages: the real
products, their sums, the accumulation or butterfly add, and the rounding
and saturation. The table below gives its cycles.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycle
   * - Read step g presented at the A and B ports
     - s + 1 + g k
   * - Read data of step g at the port
     - s + 4 + g k
   * - Accumulator update of step g
     - s + 7 + g k
   * - Running maximum update of step g (SEARCH)
     - s + 8 + g k
   * - Element results of step g presented at the S port
     - s + 9 + g k
   * - Dump result after step g presented at the S port
     - s + 11 + g k

BFLY4 has its own depth. Its step g carries elements 2g and 2g+1 of A and
B, and the butterflies of a pair are formed one after the other in the
cycles after the pair's second step arrives. A fifth stage, after the
products and their sums, forms the first additions of the 4-point DFT, and
the rounding stage follows the second additions. The table below gives
its cycles for an operation of L butterflies.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycle
   * - Read step g presented at the A and B ports (g = 0 to L-1)
     - s + 1 + g
   * - Read data of step g at the port
     - s + 4 + g
   * - Results of butterfly n presented at the S port (n = 0 to L-1)
     - s + 11 + n
   * - Last element group, for rule 1 of `Queue and start`_ when the next operation is not a BFLY4
     - s + L + 1
   * - Retire (last results enter their bank)
     - s + L + 11

The BFLY4 depth is therefore 10 cycles from read step n to the store of
butterfly n, against 8 cycles from a read step to its results for the other
MAC operations.

DEMAP has its own depth. After the real products and their sums, its lanes
form the per-bit terms, shift, round and saturate them, and the store path
packs the LLR bytes into words. The table below gives its cycles for an
operation of G steps, with B(g) = Q x (symbols of steps 0 to g-1) bytes
before step g (section `Soft-bit demapper`_).

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycle
   * - Read step g presented at the A port, and at B when it supplies the weight
     - s + 1 + g k
   * - Read data of step g at the port
     - s + 4 + g k
   * - S step of the words floor(B(g) / 4) to floor(B(g+1) / 4) - 1, and for the last step also the padded last word, presented at the S port; no S step when there is no word
     - s + 12 + g k
   * - Retire (last word enters its bank)
     - s + 13 + (G-1) k

The DEMAP depth is therefore 11 cycles from read step g to the store of
the words it completes. The last step always completes a word, so the
last S step is presented in s + 12 + (G-1) k. For the start rules of
`Queue and start`_, a DEMAP counts its S bank and the S port as in use in
cycle s + 12 + g k of every step g, also of a step that completes no word,
and its first store cycle is s + 12.

A SEARCH retires in the cycle of its last running maximum update and
pushes its maximum and index into the result FIFO in that cycle. Every other
MAC operation retires by the rule of the ALU cluster.

MAC arithmetic
--------------

A MAC lane holds one complex accumulator of 40 bits per part. Products are
exact: for CMAC the lane forms P = A x B', where B' is B, or its conjugate
when CONJ is set, as two sums of two 16 x 16 products (33 bits each part).
Negating B.Q is exact, so the conjugate of -32768 is +32768. The table
below gives each operation's arithmetic. ``>>`` is an arithmetic shift
(round toward minus infinity), rnd(x / 2^k) is convergent rounding (round
half to even), and sat16 saturates each part to -32768 to 32767.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Operation
     - Arithmetic
   * - CMAC
     - acc.I += P.I >> sh and acc.Q += P.Q >> sh, each saturating at 40 bits
   * - CMUL
     - S = (sat16(rnd(P.I / 2^15)), sat16(rnd(P.Q / 2^15)))
   * - MAG2
     - acc.I += (A.I^2 + A.Q^2) >> sh, saturating at 40 bits. acc.Q is unchanged
   * - SEARCH
     - m = A.I^2 + A.Q^2 as a 32-bit unsigned number. The running maximum takes m when m is greater than it, so an equal value keeps the earlier index
   * - COPY
     - S = A

The accumulators saturate to -2^39 to 2^39 - 1 per part, and a saturating
update sets bit j of ``VSEQ_ACC_OVF`` for lane j. CLR clears all four
accumulators in cycle s + 7, so that the first update of the operation adds
to zero. CLR has no effect on CMUL, SEARCH, BFLY, COPY, BFLY4 and DEMAP.

A MAC dump at the end of a period sums the four lane accumulators (42 bits
per part), shifts the sum right by the ``POST`` shift with convergent
rounding, saturates it to 16 bits per part and sends one result to the S
stream. The four accumulators are then cleared. With P = 0 nothing is
dumped and accumulation continues across operations until an operation
with CLR. Element i of a step is processed by lane i, so the sum does not
depend on the rate.

A SEARCH starts its running maximum at zero with index 0, so an all-zero
vector gives maximum 0 at index 0. The index is the element number n of the
operation (0 to L-1).

Butterflies
-----------

BFLY computes butterfly n of a radix-2 stage with the twiddle multiply
before the add and a scaling of one half. The operand holds the stage s in
bits 3:0 (0 to 9) and the index n0 of the operation's first butterfly in
bits 24:16. A stage above 9 is a configuration error. Butterfly n of the
operation uses the twiddle W(k) with

* k = rev_s((n0 + n) mod 2^s) x 2^(9-s), where rev_s reverses the low s
  bits (rev_0 of anything is 0);
* W(k) = (c(cos(2 pi k / 1024)), c(-sin(2 pi k / 1024))), where c(x) rounds
  32768 x to the nearest integer and clips it to -32768 to 32767. With
  CONJ set, the twiddle is conjugated (exactly), which gives the inverse
  transform.

With t = B[n] x W(k) exact (33 bits per part), the results are

* S[2n] = sat16(rnd((2^15 A[n] + t) / 2^16)),
* S[2n+1] = sat16(rnd((2^15 A[n] - t) / 2^16)).

Each step carries 2 butterflies (lanes 0 and 1 form the first, lanes 2 and
3 the second). A step of e butterflies presents e elements at A and B and 2e
results at S.

A transform of N = 2^m points (m up to 10) runs as m constant-geometry
stages on natural-order input. Stage s reads x[n] and x[n + N/2] and writes
y[2n] and y[2n+1] for n = 0 to N/2 - 1, so the first half of the input is in
one bank and the second half in another, and every stage is two BFLY
operations of N/4 butterflies: the first (n0 = 0) writes y[0] to y[N/2 - 1]
into one bank and the second (n0 = N/4) writes the rest into another bank.
The next stage reads those two banks through A and B. After stage m - 1,
position q holds the transform's output rev_m(q). The reorder is two COPY
operations of N/2 elements with a BITREV A stream of span m - 1 from each
output bank, storing into one bank with stride 2 from offsets 0 and 1. A
1024-point transform therefore takes 10 x 256 stage cycles and 1024 reorder
cycles, plus the pipeline fill of each operation.

Radix-4 butterflies
-------------------

BFLY4 computes butterfly n of a radix-4 decimation-in-time stage, which
does the work of the radix-2 stages s and s+1 of the scheme above. The
operand holds the stage s in bits 3:0 (0 to 8) and the index n0 of the
operation's first butterfly in bits 24:16. With j = floor(n / 2) and
r = n mod 2, butterfly n takes

* x0 = A[4j + r], x1 = A[4j + 2 + r], x2 = B[4j + r] and x3 = B[4j + 2 + r],
  so a step brings x0 and x2 of both butterflies of a pair, and the next
  step their x1 and x3;
* the twiddle index k = rev_s((n0 + n) mod 2^s) x 2^(8-s), where rev_s
  reverses the low s bits (rev_0 of anything is 0), so k is below 256;
* the twiddles W(k), W(2k) and W(3k) by the rule of `Butterflies`_, with
  the index up to 767 on the same 1024-point circle. With CONJ set, each
  twiddle is conjugated exactly.

The products t1 = x1 x W(k), t2 = x2 x W(2k) and t3 = x3 x W(3k) are exact
(33 bits per part), and a = 2^15 x0. The 4-point DFT is formed exactly in
two rounds of additions

* u0 = a + t2, u1 = a - t2, v0 = t1 + t3 and v1 = t1 - t3 (34 bits per
  part);
* X0 = u0 + v0, X2 = u0 - v0, X1 = u1 - i v1 and X3 = u1 + i v1 (34 bits
  per part, no overflow is possible), where i x (I, Q) = (-Q, I) exactly.
  With CONJ set, X1 = u1 + i v1 and X3 = u1 - i v1.

Each part of X0 to X3 is then scaled by one quarter with a single rounding,
sat16(rnd(X / 2^17)), where rnd is convergent rounding (round half to
even). Nothing is rounded or saturated before that point. The results are
stored in the order S[4n] = X0, S[4n+1] = X2, S[4n+2] = X1 and
S[4n+3] = X3, which puts every sample where the two radix-2 stages would
put it. BFLY and BFLY4 stages therefore mix freely within one transform,
and the reorder of `Butterflies`_ applies to any mix.

A transform of N = 2^m points (m from 4 to 10) keeps the constant geometry
and natural-order input of the radix-2 scheme. The first half of the input
is in one bank and the second half in another. A BFLY4 stage s is two
operations of N/8 butterflies. The first (n0 = 0) writes y[0] to y[N/2 - 1]
into one bank and the second (n0 = N/8) writes the rest into another bank.
Each reads its A bank with a PAIRED stream of J = N/4 at the offset of x[n0]
and its B bank with a PAIRED stream of J = N/4 at the offset of
x[N/2 + n0], and stores with a unit-stride S stream. When m is even, the
transform runs BFLY4 stages 0, 2, ..., m - 2. When m is odd, it is a
mixed-radix transform, and its radix-2 stage comes first: BFLY stage 0 (two
operations of N/4 butterflies), then BFLY4 stages 1, 3, ..., m - 2. The
reorder follows as for a radix-2 transform. The table below gives the
stages of each size.

.. list-table::
   :header-rows: 1
   :widths: 12 40 24 24

   * - N
     - Stages in order
     - Butterflies per operation
     - Stage cycles
   * - 16
     - BFLY4 0, BFLY4 2
     - 2
     - 2 x 4
   * - 32
     - BFLY 0, BFLY4 1, BFLY4 3
     - 8 (BFLY), 4 (BFLY4)
     - 8 + 2 x 8
   * - 64
     - BFLY4 0, 2, 4
     - 8
     - 3 x 16
   * - 128
     - BFLY 0, BFLY4 1, 3, 5
     - 32 (BFLY), 16 (BFLY4)
     - 32 + 3 x 32
   * - 256
     - BFLY4 0, 2, 4, 6
     - 32
     - 4 x 64
   * - 512
     - BFLY 0, BFLY4 1, 3, 5, 7
     - 128 (BFLY), 64 (BFLY4)
     - 128 + 4 x 128
   * - 1024
     - BFLY4 0, 2, 4, 6, 8
     - 128
     - 5 x 256

The stage cycles count both operations of each stage and exclude the
pipeline fill. A 1024-point transform therefore takes 5 x 256 stage cycles
and 1024 reorder cycles. With CONJ set on every BFLY4 and BFLY, the same
sequence gives the inverse transform, scaled by 1/N like the forward one.

Soft-bit demapper
-----------------

DEMAP turns L equalized symbols x(n) = A[n] into log-likelihood ratios
(LLRs) of their bits and writes them to the S stream as signed 8-bit
values. The operand word selects

* in bits 1:0 the constellation: BPSK 0, QPSK 1, 16QAM 2 and 64QAM 3, with
  Q = 1, 2, 4 and 6 bits per symbol and the bit mappings of 3GPP TS 38.211,
  section 5.1;
* in bit 2 the weight source: 0 takes the weight w(n) from the I part of
  B[n], 1 takes the constant weight of ``DEMAP_WEIGHT`` for every symbol,
  and B is then not read.

Other operand bits are ignored. The constellation is the standard's, with
its normalising factor (1/sqrt(2), 1/sqrt(10) or 1/sqrt(42)) replaced by
the amplitude a of ``DEMAP_SCALE``, so every level of a part is an odd
multiple of a: BPSK has the points (a, a) for bit 0 and (-a, -a) for bit
1, QPSK the levels plus and minus a, 16QAM plus and minus a and 3a, and
64QAM plus and minus a, 3a, 5a and 7a. Bit j of symbol n is bit b(Qn + j)
of the standard.

For bit j, D0 and D1 are the smallest squared distances abs(x - p)^2 from
x to the points p whose bit j is 0 and 1. The LLR is the max-log value

   V = w' (D1 - D0) / (4a),

scaled and saturated as LLR = sat127(rnd(V / 2^sh)). w' is the weight, or 0
when the weight is negative. sh is the shift of ``DEMAP_SCALE``, rnd is
convergent rounding (round half to even) and sat127 clips to -127 to 127,
so -128 never occurs. V is an exact integer, because D1 - D0 is a multiple
of 4a, and it is positive when the nearest point has bit j = 0. Nothing is
rounded before the single rounding of the shift.

V is w' T with the integer term T of each bit below, where I = x.I and
Q = x.Q are the parts of the symbol as signed 16-bit values, abs(v) is exact
(abs(-32768) = 32768) and sgn(v) is -1 for v < 0 and +1 otherwise.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Constellation
     - Terms T of bits j = 0 to Q-1
   * - BPSK
     - T0 = I + Q
   * - QPSK
     - T0 = I, T1 = Q
   * - 16QAM
     - T0 = g(I), T1 = g(Q), T2 = 2a - abs(I), T3 = 2a - abs(Q)
   * - 64QAM
     - T0 = sgn(I) f(abs(I)), T1 = sgn(Q) f(abs(Q)), T2 = h(abs(I)), T3 = h(abs(Q)), T4 = k(abs(I)), T5 = k(abs(Q))

with, for y = abs(v),

* g(v) = v for y <= 2a, and 2v - 2a sgn(v) for y > 2a;
* f(y) = y for y <= 2a, 2y - 2a for 2a < y <= 4a, 3y - 6a for 4a < y <= 6a,
  and 4y - 12a for y > 6a;
* h(y) = 6a - 2y for y <= 2a, 4a - y for 2a < y <= 6a, and 10a - 2y for
  y > 6a;
* k(y) = y - 2a for y <= 4a, and 6a - y for y > 4a.

At a breakpoint 2a, 4a or 6a both pieces give the same value. Every term
is c1 v + c2 a with abs(c1) <= 4 and abs(c2) <= 12, so V is formed from the
three products w' I, w' Q and w' a. abs(T) is at most 196,602 and abs(V)
below 2^33, so V fits 34 bits.

The LLRs form a byte stream: LLR j of symbol n is byte nQ + j, and byte k
is bits 8(k mod 4) + 7 to 8(k mod 4) of S word floor(k / 4). The S stream
counts words: W = ceil(LQ / 4) words are written, element m of the S
stream is word m, and the bytes of the last word after byte LQ - 1 are
zero. The S stream wraps as any stream does, so a program keeps the W words
within their buffer; one 64QAM operation in one bank without a wrap onto
its own words is at most 2,730 symbols.

DEMAP issues steps of e symbols by the rule of `Element rate`_ over the
streams it reads, A and, when it supplies the weight, B, and e is at most 2
at 64QAM. With unit-stride reads a step of 4 symbols gives 1, 2 and 4 words
for BPSK, QPSK and 16QAM, and a step of 2 64QAM symbols gives 3 words.
Steps whose bytes do not fill a word, at lower rates or at BPSK and QPSK
with an odd count, leave their bytes to the next step. A step never gives
more than 4 words, the S port's limit.

The configuration errors of a DEMAP are listed below. Each one faults the
cluster at the start with cause CONFIG:

* an amplitude a of 0 in ``DEMAP_SCALE``, its value after a core reset;
* an S stream that is not LINEAR or CIRC with stride 1;
* a PAIRED A stream, or a PAIRED B stream when B supplies the weight;
* the configuration errors of every operation: a descriptor that breaks its
  rules, two of its streams on one bank (A, S and, when it supplies the
  weight, B), and a dump period above 4096.

A B stream that does not supply the weight is neither read nor checked, so
a DEMAP with a constant weight runs while B is still PAIRED from a
transform. DEMAP updates no accumulator and pushes nothing into the result
FIFO.

Result FIFO
-----------

The result FIFO holds 8 entries of a maximum and an index. A SEARCH pushes
in its retire cycle. A push into a full FIFO is dropped, sets the overflow
bit of ``VMAC_RES_STATUS`` and raises MAC_FIFO. ``VMAC_RES_MAX`` and
``VMAC_RES_INDEX`` show the oldest entry, and a read of
``VMAC_RES_INDEX`` pops it. A read in cycle m sees the pushes up to cycle
m-1. Reads of an empty FIFO return 0 and pop nothing. A core reset empties
the FIFO and clears the overflow bit.

A pop frees its entry for a push in the same cycle, so a push into a full
FIFO that is popped in that cycle is taken. MAC_FIFO is raised in the cycle
of the dropped push. A drop in the cycle of a write that clears the
overflow bit leaves the bit set.

Faults
------

A refused step is reported at its port in cycle p+2, and the cluster
faults in that cycle F. A configuration error faults the cluster in the
operation's start cycle, which is then F. A fault works as follows:

* steps presented up to F complete, and nothing is presented from F+1;
* read data that reached the port by F still makes its accumulator
  updates, up to F+2 in the ALU cluster and F+3 in the MAC cluster, and
  sets the overflow flags, but its results are not stored. In the MAC
  cluster a dump period that such data completes still clears the
  accumulators;
* operations whose retire cycle is at or before F+1 retire, even one that
  made the refused step. Apart from an operation whose configuration error
  is the fault, no operation or configuration write starts in F;
* the queue is emptied at the end of F. A push in F is not taken, the
  cluster reports it as dropped in F+1, and the controller turns the pushed
  instruction, then in its memory stage, into an illegal-instruction trap;
* ``VSEQ_FAULT_PC`` holds the PC of the operation that made the refused
  step. When an S step and an A or B step are refused in one cycle, it holds
  the PC of the S step's operation, the older one. The cause is REFUSED or
  CONFIG;
* ``VSEQ_STATUS.FAULT`` and the controller's faulted check see the fault
  from F+1, and ALU_FAULT or MAC_FAULT is raised in F+1.

A BFLY4 follows these rules with its own cycles. A fault in F stores none
of its butterflies whose results would be presented after F, and the BFLY4
retires only when s + L + 11 is at or before F+1. A DEMAP likewise stores
none of its words that would be presented after F, drops the bytes of a
word not yet complete, and retires only when s + 13 + (G-1) k is at or
before F+1. An operation held at start by rule 5 of `Queue and start`_ has
not started, so a fault empties it with the queue. A BFLY4 or DEMAP that
the fault keeps from retiring holds no later operation under rule 5.

``VSEQ_CTRL.CLEAR`` clears the fault.

Step details
------------

Element i of a step travels in ``wdata[i]`` and ``rdata[i]`` and is
processed by lane i, or lane 4+i for B in TWO mode. The last step carries
L - (G-1)e elements, and lanes above its count are masked and hold their
inputs. Because e divides P, a partial last step never completes a dump
period, so its elements stay in the accumulators. A dump of R results is
presented as R/c S steps of c results in consecutive cycles, in result
order. The S stream is opened by the operation's first S step and
continues across its dumps. When P > 0 the S stream takes part in the bank
checks even when L < P. An operation that stores nothing takes no part in
rules 3 and 4.

ADD and SUB compute i^r x B exactly and saturate only the sum. THR compares
abs(I) + abs(Q) exactly with T. CLR clears every accumulator in cycle s+6
and has no effect on operations other than CORR. A dump period above 4096,
or P = 0 with BCAST, is a configuration error. Context chips are taken in
the step's presentation cycle, chip i for element i and chip 0 in BCAST.
Two retires in one cycle are reported store side first.

A DEMAP step of e symbols carries e elements at A, and at B when B
supplies the weight, in lanes 0 to e-1. Its S step carries its c words in
``wdata[0]`` to ``wdata[c-1]`` in stream order, c from 1 to 4, and the
S stream is opened by the operation's first S step.

A BFLY4 step always carries 2 elements at A and B, because L is even. The
S step of butterfly n carries its 4 results in ``wdata[0]`` to ``wdata[3]``
in the order X0, X2, X1, X3. The S stream is opened by the S step of
butterfly 0, and the S bank and S port are in use from s + 11 to s + L + 10
for the start rules.

Sample memory and crossbar
==========================

Banks
-----

Each of the 8 banks holds 4096 samples in four sub-blocks of 1024 words.
Sub-block k holds the offsets equal to k modulo 4. A step reads or writes
up to 4 samples in distinct sub-blocks, and each bank has its own address
generator that computes a stream's offsets. A stream is opened by its first
step, which carries the descriptor, and each later step advances it by the
number of elements it carries. A read step's data returns in element order.

Ownership
---------

Each bank has at most one owner: NONE, ALU, MAC, DMA or FE. The ports and
their owners are ALU A, B and S (ALU), MAC A, B and S (MAC), DMA (DMA) and
FE0 to FE3 (FE). Ownership changes by writes to ``XBAR_OWN_CMD`` from the
controller or the host. The rules are:

* CLAIM takes a free bank for the new owner;
* RELEASE frees a bank held by the named owner;
* TRANSFER hands a bank from the named current owner to a new owner in one
  write;
* a CLAIM on an owned bank, any command on a bank with a change in flight,
  a RELEASE or TRANSFER whose named owner is not the current one or is
  NONE, a TRANSFER or CLAIM to NONE or to the current owner, operation 3
  and an owner code of 5 to 7 in a field that the operation uses are
  rejected;
* an accepted command made in cycle m (the store's memory stage, or the
  host's bus cycle) takes effect in cycle m+2. A step entering the bank in
  cycle m+2 sees the new owner, and one entering in m+1 the old owner;
* a rejected command changes nothing. It is a precise store access fault
  for the controller and SLVERR for the host, and nothing stalls.

Ownership is checked when a step enters its bank. A step whose port's owner
does not hold the bank is refused, makes no access, is not counted, and
faults its owner. An accepted read step returns its data to the port that
made it even when the bank has changed owner since, so a hand-over takes
two cycles and the old owner's data drains. Steps of several ports can
enter one bank in one cycle in a correct program, because a bank can be
taken from an owner that is still stepping into it. The old owner's last
steps are then refused and the new owner's first steps are served in the
same cycles.

Crossbar details
----------------

The rules below complete the crossbar's behaviour. m is the cycle of a
command or register access.

* A change made in cycle m is in effect for steps and commands from m+2. A
  command on the same bank in m+2 is checked against the new owner and takes
  effect in m+4. ``XBAR_OWN_TABLE`` read in cycle m shows the owners in
  effect in m, and its in-flight bit is set for a command accepted in m-1.
* Reads and writes of every port reach the sub-blocks in p+1, so the old
  owner's draining read and the new owner's first write never meet at a
  sub-block.
* While the core is in reset, every bank whose owner in effect or in
  flight is ALU or MAC becomes NONE, and an ALU or MAC step entering its
  bank is dropped without access, refusal or count. A step entering its
  bank while the hard reset is asserted makes no access.
* When several ports enter one bank in one cycle, the lowest-numbered of
  them whose owner holds the bank in that cycle takes it. Every other port
  is refused, including a lower-numbered port of another owner.
* A step without a descriptor continues the stream last opened on its bank
  by any port. After a hard reset each bank's generator starts at LINEAR,
  offset 0, stride 0. A BITREV step carries exactly 1 element, and a PAIRED
  step 1 or 2 elements.
* A refused step leaves its bank's generator as it was. When the first step
  of a stream is refused, the stream is not opened, so the operation's later
  steps up to the fault cycle continue the stream that the bank last opened,
  and the steps after a refused later step take its place in the stream.
  A step that would then put two of its elements into one sub-block, more
  than one element into a BITREV stream, or more than two elements into a
  PAIRED stream, is refused as well, makes no access and leaves the
  generator unchanged.
* Read data lanes at and above the step's count are zero.
* A write to ``XBAR_RD_COUNT`` or ``XBAR_WR_COUNT`` in cycle m sets the
  count, and samples of steps accepted in m are not counted. A read in m
  returns the samples of steps accepted before m. The counters wrap at
  2^32. A read of ``XBAR_OWN_CMD`` returns 0 and a write to
  ``XBAR_OWN_TABLE`` is ignored, both without error.
* A faulted cluster still drops the read data of its outstanding steps.
  A ``VSEQ_CTRL.CLEAR`` written in cycle m while the cluster is faulted
  takes effect in cycle max(m+1, q+4), where q is the last cycle up to F in
  which the cluster presented a read step, so in F+4 at the latest. Until
  then ``VSEQ_STATUS.FAULT`` reads 1, pushes are dropped and refusals of
  earlier steps raise no new fault. A CLEAR written in F has no effect.
* A SAVE descriptor whose rows have all been read stays incomplete until
  its last write response. This is stricter than the ownership model needs,
  and it raises a BANK fault in more cases.

Bank counters
-------------

Each bank counts the samples read and written by its accepted steps, in
``XBAR_RD_COUNT`` and ``XBAR_WR_COUNT``.

DMA
===

Descriptors
-----------

The DMA walks a list of descriptors in system memory. A descriptor is 16
bytes at a 16-byte aligned address, read in one beat. The table below gives
its words.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Fields
   * - 0
     - Address of the next descriptor, bits 3:0 ignored
   * - 1
     - System address of the data, 16-byte aligned
   * - 2
     - Bits 11:0 bank offset (a multiple of 4), bits 14:12 bank, bits 26:16 row count (1 to 1024)
   * - 3
     - Bit 0 direction (LOAD 0 from system memory to the bank, SAVE 1 from the bank to system memory), bit 1 interrupt on completion, bit 2 last descriptor

A descriptor is bad when its row count is 0, its rows pass the end of the
bank, its system address is not 16-byte aligned or its offset is not a
multiple of 4. A bad descriptor stops the list with cause DESC.

Transfers
---------

The DMA moves one bank row per beat with INCR bursts of up to 16 beats that
never cross a 4 KiB boundary, and keeps up to 8 bursts outstanding. It
prefetches the next descriptor while the current one transfers. A
descriptor completes when all its bank accesses are done and all its AXI
responses have returned. When two consecutive descriptors have different
directions, the data transfers of the second start only after the first
has completed. Descriptors of one direction overlap.

The DMA accesses only banks that it owns, through the DMA port. When a
command takes a bank from the DMA while a descriptor on that bank is not
complete, the DMA faults at that change with cause BANK. A refused step
also faults it with cause BANK.

Errors and abort
----------------

An SLVERR or DECERR on any channel, a bad descriptor or a BANK fault stops
the list. The DMA issues nothing new, waits for all outstanding responses,
records the descriptor address in ``DMA_ERR_DESC`` and the cause, and sets
DMA_ERROR. A read beat with an error response, and every read beat that
arrives after a fault, is not written to the bank. W beats first presented
from the second cycle after the fault's cycle have all strobes low. An abort
stops issuing in the same way and ends with cause ABORT. The first cause is
kept when several occur.

Timing and status details
-------------------------

The details below fix the DMA's observable behaviour. Its progress depends
on the system bus, so the reference model covers its memory effects and
not its timing.

* The limit of 8 outstanding bursts counts read bursts, descriptor fetches
  included, and write bursts together. A burst counts from its address
  handshake until its last R beat or its B response. When 7 of the 8 are
  outstanding and a descriptor fetch is waiting, the last one is kept for
  the fetch, so no data burst is planned until the fetch has issued or a
  burst has retired. Without backpressure the DMA moves one row per cycle
  in both directions.
* W beats are sent only after their AW handshake. ``rready`` and ``bready``
  are high from the second cycle after a hard reset.
* A descriptor starts at the address handshake of its first burst, and the
  DMA acts on the start from the second cycle after that handshake. A
  fetched descriptor waits from the beat of its fetch until it starts. One
  descriptor fetch is outstanding at a time, and a fetch is requested only
  while at most one fetched descriptor waits, so at most 2 wait.
* A bad descriptor, or one whose fetch gets SLVERR or DECERR, stops the
  list after every earlier descriptor has completed and counts as a fault
  only then. No descriptor after it is fetched.
* A descriptor's transfers start in the cycle in which its first burst is
  planned, and its first request is presented 2 cycles later. This happens
  at the earliest in the second cycle after the previous descriptor has
  started, and only while no earlier request is queued or waiting on the
  address channel of its direction and, for a LOAD, no descriptor fetch is
  due.
* If the DMA does not own a descriptor's bank when its transfers would
  start, the descriptor waits for the earlier ones to complete. If the bank
  is still not owned in the cycle after the last of them completes (the
  second cycle after the last B response of a SAVE), the list stops with
  cause BANK and no request is issued for it.
* A descriptor is incomplete from the cycle after its transfers start until
  it completes. The DMA presents no bank step after the cycle in which the
  owner in effect of such a descriptor's bank stops being DMA, so at most 2
  steps are refused. ``DMA_ERR_DESC`` then holds the oldest incomplete
  descriptor on that bank. A descriptor whose completion comes in the cycle
  in which the change takes effect, or earlier, is not faulted by it.
* A request cannot be withdrawn once presented. When the bank of a
  descriptor whose first request is presented but not accepted is taken,
  the DMA faults at that change with cause BANK as above. The request still
  waits for its handshake, and its burst then moves no data, because its W
  beats have all strobes low and its read beats are not written.
* A LOAD descriptor completes 2 cycles after its last write step is
  presented, and a SAVE descriptor at the B response of its last burst. For
  the bank rules above a SAVE completes in the cycle after that response. No
  descriptor completes after a stop.
* A read data error or a write response error counts from the cycle after
  its beat or response, which is its cycle in these rules. When several
  faults arrive in one cycle, the cause recorded is the first of refused
  step, read data error, write response error, then ownership or
  descriptor.
* The cause and ``DMA_ERR_DESC`` are written at the end of the cycle of a
  fault or ABORT write, so a read sees them from the next cycle. ERROR, and
  DONE after a normal end, are set in the first cycle with BUSY at 0.
  DMA_ERROR pulses in that first idle cycle. DMA_DONE pulses in
  the cycle after the descriptor completes.
* On an abort ``DMA_ERR_DESC`` holds the oldest descriptor not completed:
  the one in flight, else the next to start, else the next to fetch. ABORT
  is ignored while idle or while the DMA is already stopping. A
  ``DMA_CTRL`` write that sets both START and ABORT is an abort only, so it
  never starts a list.
* A START in the first cycle with BUSY at 0 is taken. BUSY is 1 from the
  cycle after a START is taken and never rises without one. A ``DMA_HEAD``
  write while busy applies to the next START. ``DMA_CUR_DESC`` holds the
  descriptor that started most recently, from the second cycle after the
  address handshake of its first burst, and START does not clear it.
* After an ABORT write the DMA presents no new AR or AW request from the
  second cycle on. A request that is already valid waits for its handshake.
* An ABORT written in cycle m cuts the transfers at cycle c = m-1. The read
  beats taken before c are written to their banks and the later ones are
  not. W beats first presented up to m+1 carry their rows with all strobes
  set, and those first presented from m+2 on have all strobes low. A LOAD
  descriptor has completed at the abort when its last beat was taken before
  c-2, and a SAVE descriptor when its last B response came before m. A fault
  in the cycle of the ABORT write is recorded with its own cause.

Host interface
==============

The AXI4-Lite slave takes one write and one read at a time. A request
waits while the controller uses the register bus, so its response time is
not fixed. TCM accesses are served only while the core is in reset and get
SLVERR otherwise. A byte write to a TCM uses the strobes. Addresses outside
the map get DECERR.

Code generator
==============

Each context produces one chip per element it is asked for. A chip is the
pair of branch chips (cI, cQ) of the Gold code, each +1 or -1, multiplied
by the OVSF chip, and it is delivered as a code with rotation 0 for
(+1, +1), 1 for (-1, +1), 2 for (-1, -1) and 3 for (+1, -1), so the short
multiplier applies (cI + i cQ) up to the common factor 1 + i. The zero flag
of the code is ``CGEN_CFG`` bit 2.

LFSRs
-----

An LFSR of polynomial register value P has the degree d, the highest set
bit of P plus one, and the feedback polynomial p(x) = 1 + sum of P[j-1] x^j
for j = 1 to d. Its low part q is the d-bit vector with q[0] = 1 and
q[j] = P[j-1] for j = 1 to d - 1. Only state bits d-1:0 take part, and every
advance or jump clears the state bits at and above d. With P = 0 the state
is held. The form bit of ``CGEN_CFG`` chooses between two LFSR forms, which
advance one state per chip as follows:

* Galois (form bit 0): the state s is a polynomial of degree below d and
  advances to x s mod p(x), that is, s is shifted left by one bit and q is
  added when the bit shifted out of position d-1 was 1;
* Fibonacci (form bit 1): the state w holds d consecutive sequence bits,
  w[i] = a(k+i), and advances to w >> 1 with the new bit
  a(k+d) = parity(w AND q) in position d-1.

The branch chips of one element are computed from the states before that
element's advance. The I chip is +1 when parity(A AND MASK_AI) XOR
parity(B AND MASK_BI) is 0, and -1 otherwise, and the Q chip uses MASK_AQ
and MASK_BQ. The masks also see state bits d-1:0 only, so a state bit at or
above d that a write has set never reaches a chip, and an LFSR with P = 0
adds nothing to either branch. With Gold disabled (``CGEN_CFG`` bit 0 = 0)
both branch chips are +1 and the LFSRs still advance.

The OVSF chip of code number c at chip counter t is +1 when the parity of
(c AND rev(t mod SF)) is 0, where rev reverses the log2 SF low bits and SF
is the spreading factor, and -1 otherwise. The chip counter advances by one
per chip modulo 512. With OVSF disabled the OVSF chip is +1 and the counter
still advances. The rule holds for every value of the log2 SF field, with
SF = 2^value, so a value of 0 gives a constant +1 chip.

Jumps
-----

A write of N to ``CGEN_JUMP_N`` jumps the context by N chips. For each LFSR,
with J the value of its jump register and G(r) = x^r J mod p(x) for r = 0 to
d-1 (G(0) = J reduced to d bits, and each next row one Galois step of the
previous one):

* a Galois state s becomes the sum of G(i) over the set bits i of s, which is
  s J mod p(x);
* a Fibonacci state w becomes w' with w'[r] = parity(G(r) AND w).

When J = x^N mod p(x) both land exactly N chips ahead. An LFSR with P = 0
keeps its state through a jump. The OVSF chip counter advances by N modulo
512. A jump uses the polynomial, form and jump register values written in
the cycles before its own write.

Consumption and write timing
----------------------------

Every step of an ALU operation whose code source is not INSTR advances all
eight contexts by the step's element count (by 1 per step in BCAST). Chip k
of a context for a step is the chip k places after the context's current
phase, so element i of the step takes chip i, and every lane in BCAST takes
chip 0. Contexts do not advance for INSTR operations, for configuration
writes or while the ALU cluster is idle. A step that a fault keeps from being
presented does not advance them, and a TWO mode step advances them once,
because A and B of one element share a chip.

A write to a context register made in cycle m (the store's memory stage)
takes effect for the chips of steps presented from cycle m+3 on. Steps
presented in m+1 and m+2 use and advance the old state. A jump advances the
state that the context would have in cycle m+3 by N chips, so a jump in the
middle of a vector lands on a known element. A read in cycle m of
``CGEN_STATE_A``, ``CGEN_STATE_B`` or the OVSF chip counter returns the
value that a step presented in cycle m would start from. Writes to other
registers, and to the code number and spreading factor fields of
``CGEN_OVSF``, read back from m+1. ``CGEN_JUMP_N`` reads as zero. The
registers are reset by the core reset.

Front end
=========

The front end has four channels. Each channel accepts one sample per cycle
at most on its AXI4-Stream input and holds ``tready`` high while it is
enabled and out of reset. A symmetric FIR with real 16-bit coefficients and
6 multipliers per channel computes only the outputs that the decimation
keeps. A multiplier applies one coefficient to a pre-added symmetric pair
of complex samples, so it forms the I and Q products together. A
fractional resampler with two multipliers can follow the filter. Each
channel writes its outputs through its own crossbar port (FE0 to FE3) into
a buffer of two segments, and channels may share banks.

The outputs of a channel are the filter's outputs while its resampler is
off and the resampler's outputs while it is on. Output k after the channel
leaves reset gets the sample index n = n0 + k modulo 2^48, where n0 is
``DFE_COUNT`` when the channel left reset.

Filter
------

Let x(j) be the j-th input sample accepted since the channel left reset
(j = 0, 1, ...), with x(j) = 0 for j < 0, D the decimation and T the number
of taps (``DFE_TAPS``). The coefficients are h(t) = h(T-1-t) for t = 0 to
T-1, with h(t) = ``DFE_COEF`` t for t below T/2 rounded up. Filter output i
after the channel leaves reset is completed by input iD and is

y(i) = sat16(rnd(sum over t = 0 to T-1 of h(t) x(iD - t) / 2^15))

for I and Q separately, where rnd is convergent rounding (round half to
even) and sat16 saturates to -32768 to 32767. The sum is exact. Against a
floating-point filter of coefficients h(t) / 2^15 (for example
scipy.signal.lfilter), an output that does not saturate differs by at most
0.5 LSB per part. Taps above 32 at decimation 1 and above 64 otherwise are
a programming error, and the outputs are then undefined.

Resampler
---------

While ``DFE_RS_CTRL.ENABLE`` is 1 the resampler takes the filter outputs
y(i) as its input, with y(-1) = 0. Its output k has the time tau(k),
counted in filter outputs with 32 fraction bits. tau(0) is
``DFE_RS_TAU0`` / 2^32 when the channel leaves reset, and tau(k+1) = tau(k)
+ r, where r = 1/2 + ``DFE_RS_STEP`` / 2^32 is the ratio that applies to
output k (section `Resampler timing`_). r therefore lies in [0.5, 1.5), and
r = 1 is ``DFE_RS_STEP`` = 0x8000_0000. With decimation 1 to 8, the output
rate can be set from twice the antenna rate down to a twelfth of it.

Output k is the cubic Lagrange interpolation through y(i-1), y(i), y(i+1)
and y(i+2) at the positions -1, 0, 1 and 2, evaluated at the fractional
delay mu, where i is the integer part of tau(k) and mu its fraction. It is
computed for I and Q separately in the Farrow form below, with a = y(i-1),
b = y(i), c = y(i+1) and d = y(i+2). Every value is an integer and exact,
and floor rounds toward minus infinity.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Value
     - Definition
     - Range
   * - d3
     - -a + 3b - 3c + d
     - 20 bits signed
   * - d2
     - 3a - 6b + 3c
     - 20 bits signed
   * - d1
     - -2a - 3b + 6c - d
     - 20 bits signed
   * - u
     - floor(2^18 mu), the top 18 bits of the fraction
     - 0 to 2^18 - 1
   * - s2
     - d2 + floor(d3 u / 2^18)
     - 21 bits signed
   * - s1
     - d1 + floor(s2 u / 2^18)
     - 22 bits signed
   * - m
     - floor(4u / 3), the scaling by 1/6
     - 0 to 349,524
   * - z
     - sat16(b + rnd(s1 m / 2^21))
     - the output part

For the exact cubic L, 6(L - b) = mu(d1 + mu(d2 + mu d3)), and m / 2^21
stands for mu / 6. When u is 0 the output equals y(i) exactly. An output
that does not saturate differs from the exact cubic of the same filter
outputs at the exact tau(k) by less than 1.65 LSB per part (0.5 from the
rounding, below 0.84 from the three floors and below 0.3 from the 18-bit
mu). The filter's own 0.5 LSB reaches the output through interpolation
weights whose magnitudes sum to at most 1.25, so against scipy.signal.lfilter
followed by a floating-point evaluation of the same cubic at the same tau(k)
the bound is 2.3 LSB per part.

Output k needs y(i+2), so it is completed by filter output i+2. Because r is
at least 1/2, one filter output completes at most two outputs, and because
r is below 3/2, no more than one filter output in a row completes none.
Outputs are completed in index order.

Channel timing
--------------

An input beat accepted in cycle t enters the input FIFO of 4 entries. The
filter takes the oldest entry in the first cycle u >= t+1 in which it is
free. An input that completes a filter output keeps the filter busy in
cycles u to u+5, and any other input in cycle u only. The filter output is
ready in cycle v = u+11. With the resampler off it is the channel's output,
ready to enter its bank in v, so with an idle filter the output of index n
enters its bank 12 cycles after the input beat that completes it.

Resampler timing
----------------

With the resampler on, a filter output ready in cycle v starts the first
output that it completes in cycle v and the second in v+3. An output is
ready to enter its bank 8 cycles after its start, in v+8 or v+11, and then
follows the store rules below. The two outputs of one filter output are
therefore ready 3 cycles apart, and the two multipliers, one for I and one
for Q, each make the three Horner products of both outputs in the 6 cycles
of a filter output at decimation 1. A filter output that completes no output
only enters the resampler's delay line.

The ratios of the outputs completed by a filter output ready in v are taken
from ``DFE_RS_STEP`` as it reads in cycle v-1. A write to ``DFE_RS_STEP`` in
cycle m therefore applies to the outputs completed by filter outputs ready
in m+2 or later. If output k is the first of these, tau(k+1) is the first
time that uses the new ratio. The fraction carries over, so the times stay
exact to 2^-32 of a filter output across any number of writes. Writes of
one ``DFE_GROUP_STEP`` to several channels take effect in one cycle, so
channels that run in lockstep with equal counters change their ratio at the
same index.

``DFE_RS_TIME_INT`` and ``DFE_RS_TIME_FRAC`` give the time of the next
output that no filter output has completed yet, as a filter output number
modulo 2^32 and a 32-bit fraction. In cycle c this is the output after the
last one completed by a filter output ready in cycle c or earlier. A read of
``DFE_RS_TIME_INT`` captures the fraction of the same cycle, and
``DFE_RS_TIME_FRAC`` returns the captured fraction. In reset, and with the
resampler off, the time is 0 and ``DFE_RS_TAU0``.

Store and output FIFO
---------------------

Outputs pass through an output FIFO of 8 entries in index order. The oldest
output of a channel enters its bank in the first cycle, at or after it is
ready, in which FE is the owner in effect of its bank and no lower-numbered
channel's output enters that bank. A bank takes one output per cycle, so
outputs of channels that share a bank and are ready in one cycle enter it
lowest channel first, in consecutive cycles, and the others wait in their
output FIFOs. Four channels in lockstep that share a bank store their
outputs of one index in four consecutive cycles, and channel 3 waits 3
cycles. The waits depend only on the ready cycles, the banks and the
ownership, so they are predictable. Channels that never share a bank never
wait for each other.

An output that is ready while the FIFO already holds 8 outputs is an
overrun, and so is an input beat that arrives while the input FIFO is full.
Neither can happen at 61.44 Msps with a bank that stays owned and takes
fewer outputs than cycles. On an overrun the sample is dropped, the channel
sets ``DFE_STATUS`` bit 0, records the first lost output index in
``DFE_LOST`` when the bit was clear, and raises its overrun interrupt
(FE0_OVR to FE3_OVR). A lost input beat is not counted as an input, so it
is missing from x(j). With the resampler off, the index recorded for it is
the index of the next output that the filter completes, the first output
whose inputs span the gap. With the resampler on, it is the index of the
first output that starts after the cycle of the beat, so every output that
can depend on the gap is at or after it. A lost output keeps its
index, so the next output's index is one higher. Every other sample is
stored exactly once.

The details below fix the overrun cases.

* An input beat is lost when the input FIFO holds 4 entries at the start of
  its cycle, even if the filter takes the oldest entry in that cycle. An
  output is lost when 8 outputs wait in the output FIFO in its ready cycle,
  even if the oldest of them enters its bank in that cycle.
* A lost output raises the overrun in its ready cycle, and a lost input
  beat in the cycle of the beat. ``DFE_STATUS`` bit 0 reads 1 from the next
  cycle.
* With the resampler off, the index recorded for a lost input beat is that
  of the first output completed by an input accepted after it. It is higher
  than ``DFE_COUNT`` when the input FIFO still holds inputs that complete
  outputs.
* When an output and an input beat are lost in one cycle, ``DFE_LOST``
  records the index of the output, which is the lower one.
* An output whose ready cycle falls in a channel reset after its first
  cycle is dropped by the reset and raises no overrun.

Indices for the trigger unit
----------------------------

Each channel gives the trigger unit two indices in every cycle. The next
index serves the stale rule, and the guard index serves the interrupt
guard. An output is computed from its start to the cycle before it is
ready. The start of a filter output is the cycle u in which the filter
takes its completing input, and that of a resampler output is given in
`Resampler timing`_.

* In a cycle in which the channel reports a stored sample, the next index
  is that sample's index. The guard index is that sample's index too when
  no output waits in the output FIFO in that cycle, and follows the rules
  below otherwise, so it never steps back while a backlog drains.
* While the channel is in reset, both indices are ``DFE_COUNT``, including
  a value written during the reset, apart from the store cycle above.
* Otherwise the next index is the index of the oldest output in the output
  FIFO, or, when the FIFO is empty, of the oldest output being computed, or,
  when none is, of the next output to be computed.
* Otherwise the guard index is the index of the oldest output being
  computed, or, when none is, of the next output to be computed. An output
  that waits in the output FIFO therefore counts as passed.

The two indices differ only while outputs wait in the output FIFO. The
guard index is never before the next index, so the guard holds the
interrupt earlier, never later, than with the next index.

Buffer
------

Output n goes to offset base + (n mod len) of the first bank when
floor(n / len) is even and of the second when it is odd, where len is the
segment length and base is ``DFE_BUF_BASE``. A channel may name one bank
twice for one circular buffer. Channels that share a bank keep their
buffers apart by their bases. Each output is one write step of one sample
that opens a stream on its bank. The write is counted in the bank's
``XBAR_WR_COUNT``. The channel reports the sample's index to the trigger
unit in the cycle it enters its bank.

Channel control
---------------

A channel in reset (``DFE_CTRL.RESET`` = 1, its reset value) holds
``tready`` low, empties both FIFOs, clears the filter's delay line and the
resampler's state and keeps its sample counter at ``DFE_COUNT``, which can
be written only then. A ``DFE_COUNT`` write in the last cycle of the reset
applies to the first output. A reset written in cycle m holds the channel
from m+1, but an output whose step was presented in m still enters its bank
in m+1 and is reported to the trigger unit. When RESET is written 0, the
first beat offered in the next cycle is accepted if the channel is enabled.
An ``ENABLE`` write in cycle m applies to the beat offered in m+1. A channel
that is out of reset but disabled holds ``tready`` low and finishes the
samples it has taken. The taps, coefficients, decimation, buffer and
resampler registers other than ``DFE_RS_STEP`` should be written while the
channel is in reset. ``DFE_COUNT`` reads the index of the next output that
has not started, which with the resampler off is the next output that the
filter completes. An output that starts in the cycle of the read has not
started. A channel entering reset keeps that index, so the outputs that the
reset drops keep theirs and the next run continues after them unless
``DFE_COUNT`` is written.

A write to ``DFE_GROUP_CTRL`` in cycle m acts on every channel that its
CHANNELS field selects as a write of the same ENABLE and RESET bits to that
channel's ``DFE_CTRL`` in cycle m, with the decimation unchanged. Channels
released together with equal counters and fed by beats in the same cycles
therefore give equal indices to the samples of one instant. A write to
``DFE_GROUP_STEP`` in cycle m is a write of ``DFE_RS_STEP`` in cycle m to
every channel that ``DFE_GROUP_MASK`` selects.

A reset of one channel leaves the other channels, their banks and their
ratios alone. Its outputs that wait in its output FIFO are dropped, so the
channels that share a bank with it stop waiting for them. After the reset
the resampler starts again from filter output 0 with y(-1) = 0 and
tau(0) = ``DFE_RS_TAU0`` / 2^32, and ``DFE_RS_STEP`` keeps its value. When
a channel reset, a ``DFE_RS_STEP`` write and a store of the channel meet in
cycle m, the store presented in m enters its bank in m+1 and is reported,
the channel is in reset from m+1, and the new ratio applies from output 0
of the next run.

The trigger unit sees a channel as running in a cycle in which it is out of
reset and either enabled or holding a sample that is neither stored nor
lost, and in a cycle in which one of its outputs enters its bank. A channel
holds an input beat accepted in cycle t from t+1 to the cycle u in which the
filter takes it, and the filter output that such an input completes from
u+1 to the cycle in which it enters its bank or is lost, or, with the
resampler on, to the cycle v-1 before it is ready. With the resampler on,
the channel also holds each resampler output from its start to the cycle in
which it enters its bank or is lost. A filter output that completes no
resampler output, and the filter outputs in the resampler's delay line, are
not held. A disabled channel therefore runs until its last sample is
stored, and the output that enters its bank in the first cycle of a reset
counts as well. A write in cycle m that enables the channel or releases it
from reset counts from m+1, as for the beats, so with the three-cycle view
of `Trigger timing`_ the guard holds the interrupt from m+4.

Triggers
========

A trigger has a channel, a 48-bit sample index, an entry address and an
armed bit. It fires when the first sample of its channel with an index at
or after its own enters the bank. A fire on a later index sets its missed
bit. Index comparisons are modulo 2^48 over half the range, so the counter
may wrap. Arming a trigger whose index is before the channel's next index
sets its stale bit and does not arm it.

A fired trigger starts its job 9 cycles after the sample entered its bank
when the controller is waiting. Otherwise the job starts when the
controller next reaches WFI, the late bit is set and ``EVT_JOB_LATE`` holds
the lateness. Two triggers that fire on one sample start in trigger-number
order, the second one late.

Trigger timing
--------------

The rules below fix the trigger unit's cycles. S is the cycle in which a
sample enters its bank and m the cycle of a register write.

* In a cycle in which a channel reports a stored sample, its next index
  equals that sample's index and advances from the next cycle. A dropped
  sample advances the next index without a stored report.
* Index x is before index y when (y - x) mod 2^48 lies in 1 to 2^47. A
  difference of exactly 2^47 therefore counts as before.
* A write in cycle m to a trigger's index or configuration applies to
  samples stored in cycle m and later. An arming write compares the index
  with the channel's next index of cycle m. If it is before, the stale bit
  and TRIG_STALE are set at the end of m+2 and the trigger stays disarmed.
  An arming write in the cycle the target sample is stored fires on it, on
  time. ARM and ``EVT_ARMED`` read the written value in m+1 and m+2 and the
  armed state from m+3.
* The fire for a sample stored in S is decided in S+2. The missed bit and
  TRIG_MISS are set at the end of S+2, and ARM reads 0 from S+3. The start
  pulse follows in S+6 when the controller waits.
* A trigger does not fire while its previous start is still pending. It
  stays armed and fires on a later sample, missed if that sample's index is
  later than its own. A start pulse in cycle c still counts as pending for
  the fire decision made in c, and no longer for decisions made after c.
* Pending starts go in fire order, and triggers that fire in one cycle go
  in trigger-number order. Starts can follow on consecutive cycles while
  the controller waits.
* Every start writes ``EVT_JOB`` bits 3:0 and ``EVT_JOB_LATE`` (0 when on
  time) at the end of its cycle. A late start also sets its late bit and
  TRIG_LATE then. The entry address is captured when the trigger fires, so
  a later write does not change or cancel a pending start. A core reset
  clears pending starts, ``EVT_JOB``, ``EVT_JOB_LATE``, ``EVT_MISSED``,
  ``EVT_LATE`` and ``EVT_STALE``.
* The interrupt guard is registered. In cycle c it uses the trigger
  indices, channels, ``EVT_ARMED`` and ``EVT_GUARD`` of cycle c-2 and the
  channels' guard indices and running states of cycle c-3. A trigger whose
  channel is not running does not hold the interrupt. A trigger that has
  fired holds the interrupt from its fire cycle until its start pulse, also
  seen in c-2, so an interrupt released by the fire cannot take the
  controller just before the start pulse and make the job late. A channel
  runs in the cycle S in which its sample is stored, so for a sample stored
  in S the guard holds through S+3 and the fire from S+4, even when the
  channel is disabled.
* A source event in cycle m shows in ``EVT_IRQ_STATUS`` from m+1 and on
  ``irq_o`` from m+2. The controller's external interrupt follows the
  status and ``EVT_IRQ_EN_CTL`` without a register.

Ordering and collisions
=======================

The table below gives the outcome wherever two requests can meet on one
address or resource.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - Host and controller on one register in one cycle
     - The controller's access is made first. The host's is made in a later cycle and sees the controller's write
   * - Controller and host ownership commands in one cycle
     - The controller's is made first. The host's then finds the bank with a change in flight and gets SLVERR if both name one bank
   * - Two ownership commands on one bank in consecutive cycles
     - The second is rejected, because the first is in flight
   * - A step entering a bank in the cycle a command on it takes effect
     - The step sees the new owner
   * - Steps of the old and the new owner entering one bank in one cycle
     - The new owner's step is served and the old owner's is refused
   * - A trigger that fires in the cycle a job's WFI enters execute
     - The job starts on time (9 cycles after the sample)
   * - A job start and an interrupt in one cycle
     - The job starts. The interrupt stays pending until the job ends
   * - Two triggers on one sample
     - The lower-numbered trigger starts its job. The other starts at the next WFI, late
   * - A host write to a W1C status bit in the cycle the source sets it
     - The bit stays set
   * - A cluster fault in the cycle a vector instruction is pushed
     - The instruction traps and the queue takes no write
   * - A configuration write and a running operation
     - The running operation keeps the configuration latched at its start
   * - A context write and a running operation
     - The write takes effect for steps presented from 3 cycles after the store's memory stage
   * - DMA SAVE followed by LOAD on the same rows
     - The LOAD's data transfers start after the SAVE has completed

Use cases
=========

The two use cases below set figures that the block is measured against.
Their reference programs are the top-level tests ``top_uc2_rake`` and
``top_uc3_search``.

Multipath despreading and combining
-----------------------------------

A rake receiver despreads F fingers on the ALU cluster and combines them on
the MAC cluster by maximal ratio. The reference program has F = 24 fingers,
six cells with four paths each, and three codes per finger, a pilot and two
data codes of spreading factor 32.

Each finger is one CORR in ONE mode with COMP codes, instruction codes of
zero and operand bit 31 set, so every chip m multiplies its sample by
i^-r(m). The dump period is the spreading factor, and a dump of accumulator
j gives the despread symbol d = rnd(2^-a x sum) of code j, where a is the
``POST`` shift. Contexts 0 to 2 and 4 to 6 form two sets, selected by
``CTXBASE``. While one finger runs on one set, the controller moves the
other set to the next finger's cell and chip 0 with jumps. A jump commutes
with the advance of the running steps, so its cycle does not matter as long
as it takes effect after the last step of the set's previous finger and
before the first step of its next one.

The channel estimate of finger f is h = rnd(2^-e x sum of its S pilot
symbols), made by a CMAC against the constant (1, 0). The combined symbol
of a data code is y = rnd(2^-c x sum over f of floor(2^-p x d x conj(h)))
per part, made by a CMAC with CONJ and a dump period of F, where p is the
product shift and c the dump shift.

The ALU cluster is busy in a cycle in which it presents a read step. The
despreading phase runs from the first read step of the first finger to the
last read step of the last finger. The cluster must be busy in at least 90 %
of the cycles of that phase while the controller issues the next finger's
jumps and configuration writes.

Error bound of the combined symbols
-----------------------------------

A floating-point model computes d~, h~ and y~ by the same formulas without
rounding or truncation. Every part of a combined symbol that does not
saturate then obeys

   abs(y - y~) <= 1/2 + 2^-c x (F x (1 - 2^-p) + 2^-p x sum over f of B)

with B = E_d x (abs(h~.I) + abs(h~.Q)) + E_h x (abs(d~.I) + abs(d~.Q)) +
2 x E_d x E_h for the despread data symbol d~ and the estimate h~ of each
finger. The bound follows from the rounding steps of the fixed-point path:

* A despread sum is exact before its dump rounds it, so a part of d differs
  from d~ by at most E_d = 1/2.
* An estimate is the mean of S rounded pilots, rounded once more, so
  E_h = 1/2 + S x E_d x 2^-e, which is 1 for S = 16 and e = 4.
* A part of d x conj(h) is a sum of two products, and the product of x + u
  and y + v differs from xy by at most abs(u y) + abs(x v) + abs(u v), which
  gives B.
* Every product is an integer, so the product shift, which rounds toward
  minus infinity, loses less than 1 - 2^-p per finger.
* The final dump rounds once more, by at most 1/2.

The despread symbols and estimates are checked against E_d and E_h as well.

Multipath search
----------------

A matched filter of N chips is evaluated at 1,024 lags in BCAST mode, and
SEARCH on the MAC cluster finds the strongest lag. One CORR of L = N + 63
elements with P = N, conjugated COMP codes and context j placed at chip
-7 - 8j of the code gives the 64 lags 8j + k (lane k) from its A stream's
start offset, so sixteen operations cover 1,024 lags. A result part is the
exact sum rounded once, so it differs from the floating-point matched filter
by at most 1/2, and its power I^2 + Q^2 by at most abs(I) + abs(Q) + 1/2.
SEARCH takes the earliest lag on a tie, as numpy.argmax does on the same
values. A detected lag can differ from the floating-point peak only when the
two powers lie within the sum of their bounds.

Bank reads are counted with ``XBAR_RD_COUNT``. The table below gives the
reads per output of the broadcast program and of two bank-parallel programs
that it is compared with.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Program
     - Operations
     - Reads per output
   * - Broadcast
     - One BCAST CORR of N + 63 elements for 64 lags
     - (N + 63) / 64
   * - Plain bank-parallel
     - One ONE mode CORR of N elements for each lag
     - N
   * - Staggered contexts
     - One ONE mode CORR of N + 7 elements for eight lags, context j at chip -j
     - (N + 7) / 8

The broadcast program must read at most 1/8 of the plain bank-parallel
figure, which holds for N of 9 and more. Against the staggered program the
ratio is (N + 63) / (8 (N + 7)). Note that the staggered program correlates
each lag over N + 7 chips of the code, so it serves only as a reference for
the read count.
