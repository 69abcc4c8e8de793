# ============================================================================
# iss.py  RV32IM controller instruction set simulator
# ============================================================================

import struct
from dataclasses import dataclass

MASK32 = 0xFFFF_FFFF
MASK64 = 0xFFFF_FFFF_FFFF_FFFF

# ============================================================================
# Address map
# ============================================================================

ITCM_BASE = 0x0_0000
ITCM_BYTES = 64 * 1024
DTCM_BASE = 0x1_0000
DTCM_BYTES = 8 * 1024
REG_BASE = 0x2_0000
REG_BYTES = 64 * 1024
PAGE_BYTES = 4096

MBX_C2H_MSG0_ADDR = 0x2_8010

# ============================================================================
# Opcodes and encodings
# ============================================================================

OPC_LOAD = 0x03
OPC_CUSTOM0 = 0x0B
OPC_MISC_MEM = 0x0F
OPC_OP_IMM = 0x13
OPC_AUIPC = 0x17
OPC_STORE = 0x23
OPC_CUSTOM1 = 0x2B
OPC_OP = 0x33
OPC_LUI = 0x37
OPC_BRANCH = 0x63
OPC_JALR = 0x67
OPC_JAL = 0x6F
OPC_SYSTEM = 0x73

INSN_ECALL = 0x0000_0073
INSN_EBREAK = 0x0010_0073
INSN_MRET = 0x3020_0073
INSN_WFI = 0x1050_0073

# Trap causes
EXC_FETCH_MISALIGN = 0
EXC_FETCH_FAULT = 1
EXC_ILLEGAL = 2
EXC_BREAKPOINT = 3
EXC_LOAD_MISALIGN = 4
EXC_LOAD_FAULT = 5
EXC_STORE_MISALIGN = 6
EXC_STORE_FAULT = 7
EXC_ECALL = 11
INTERRUPT = 0x8000_0000
INT_EXTERNAL = INTERRUPT | 11
INT_ALU_FAULT = INTERRUPT | 16
INT_MAC_FAULT = INTERRUPT | 17

# CSR numbers
CSR_MSTATUS = 0x300
CSR_MISA = 0x301
CSR_MIE = 0x304
CSR_MTVEC = 0x305
CSR_MSCRATCH = 0x340
CSR_MEPC = 0x341
CSR_MCAUSE = 0x342
CSR_MTVAL = 0x343
CSR_MIP = 0x344
CSR_MCYCLE = 0xB00
CSR_MINSTRET = 0xB02
CSR_MCYCLEH = 0xB80
CSR_MINSTRETH = 0xB82
CSR_MVENDORID = 0xF11
CSR_MARCHID = 0xF12
CSR_MIMPID = 0xF13
CSR_MHARTID = 0xF14
CSR_LOOP = {
    0x7C0: (0, "start"),
    0x7C1: (0, "end"),
    0x7C2: (0, "count"),
    0x7C4: (1, "start"),
    0x7C5: (1, "end"),
    0x7C6: (1, "count"),
}
READ_ONLY_CSRS = {CSR_MISA, CSR_MIP, CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MHARTID}
LOOP_ADDRESS_MASK = 0xFFFC

MISA_VALUE = 0x4000_1100
MSTATUS_MIE = 1 << 3
MSTATUS_MPIE = 1 << 7
MSTATUS_MPP = 3 << 11
MIE_MEIE = 1 << 11
MIE_ALU_FAULT = 1 << 16
MIE_MAC_FAULT = 1 << 17
MIE_WRITABLE = MIE_MEIE | MIE_ALU_FAULT | MIE_MAC_FAULT

# Vector instructions
ALU = "alu"
MAC = "mac"
VCLASS_OP = 0
VCLASS_CFG = 1
VLEN_MIN = 2
VLEN_MAX = 4096
ALU_OPS = {0: "CORR", 1: "DESCR", 2: "ADD", 3: "SUB", 4: "MAX", 5: "MIN", 6: "THR"}
MAC_OPS = {0: "CMAC", 1: "CMUL", 2: "MAG2", 3: "SEARCH", 4: "BFLY", 5: "COPY", 6: "BFLY4", 8: "DEMAP"}
BUTTERFLY_OPS = {"BFLY", "BFLY4"}
ALU_CFG_INDICES = frozenset(range(9))
MAC_CFG_INDICES = frozenset((0, 1, 2, 3, 4, 5, 6, 9, 10))
LOAD_ONE, LOAD_TWO, LOAD_OPND, LOAD_BCAST = 0, 1, 2, 3
CSRC_INSTR = 0
ALU_LOAD_MODES = {
    "CORR": {LOAD_ONE, LOAD_TWO, LOAD_BCAST},
    "DESCR": {LOAD_ONE},
    "ADD": {LOAD_OPND},
    "SUB": {LOAD_OPND},
    "MAX": {LOAD_OPND},
    "MIN": {LOAD_OPND},
    "THR": {LOAD_ONE},
}
PROD_SHIFT_MAX = 4
MAC_SHIFTED_OPS = {"CMAC", "MAG2"}


