# ============================================================================
# calu.py  ALU cluster arithmetic, bit-true
# ============================================================================

# ============================================================================
# Number formats
# ============================================================================

S16_MIN = -(1 << 15)
S16_MAX = (1 << 15) - 1
S32_MIN = -(1 << 31)
S32_MAX = (1 << 31) - 1

CODE_ZERO = 4
CODE_ROTATION = 3

OP_CORR, OP_DESCR, OP_ADD, OP_SUB, OP_MAX, OP_MIN, OP_THR = range(7)
LOAD_ONE, LOAD_TWO, LOAD_OPND, LOAD_BCAST = range(4)
THRESHOLD_MASK = (1 << 17) - 1
LANES = 8
ACCUMULATORS = 8


def sat16(value):
    return max(S16_MIN, min(S16_MAX, value))


def sat32(value):
    return max(S32_MIN, min(S32_MAX, value))


def s16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def unpack(word):
    """Sample word to (I, Q)."""
    return s16(word >> 16), s16(word)


def pack(sample):
    in_phase, quadrature = sample
    return ((in_phase & 0xFFFF) << 16) | (quadrature & 0xFFFF)


def negate16(value):
    return sat16(-value)


# ============================================================================
# Short multiplier
# ============================================================================


def rotate(sample, code):
    """Multiply by i^r, or by zero when the zero flag is set.

    Negation saturates, so the result always fits 16 bits per part.
    """
    if code & CODE_ZERO:
        return 0, 0
    in_phase, quadrature = sample
    rotation = code & CODE_ROTATION
    if rotation == 0:
        return in_phase, quadrature
    if rotation == 1:
        return negate16(quadrature), in_phase
    if rotation == 2:
        return negate16(in_phase), negate16(quadrature)
    return quadrature, negate16(in_phase)


def rotate_exact(sample, rotation):
    """i^r x B without saturation, as the ADD and SUB formula is written."""
    in_phase, quadrature = sample
    rotation &= CODE_ROTATION
    if rotation == 0:
        return in_phase, quadrature
    if rotation == 1:
        return -quadrature, in_phase
    if rotation == 2:
        return -in_phase, -quadrature
    return quadrature, -in_phase


# ============================================================================
# Element operations
# ============================================================================


def element(op, operand, code0, a_word, b_word=0):
    """Result word of one element of DESCR, ADD, SUB, MAX, MIN or THR."""
    a = unpack(a_word)
    b = unpack(b_word)
    if op == OP_DESCR:
        return pack(rotate(a, code0))
    if op in (OP_ADD, OP_SUB):
        rotated = rotate_exact(b, operand)
        sign = 1 if op == OP_ADD else -1
        return pack((sat16(a[0] + sign * rotated[0]), sat16(a[1] + sign * rotated[1])))
    if op == OP_MAX:
        return pack((max(a[0], b[0]), max(a[1], b[1])))
    if op == OP_MIN:
        return pack((min(a[0], b[0]), min(a[1], b[1])))
    if op == OP_THR:
        return a_word if abs(a[0]) + abs(a[1]) >= (operand & THRESHOLD_MASK) else 0
    raise ValueError(f"operation {op} has no element result")


# ============================================================================
# Accumulators
# ============================================================================


class Accumulators:
    """acc[lane][j] as (I, Q), 32 bits per part with saturation."""

    def __init__(self):
        self.values = [[(0, 0)] * ACCUMULATORS for _ in range(LANES)]
        self.overflow = 0

    def clear(self):
        self.values = [[(0, 0)] * ACCUMULATORS for _ in range(LANES)]

    def clear_one(self, lanes, index):
        for lane in lanes:
            self.values[lane][index] = (0, 0)

    def add(self, lane, index, product):
        old_i, old_q = self.values[lane][index]
        new_i, new_q = old_i + product[0], old_q + product[1]
        if new_i != sat32(new_i) or new_q != sat32(new_q):
            self.overflow |= 1 << index
        self.values[lane][index] = (sat32(new_i), sat32(new_q))


# ============================================================================
# Dump post-processing
# ============================================================================


def round_shift(value, shift):
    """Arithmetic shift right with round half to even."""
    if shift == 0:
        return value
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def dump_word(parts, shift):
    """Sum of accumulator values, shifted, rounded and saturated to one sample word."""
    total_i = sum(part[0] for part in parts)
    total_q = sum(part[1] for part in parts)
    return pack((sat16(round_shift(total_i, shift)), sat16(round_shift(total_q, shift))))
