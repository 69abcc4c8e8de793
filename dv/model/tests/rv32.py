# ============================================================================
# rv32.py  Small RV32 encoder for the model tests
# ============================================================================

REGISTERS = {f"x{k}": k for k in range(32)}
REGISTERS.update(
    {
        "zero": 0, "ra": 1, "sp": 2, "gp": 3, "tp": 4, "t0": 5, "t1": 6, "t2": 7,
        "s0": 8, "s1": 9, "a0": 10, "a1": 11, "a2": 12, "a3": 13, "a4": 14, "a5": 15,
        "a6": 16, "a7": 17, "s2": 18, "s3": 19, "t3": 28, "t4": 29, "t5": 30, "t6": 31,
    }
)


def reg(name):
    return REGISTERS[name] if isinstance(name, str) else name


def r_type(opcode, funct3, funct7, rd, rs1, rs2):
    return (funct7 << 25) | (reg(rs2) << 20) | (reg(rs1) << 15) | (funct3 << 12) | (reg(rd) << 7) | opcode


def i_type(opcode, funct3, rd, rs1, imm):
    return ((imm & 0xFFF) << 20) | (reg(rs1) << 15) | (funct3 << 12) | (reg(rd) << 7) | opcode


def s_type(opcode, funct3, rs1, rs2, imm):
    imm &= 0xFFF
    return ((imm >> 5) << 25) | (reg(rs2) << 20) | (reg(rs1) << 15) | (funct3 << 12) | ((imm & 0x1F) << 7) | opcode


def b_type(funct3, rs1, rs2, offset):
    offset &= 0x1FFF
    return (
        ((offset >> 12) << 31)
        | (((offset >> 5) & 0x3F) << 25)
        | (reg(rs2) << 20)
        | (reg(rs1) << 15)
        | (funct3 << 12)
        | (((offset >> 1) & 0xF) << 8)
        | (((offset >> 11) & 1) << 7)
        | 0x63
    )


def j_type(rd, offset):
    offset &= 0x1FFFFF
    return (
        ((offset >> 20) << 31)
        | (((offset >> 1) & 0x3FF) << 21)
        | (((offset >> 11) & 1) << 20)
        | (((offset >> 12) & 0xFF) << 12)
        | (reg(rd) << 7)
        | 0x6F
    )


OP = {"add": (0, 0), "sub": (0, 0x20), "sll": (1, 0), "slt": (2, 0), "sltu": (3, 0), "xor": (4, 0),
      "srl": (5, 0), "sra": (5, 0x20), "or": (6, 0), "and": (7, 0), "mul": (0, 1), "mulh": (1, 1),
      "mulhsu": (2, 1), "mulhu": (3, 1), "div": (4, 1), "divu": (5, 1), "rem": (6, 1), "remu": (7, 1)}
OP_IMM = {"addi": 0, "slti": 2, "sltiu": 3, "xori": 4, "ori": 6, "andi": 7}
LOADS = {"lb": 0, "lh": 1, "lw": 2, "lbu": 4, "lhu": 5}
STORES = {"sb": 0, "sh": 1, "sw": 2}
BRANCHES = {"beq": 0, "bne": 1, "blt": 4, "bge": 5, "bltu": 6, "bgeu": 7}
CSR_OPS = {"csrrw": 1, "csrrs": 2, "csrrc": 3, "csrrwi": 5, "csrrsi": 6, "csrrci": 7}


def op(name, rd, rs1, rs2):
    funct3, funct7 = OP[name]
    return r_type(0x33, funct3, funct7, rd, rs1, rs2)


def opi(name, rd, rs1, imm):
    return i_type(0x13, OP_IMM[name], rd, rs1, imm)


def shift(name, rd, rs1, shamt):
    funct3, funct7 = {"slli": (1, 0), "srli": (5, 0), "srai": (5, 0x20)}[name]
    return i_type(0x13, funct3, rd, rs1, (funct7 << 5) | shamt)


def load(name, rd, rs1, imm):
    return i_type(0x03, LOADS[name], rd, rs1, imm)


def store(name, rs2, rs1, imm):
    return s_type(0x23, STORES[name], rs1, rs2, imm)


def branch(name, rs1, rs2, offset):
    return b_type(BRANCHES[name], rs1, rs2, offset)


def lui(rd, upper):
    return ((upper & 0xFFFFF) << 12) | (reg(rd) << 7) | 0x37


def auipc(rd, upper):
    return ((upper & 0xFFFFF) << 12) | (reg(rd) << 7) | 0x17


def jal(rd, offset):
    return j_type(rd, offset)


def jalr(rd, rs1, imm):
    return i_type(0x67, 0, rd, rs1, imm)


def csr(name, rd, number, source):
    return i_type(0x73, CSR_OPS[name], rd, source, number)


def li(rd, value):
    """One or two words that load a 32-bit constant."""
    value &= 0xFFFF_FFFF
    low = value & 0xFFF
    low = low - 0x1000 if low & 0x800 else low
    upper = ((value - low) >> 12) & 0xFFFFF
    if upper == 0:
        return [opi("addi", rd, 0, low)]
    return [lui(rd, upper), opi("addi", rd, rd, low)]


def vector(cluster, funct3, funct7, rd, rs1, rs2):
    opcode = 0x0B if cluster == "alu" else 0x2B
    return r_type(opcode, funct3, funct7, rd, rs1, rs2)


NOP = opi("addi", 0, 0, 0)
ECALL = 0x0000_0073
EBREAK = 0x0010_0073
MRET = 0x3020_0073
WFI = 0x1050_0073
SELF_LOOP = 0x0000_006F


def end_sequence(value=1):
    """Store value to MBX_C2H_MSG0 and loop."""
    return li("t6", 0x28010) + li("t5", value) + [store("sw", "t5", "t6", 0), SELF_LOOP]