def signed(value):
    value &= MASK32
    return value - (1 << 32) if value & 0x8000_0000 else value


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Trap(Exception):
    def __init__(self, cause, tval=0):
        super().__init__(f"trap cause {cause:#x} tval {tval:#010x}")
        self.cause = cause
        self.tval = tval & MASK32


class ProgramError(Exception):
    """A program breaks a programming rule, so the hardware result is undefined."""


# ============================================================================
# Register region
# ============================================================================


class RegisterDevice:
    """Register region as the controller sees it; later model parts subclass it."""

    def read(self, address, cycle):
        """Return (ok, value); cycle is the load's memory stage."""
        raise NotImplementedError

    def write(self, address, value, cycle):
        """Return ok; the store takes effect at the end of its memory stage."""
        raise NotImplementedError


RO, RW, W1C, WO, RC, HOST_ONLY, NO_CTL_WRITE = "RO", "RW", "W1C", "WO", "RC", "HOST", "NOCTL"


def _register_table():
    table = {}

    def add(page, offset, access, reset=0):
        table[REG_BASE + page * PAGE_BYTES + offset] = (access, reset)

    # GLB
    add(0, 0x000, RO, 0x4D42_5001)
    add(0, 0x004, RO, 0x7)
    add(0, 0x008, NO_CTL_WRITE, 0)
    add(0, 0x00C, RO, 0)
    add(0, 0x010, RO, 0x0000_0100)

    # EVT
    add(1, 0x000, W1C)
    for offset in (0x004, 0x008, 0x00C):
        add(1, offset, RW)
    add(1, 0x010, RO)
    for offset in (0x014, 0x018, 0x01C):
        add(1, offset, W1C)
    add(1, 0x020, RO)
    add(1, 0x024, RO)
    for trigger in range(16):
        for offset in range(0, 16, 4):
            add(1, 0x100 + 16 * trigger + offset, RW)

    # XBAR
    add(2, 0x000, WO)
    add(2, 0x004, RO)
    for bank in range(8):
        add(2, 0x040 + 8 * bank, RW)
        add(2, 0x044 + 8 * bank, RW)

    # DMA
    add(3, 0x000, WO)
    add(3, 0x004, RW)
    for offset in (0x008, 0x00C, 0x010, 0x014):
        add(3, offset, RO)

    # VALU and VMAC
    for page in (4, 5):
        add(page, 0x000, RO)
        add(page, 0x004, RO)
        add(page, 0x008, WO)
        add(page, 0x00C, RO)
        add(page, 0x010, W1C)
    add(5, 0x020, RO)
    add(5, 0x024, RC)
    add(5, 0x028, RW)

    # CGEN
    for context in range(8):
        for offset in range(0, 0x34, 4):
            add(6, 64 * context + offset, WO if offset == 0x2C else RW)

    # DFE
    for channel in range(4):
        base = 256 * channel
        add(7, base + 0x00, RW, 0x2)
        add(7, base + 0x04, RW, 0x1)
        for offset in (0x08, 0x0C, 0x10, 0x14):
            add(7, base + offset, RW)
        add(7, base + 0x18, W1C)
        add(7, base + 0x1C, RO)
        add(7, base + 0x20, RO)
        for tap in range(32):
            add(7, base + 0x40 + 4 * tap, RW)
        add(7, base + 0xE0, RW)
        add(7, base + 0xE4, RW, 0x8000_0000)
        add(7, base + 0xE8, RW)
        add(7, base + 0xEC, RO)
        add(7, base + 0xF0, RO)
    add(7, 0x400, WO)
    add(7, 0x404, RW)
    add(7, 0x408, WO)

    # MBX
    for word in range(4):
        add(8, 0x00 + 4 * word, HOST_ONLY)
        add(8, 0x10 + 4 * word, RW)
    add(8, 0x20, HOST_ONLY)
    add(8, 0x24, WO)
    return table


REGISTER_TABLE = _register_table()


class SpecRegisters(RegisterDevice):
    """Register map of the specification with plain storage behind it.

    A read of an address listed in read_values returns the next value of its
    list (the last one repeats), so a test's register slave can be mirrored.
    """

    def __init__(self, read_values=None, faults=None):
        self.values = {address: reset for address, (access, reset) in REGISTER_TABLE.items()}
        self.read_values = {address: list(values) for address, values in (read_values or {}).items()}
        self.faults = dict(faults or {})
        self.writes = []
        self.pages = {}

    def attach(self, page, device):
        """Serve one 4 KiB page (GLB 0 to MBX 8) from another device."""
        self.pages[page] = device

    def page_device(self, address):
        return self.pages.get((address - REG_BASE) // PAGE_BYTES)

    def read(self, address, cycle):
        device = self.page_device(address)
        if device is not None:
            return device.read(address, cycle)
        if "read" in self.faults.get(address, ()) or address not in REGISTER_TABLE:
            return False, 0
        access, _ = REGISTER_TABLE[address]
        if address in self.read_values:
            values = self.read_values[address]
            return True, (values.pop(0) if len(values) > 1 else values[0]) & MASK32
        if access == WO:
            return True, 0
        return True, self.values[address]

    def write(self, address, value, cycle):
        device = self.page_device(address)
        if device is not None:
            return device.write(address, value, cycle)
        if "write" in self.faults.get(address, ()) or address not in REGISTER_TABLE:
            return False
        access, _ = REGISTER_TABLE[address]
        if access == NO_CTL_WRITE:
            return False
        self.writes.append((cycle, address, value))
        if access == RW:
            self.values[address] = value
        elif access == W1C:
            self.values[address] &= ~value & MASK32
        return True


# ============================================================================
# Decode
# ============================================================================


@dataclass
class Decoded:
    pc: int
    insn: int
    opcode: int
    rd: int
    rs1: int
    rs2: int
    funct3: int
    funct7: int
    sources: tuple
    illegal: bool = False
    fetch_fault: bool = False


def decode(pc, insn):
    opcode = insn & 0x7F
    rd = (insn >> 7) & 0x1F
    funct3 = (insn >> 12) & 0x7
    rs1 = (insn >> 15) & 0x1F
    rs2 = (insn >> 20) & 0x1F
    funct7 = insn >> 25
    reads = ()
    illegal = False

    if opcode in (OPC_LUI, OPC_AUIPC, OPC_JAL):
        reads = ()
    elif opcode == OPC_JALR:
        reads = (rs1,)
        illegal = funct3 != 0
    elif opcode == OPC_LOAD:
        reads = (rs1,)
        illegal = funct3 not in (0, 1, 2, 4, 5)
    elif opcode == OPC_STORE:
        reads = (rs1, rs2)
        illegal = funct3 not in (0, 1, 2)
    elif opcode == OPC_BRANCH:
        reads = (rs1, rs2)
        illegal = funct3 in (2, 3)
    elif opcode == OPC_OP_IMM:
        reads = (rs1,)
        if funct3 == 1:
            illegal = funct7 != 0
        elif funct3 == 5:
            illegal = funct7 not in (0x00, 0x20)
    elif opcode == OPC_OP:
        reads = (rs1, rs2)
        if funct7 == 0x20:
            illegal = funct3 not in (0, 5)
        else:
            illegal = funct7 not in (0x00, 0x01)
    elif opcode == OPC_MISC_MEM:
        illegal = funct3 != 0
    elif opcode == OPC_SYSTEM:
        if funct3 in (1, 2, 3):
            reads = (rs1,)
        elif funct3 in (5, 6, 7):
            reads = ()
        else:
            illegal = insn not in (INSN_ECALL, INSN_EBREAK, INSN_MRET, INSN_WFI)
    elif opcode in (OPC_CUSTOM0, OPC_CUSTOM1):
        reads = (rs1, rs2)
    else:
        illegal = True

    if illegal:
        reads = ()
    sources = tuple(sorted({reg for reg in reads if reg != 0}))
    return Decoded(pc, insn, opcode, rd, rs1, rs2, funct3, funct7, sources, illegal)


# ============================================================================
# Execution results
# ============================================================================


@dataclass
class VectorPush:
    """One entry for a cluster queue, as it leaves execute."""

    cycle: int
    cluster: str
    vclass: int
    func: int
    mods: int
    rs1_value: int
    rs2_value: int
    pc: int
    start: int = None


@dataclass
class Outcome:
    rd: int = 0
    value: int = 0
    next_pc: int = 0
    redirect: bool = False
    kind: str = "alu"
    loop_redirect: bool = False
    address: int = 0
    data: int = 0


@dataclass
class Loop:
    start: int = 0
    end: int = 0
    count: int = 0


@dataclass
class BuildOptions:
    has_cgen: bool = True
    has_butterfly: bool = True
    has_alu: bool = True
    has_mac: bool = True


# ============================================================================
# Hart
# ============================================================================


class Hart:
    def __init__(self, itcm_words=(), dtcm_bytes=b"", device=None, build=None):
        self.itcm = [0] * (ITCM_BYTES // 4)
        for index, word in enumerate(itcm_words):
            self.itcm[index] = word & MASK32
        self.dtcm = bytearray(DTCM_BYTES)
        self.dtcm[: len(dtcm_bytes)] = dtcm_bytes
        self.device = device if device is not None else SpecRegisters()
        self.build = build or BuildOptions()
        self.x = [0] * 32
        self.written = [True] + [False] * 31
        self.pc = ITCM_BASE
        self.mstatus_mie = False
        self.mstatus_mpie = False
        self.mie = 0
        self.mtvec = 0
        self.mscratch = 0
        self.mepc = 0
        self.mcause = 0
        self.mtval = 0
        self.mcycle_offset = 0
        self.minstret = 0
        self.loops = [Loop(), Loop()]
        self.loop_write_instret = [None, None]

        # Inputs for the cycle being executed
        self.mip_inputs = 0
        self.cycle = 0

    # ------------------------------------------------------------------------
    # Fetch
    # ------------------------------------------------------------------------

    def fetch(self, pc):
        if not ITCM_BASE <= pc < ITCM_BASE + ITCM_BYTES:
            decoded = decode(pc, 0)
            decoded.sources = ()
            decoded.fetch_fault = True
            return decoded
        decoded = decode(pc, self.itcm[(pc - ITCM_BASE) >> 2])
        if not decoded.illegal and not self.word_legal(decoded):
            decoded.illegal = True
            decoded.sources = ()
        return decoded

    def word_legal(self, decoded):
        """Checks that need only the instruction word and the build.

        A failure here is found in decode, so the instruction never waits for
        its operands.
        """
        if decoded.opcode == OPC_SYSTEM and decoded.funct3 & 3:
            number = decoded.insn >> 20
            writes = decoded.funct3 & 3 == 1 or decoded.rs1 != 0
            return self.csr_known(number) and not (writes and number in READ_ONLY_CSRS)
        if decoded.opcode in (OPC_CUSTOM0, OPC_CUSTOM1):
            return self.vector_word_legal(decoded)
        return True

    # ------------------------------------------------------------------------
    # Traps
    # ------------------------------------------------------------------------

    def take_trap(self, cause, tval, epc):
        self.mepc = epc & ~3 & MASK32
        self.mcause = cause & MASK32
        self.mtval = tval & MASK32
        self.mstatus_mpie = self.mstatus_mie
        self.mstatus_mie = False
        self.pc = self.mtvec

    def interrupt_pending(self):
        """Highest priority interrupt that is pending and enabled, or None."""
        if not self.mstatus_mie:
            return None
        return self.interrupt_enabled()

    def interrupt_enabled(self):
        """Highest priority interrupt that is pending and enabled in mie, whatever mstatus.MIE holds."""
        pending = self.mip_inputs & self.mie
        for bit, cause in ((MIE_ALU_FAULT, INT_ALU_FAULT), (MIE_MAC_FAULT, INT_MAC_FAULT), (MIE_MEIE, INT_EXTERNAL)):
            if pending & bit:
                return cause
        return None

    # ------------------------------------------------------------------------
    # CSRs
    # ------------------------------------------------------------------------

    def mcycle(self, cycle):
        return (cycle + self.mcycle_offset) & MASK64

    def csr_read(self, number):
        if number == CSR_MSTATUS:
            return MSTATUS_MPP | (MSTATUS_MIE if self.mstatus_mie else 0) | (MSTATUS_MPIE if self.mstatus_mpie else 0)
        if number == CSR_MISA:
            return MISA_VALUE
        if number == CSR_MIE:
            return self.mie
        if number == CSR_MTVEC:
            return self.mtvec
        if number == CSR_MSCRATCH:
            return self.mscratch
        if number == CSR_MEPC:
            return self.mepc
        if number == CSR_MCAUSE:
            return self.mcause
        if number == CSR_MTVAL:
            return self.mtval
        if number == CSR_MIP:
            return self.mip_inputs & MIE_WRITABLE
        if number == CSR_MCYCLE:
            return self.mcycle(self.cycle) & MASK32
        if number == CSR_MCYCLEH:
            return self.mcycle(self.cycle) >> 32
        if number == CSR_MINSTRET:
            return self.minstret & MASK32
        if number == CSR_MINSTRETH:
            return (self.minstret >> 32) & MASK32
        if number in (CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MHARTID):
            return 0
        if number in CSR_LOOP:
            index, name = CSR_LOOP[number]
            return getattr(self.loops[index], name)
        raise Trap(EXC_ILLEGAL)

    def csr_write(self, number, value):
        value &= MASK32
        if number == CSR_MSTATUS:
            self.mstatus_mie = bool(value & MSTATUS_MIE)
            self.mstatus_mpie = bool(value & MSTATUS_MPIE)
        elif number == CSR_MIE:
            self.mie = value & MIE_WRITABLE
        elif number == CSR_MTVEC:
            self.mtvec = value & ~3 & MASK32
        elif number == CSR_MSCRATCH:
            self.mscratch = value
        elif number == CSR_MEPC:
            self.mepc = value & ~3 & MASK32
        elif number == CSR_MCAUSE:
            self.mcause = value
        elif number == CSR_MTVAL:
            self.mtval = value

        # The write cycle loads the counter instead of counting, so neither
        # half advances in it
        elif number in (CSR_MCYCLE, CSR_MCYCLEH):
            current = self.mcycle(self.cycle)
            if number == CSR_MCYCLE:
                new = (current & ~MASK32 & MASK64) | value
            else:
                new = (value << 32) | (current & MASK32)
            self.mcycle_offset = (new - (self.cycle + 1)) & MASK64
        elif number == CSR_MINSTRET:
            self.minstret = ((self.minstret & ~MASK32 & MASK64) | value) - 1
        elif number == CSR_MINSTRETH:
            self.minstret = ((value << 32) | (self.minstret & MASK32)) - 1
        elif number in CSR_LOOP:
            index, name = CSR_LOOP[number]
            if name != "count":
                value &= LOOP_ADDRESS_MASK
            setattr(self.loops[index], name, value)
            self.loop_write_instret[index] = self.minstret
        else:
            raise Trap(EXC_ILLEGAL)

    def csr_known(self, number):
        return number in CSR_LOOP or number in READ_ONLY_CSRS or number in (
            CSR_MSTATUS,
            CSR_MIE,
            CSR_MTVEC,
            CSR_MSCRATCH,
            CSR_MEPC,
            CSR_MCAUSE,
            CSR_MTVAL,
            CSR_MCYCLE,
            CSR_MCYCLEH,
            CSR_MINSTRET,
            CSR_MINSTRETH,
        )

    # ------------------------------------------------------------------------
    # Data memory
    # ------------------------------------------------------------------------

    def load(self, address, size, cycle):
        if address % size:
            raise Trap(EXC_LOAD_MISALIGN, address)
        if DTCM_BASE <= address < DTCM_BASE + DTCM_BYTES:
            offset = address - DTCM_BASE
            return int.from_bytes(self.dtcm[offset : offset + size], "little")
        if REG_BASE <= address < REG_BASE + REG_BYTES and size == 4:
            ok, value = self.device.read(address, cycle)
            if ok:
                return value & MASK32
        raise Trap(EXC_LOAD_FAULT, address)

    def store(self, address, size, value, cycle):
        if address % size:
            raise Trap(EXC_STORE_MISALIGN, address)
        if DTCM_BASE <= address < DTCM_BASE + DTCM_BYTES:
            offset = address - DTCM_BASE
            self.dtcm[offset : offset + size] = (value & ((1 << (8 * size)) - 1)).to_bytes(size, "little")
            return
        if REG_BASE <= address < REG_BASE + REG_BYTES and size == 4:
            if self.device.write(address, value & MASK32, cycle):
                return
        raise Trap(EXC_STORE_FAULT, address)

    # ------------------------------------------------------------------------
    # Hardware loops
    # ------------------------------------------------------------------------

    def sequential_next(self, pc):
        """Next PC after a non-redirecting instruction at pc, with loop updates."""
        for index, loop in enumerate(self.loops):
            if loop.count == 0 or pc != loop.end:
                continue
            written = self.loop_write_instret[index]
            if written is not None and self.minstret - written < 3:
                raise ProgramError(f"loop {index} CSR written fewer than two instructions before its end at {pc:#x}")
            if loop.count > 1:
                loop.count -= 1
                return loop.start & MASK32, True
            loop.count = 0
        return (pc + 4) & MASK32, False

    # ------------------------------------------------------------------------
    # Vector instruction checks
    # ------------------------------------------------------------------------

    def vector_word_legal(self, decoded):
        cluster = ALU if decoded.opcode == OPC_CUSTOM0 else MAC
        mods = decoded.rd
        present = self.build.has_alu if cluster == ALU else self.build.has_mac
        if not present:
            return False
        if decoded.funct3 == VCLASS_CFG:
            indices = ALU_CFG_INDICES if cluster == ALU else MAC_CFG_INDICES
            return mods == 0 and decoded.rs2 == 0 and decoded.funct7 in indices
        if decoded.funct3 != VCLASS_OP:
            return False
        name = (ALU_OPS if cluster == ALU else MAC_OPS).get(decoded.funct7)
        if name is None or (name in BUTTERFLY_OPS and not self.build.has_butterfly):
            return False
        if cluster == MAC:
            return not mods & 0x1C
        code_source = (mods >> 2) & 3
        if mods & 3 not in ALU_LOAD_MODES[name]:
            return False
        return code_source == CSRC_INSTR or (name in ("CORR", "DESCR") and self.build.has_cgen)

    def vector_instruction(self, decoded, faulted):
        """Return the queue entry of a word-legal vector instruction or raise its trap."""
        self.check_sources(decoded)
        cluster = ALU if decoded.opcode == OPC_CUSTOM0 else MAC
        rs1_value = self.x[decoded.rs1]
        rs2_value = self.x[decoded.rs2]
        illegal = Trap(EXC_ILLEGAL, decoded.insn)

        # Operand value checks
        if decoded.funct3 == VCLASS_OP:
            name = (ALU_OPS if cluster == ALU else MAC_OPS)[decoded.funct7]
            if not VLEN_MIN <= rs1_value <= VLEN_MAX:
                raise illegal
            if name in MAC_SHIFTED_OPS and rs2_value & 7 > PROD_SHIFT_MAX:
                raise illegal
        if faulted:
            raise illegal
        return VectorPush(0, cluster, decoded.funct3, decoded.funct7, decoded.rd, rs1_value, rs2_value, decoded.pc)

    # ------------------------------------------------------------------------
    # Execute
    # ------------------------------------------------------------------------

    def check_sources(self, decoded):
        """The register file is not reset, so reading a register before its first write is undefined."""
        for reg in decoded.sources:
            if not self.written[reg]:
                raise ProgramError(f"instruction at {decoded.pc:#x} reads x{reg} before any write")

    def execute(self, decoded, cycle):
        """Execute one instruction in its execute cycle; raise Trap on an exception.

        A vector instruction is not executed here: the caller pushes it and
        then calls retire_vector().
        """
        self.check_sources(decoded)
        self.cycle = cycle
        pc = decoded.pc
        insn = decoded.insn
        opcode = decoded.opcode
        funct3 = decoded.funct3
        x = self.x
        a = x[decoded.rs1]
        b = x[decoded.rs2]
        memory_cycle = cycle + 1

        if decoded.fetch_fault:
            raise Trap(EXC_FETCH_FAULT, pc)
        if decoded.illegal:
            raise Trap(EXC_ILLEGAL, insn)

        outcome = Outcome()
        result = None

        if opcode == OPC_LUI:
            result = insn & 0xFFFF_F000
        elif opcode == OPC_AUIPC:
            result = (pc + (insn & 0xFFFF_F000)) & MASK32
        elif opcode == OPC_JAL:
            offset = sext(
                ((insn >> 31) << 20) | (((insn >> 12) & 0xFF) << 12) | (((insn >> 20) & 1) << 11) | (((insn >> 21) & 0x3FF) << 1),
                21,
            )
            target = (pc + offset) & MASK32
            if target & 3:
                raise Trap(EXC_FETCH_MISALIGN, target)
            result = (pc + 4) & MASK32
            outcome.next_pc, outcome.redirect, outcome.kind = target, True, "jump"
        elif opcode == OPC_JALR:
            target = (a + sext(insn >> 20, 12)) & ~1 & MASK32
            if target & 3:
                raise Trap(EXC_FETCH_MISALIGN, target)
            result = (pc + 4) & MASK32
            outcome.next_pc, outcome.redirect, outcome.kind = target, True, "jump"
        elif opcode == OPC_BRANCH:
            sa, sb = signed(a), signed(b)
            taken = {
                0: a == b,
                1: a != b,
                4: sa < sb,
                5: sa >= sb,
                6: a < b,
                7: a >= b,
            }[funct3]
            outcome.kind = "branch"
            if taken:
                offset = sext(
                    ((insn >> 31) << 12) | (((insn >> 7) & 1) << 11) | (((insn >> 25) & 0x3F) << 5) | (((insn >> 8) & 0xF) << 1),
                    13,
                )
                target = (pc + offset) & MASK32
                if target & 3:
                    raise Trap(EXC_FETCH_MISALIGN, target)
                outcome.next_pc, outcome.redirect = target, True
        elif opcode == OPC_LOAD:
            address = (a + sext(insn >> 20, 12)) & MASK32
            size = {0: 1, 1: 2, 2: 4, 4: 1, 5: 2}[funct3]
            raw = self.load(address, size, memory_cycle)
            result = sext(raw, 8 * size) & MASK32 if funct3 in (0, 1) else raw
            outcome.kind, outcome.address = "load", address
        elif opcode == OPC_STORE:
            address = (a + sext(((insn >> 25) << 5) | ((insn >> 7) & 0x1F), 12)) & MASK32
            size = {0: 1, 1: 2, 2: 4}[funct3]
            self.store(address, size, b, memory_cycle)
            outcome.kind, outcome.address, outcome.data = "store", address, b
        elif opcode == OPC_OP_IMM:
            result = self.alu(funct3, decoded.funct7, a, sext(insn >> 20, 12) & MASK32, immediate=True)
        elif opcode == OPC_OP:
            if decoded.funct7 == 0x01:
                result = self.muldiv(funct3, a, b)
                outcome.kind = "mul" if funct3 < 4 else "div"
            else:
                result = self.alu(funct3, decoded.funct7, a, b, immediate=False)
        elif opcode == OPC_MISC_MEM:
            pass
        elif opcode == OPC_SYSTEM:
            if funct3 == 0:
                if insn == INSN_ECALL:
                    raise Trap(EXC_ECALL, 0)
                if insn == INSN_EBREAK:
                    raise Trap(EXC_BREAKPOINT, pc)
                if insn == INSN_MRET:
                    self.mstatus_mie = self.mstatus_mpie
                    self.mstatus_mpie = True
                    outcome.next_pc, outcome.redirect, outcome.kind = self.mepc, True, "mret"
                else:
                    outcome.kind = "wfi"
            else:
                result = self.csr_instruction(decoded, a)
                outcome.kind = "csr"
        else:
            raise Trap(EXC_ILLEGAL, insn)

        if result is not None and decoded.rd != 0:
            x[decoded.rd] = result & MASK32
            self.written[decoded.rd] = True
            outcome.rd, outcome.value = decoded.rd, result & MASK32
        self.finish(decoded, outcome)
        return outcome

    def retire_vector(self, decoded):
        outcome = Outcome(kind="vector")
        self.finish(decoded, outcome)
        return outcome

    def finish(self, decoded, outcome):
        if not outcome.redirect:
            outcome.next_pc, outcome.loop_redirect = self.sequential_next(decoded.pc)
        self.pc = outcome.next_pc
        self.minstret = (self.minstret + 1) & MASK64

    def csr_instruction(self, decoded, rs1_value):
        number = decoded.insn >> 20
        funct3 = decoded.funct3
        operand = rs1_value if funct3 < 4 else decoded.rs1
        kind = funct3 & 3
        writes = kind == 1 or decoded.rs1 != 0
        if not self.csr_known(number) or (writes and number in READ_ONLY_CSRS):
            raise Trap(EXC_ILLEGAL, decoded.insn)
        old = self.csr_read(number) & MASK32
        if writes:
            if kind == 1:
                new = operand
            elif kind == 2:
                new = old | operand
            else:
                new = old & ~operand
            self.csr_write(number, new)
        return old

    @staticmethod
    def alu(funct3, funct7, a, b, immediate):
        shamt = b & 0x1F
        if funct3 == 0:
            return (a - b) & MASK32 if funct7 == 0x20 and not immediate else (a + b) & MASK32
        if funct3 == 1:
            return (a << shamt) & MASK32
        if funct3 == 2:
            return int(signed(a) < signed(b))
        if funct3 == 3:
            return int(a < b)
        if funct3 == 4:
            return a ^ b
        if funct3 == 5:
            return (signed(a) >> shamt) & MASK32 if funct7 == 0x20 else a >> shamt
        if funct3 == 6:
            return a | b
        return a & b

    @staticmethod
    def muldiv(funct3, a, b):
        sa, sb = signed(a), signed(b)
        if funct3 == 0:
            return (sa * sb) & MASK32
        if funct3 == 1:
            return ((sa * sb) >> 32) & MASK32
        if funct3 == 2:
            return ((sa * b) >> 32) & MASK32
        if funct3 == 3:
            return ((a * b) >> 32) & MASK32
        if funct3 == 4:
            if b == 0:
                return MASK32
            if sa == -(1 << 31) and sb == -1:
                return a
            quotient = abs(sa) // abs(sb)
            return (-quotient if (sa < 0) != (sb < 0) else quotient) & MASK32
        if funct3 == 5:
            return MASK32 if b == 0 else a // b
        if funct3 == 6:
            if b == 0:
                return a
            if sa == -(1 << 31) and sb == -1:
                return 0
            remainder = abs(sa) % abs(sb)
            return (-remainder if sa < 0 else remainder) & MASK32
        return a if b == 0 else a % b


# ============================================================================
# Program images
# ============================================================================


def read_hex_words(path):
    words = []
    address = 0
    with open(path, encoding="ascii") as image:
        for raw in image:
            line = raw.split("//", 1)[0].split("#", 1)[0].strip()
            for token in line.split():
                if token.startswith("@"):
                    address = int(token[1:], 16)
                    continue
                while len(words) <= address:
                    words.append(0)
                words[address] = int(token, 16) & MASK32
                address += 1
    return words


def words_to_bytes(words):
    return b"".join((word & MASK32).to_bytes(4, "little") for word in words)


def read_elf(path):
    """Return (itcm_words, dtcm_bytes) from the loadable segments of an ELF file."""
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:4] != b"\x7fELF" or data[4] != 1 or data[5] != 1:
        raise ValueError(f"{path}: not a 32-bit little-endian ELF file")
    phoff, = struct.unpack_from("<I", data, 0x1C)
    phentsize, phnum = struct.unpack_from("<HH", data, 0x2A)
    itcm = bytearray(ITCM_BYTES)
    dtcm = bytearray(DTCM_BYTES)
    itcm_used = dtcm_used = 0
    for index in range(phnum):
        kind, offset, _, paddr, filesz, _, _, _ = struct.unpack_from("<IIIIIIII", data, phoff + index * phentsize)
        if kind != 1 or filesz == 0:
            continue
        contents = data[offset : offset + filesz]
        if ITCM_BASE <= paddr and paddr + filesz <= ITCM_BASE + ITCM_BYTES:
            start = paddr - ITCM_BASE
            itcm[start : start + filesz] = contents
            itcm_used = max(itcm_used, start + filesz)
        elif DTCM_BASE <= paddr and paddr + filesz <= DTCM_BASE + DTCM_BYTES:
            start = paddr - DTCM_BASE
            dtcm[start : start + filesz] = contents
            dtcm_used = max(dtcm_used, start + filesz)
        else:
            raise ValueError(f"{path}: segment at {paddr:#010x} lies outside ITCM and DTCM")
    words = [int.from_bytes(itcm[k : k + 4], "little") for k in range(0, (itcm_used + 3) & ~3, 4)]
    return words, bytes(dtcm[:dtcm_used])
