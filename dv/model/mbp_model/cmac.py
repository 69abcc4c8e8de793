# ============================================================================
# cmac.py  MAC cluster arithmetic, bit-true
# ============================================================================

import math

import numpy as np

from .calu import S16_MAX, S16_MIN, pack, round_shift, sat16, unpack

# ============================================================================
# Number formats and codes
# ============================================================================

LANES = 4
S40_MIN = -(1 << 39)
S40_MAX = (1 << 39) - 1
SHIFT_MAX = 4
FIFO_DEPTH = 8
TWIDDLE_POINTS = 1024
TWIDDLE_ENTRIES = 768
STAGE_MAX = 9
STAGE4_MAX = 8
BFLY4_SHIFT = 17

OP_CMAC, OP_CMUL, OP_MAG2, OP_SEARCH, OP_BFLY, OP_COPY, OP_BFLY4 = range(7)
OP_DEMAP = 8
OP_NAMES = {
    OP_CMAC: "CMAC",
    OP_CMUL: "CMUL",
    OP_MAG2: "MAG2",
    OP_SEARCH: "SEARCH",
    OP_BFLY: "BFLY",
    OP_COPY: "COPY",
    OP_BFLY4: "BFLY4",
    OP_DEMAP: "DEMAP",
}
MOD_CONJ = 1
MOD_CLR = 2


def sat40(value):
    return max(S40_MIN, min(S40_MAX, value))


def conjugate(sample):
    """Exact conjugate, so (x, -32768) becomes (x, 32768)."""
    return sample[0], -sample[1]


# ============================================================================
# Products
# ============================================================================


def product(a, b, conj=False):
    """A x B, or A x conj(B), exact on (I, Q) pairs (33 bits per part)."""
    if conj:
        b = conjugate(b)
    return a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0]


def magnitude(a):
    """A.I^2 + A.Q^2, an unsigned number of up to 32 bits."""
    return a[0] * a[0] + a[1] * a[1]


def cmac_term(a, b, conj=False, shift=0):
    """Accumulator increment of one CMAC element."""
    real, imag = product(a, b, conj)
    return real >> shift, imag >> shift


def mag2_term(a, shift=0):
    """Accumulator increment of one MAG2 element; acc.Q is unchanged."""
    return magnitude(a) >> shift, 0


def cmul(a_word, b_word, conj=False):
    """CMUL result word: sat16(rnd(P / 2^15)) per part."""
    real, imag = product(unpack(a_word), unpack(b_word), conj)
    return pack((sat16(round_shift(real, 15)), sat16(round_shift(imag, 15))))


def copy(a_word):
    return a_word & 0xFFFF_FFFF


# ============================================================================
# Butterflies
# ============================================================================


def reverse_bits(value, width):
    result = 0
    for _ in range(width):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def twiddle_scale(x):
    return max(S16_MIN, min(S16_MAX, round(32768 * x)))


TWIDDLES = [
    (twiddle_scale(math.cos(2 * math.pi * k / TWIDDLE_POINTS)), twiddle_scale(-math.sin(2 * math.pi * k / TWIDDLE_POINTS)))
    for k in range(TWIDDLE_ENTRIES)
]


def twiddle_index(stage, first, n):
    """k of butterfly n of an operation with stage s and first butterfly n0."""
    return reverse_bits((first + n) % (1 << stage), stage) << (STAGE_MAX - stage)


def twiddle(k, conj=False):
    """W(k) as (I, Q); with CONJ the exact conjugate, whose Q can be +32768."""
    value = TWIDDLES[k]
    return conjugate(value) if conj else value


def butterfly(a_word, b_word, k, conj=False):
    """Result words S[2n] and S[2n+1] of one butterfly with twiddle W(k)."""
    a = unpack(a_word)
    t = product(unpack(b_word), twiddle(k, conj))
    upper = tuple(sat16(round_shift((a[part] << 15) + t[part], 16)) for part in range(2))
    lower = tuple(sat16(round_shift((a[part] << 15) - t[part], 16)) for part in range(2))
    return pack(upper), pack(lower)


def butterfly_operand(stage, first):
    return (stage & 0xF) | ((first & 0x1FF) << 16)


def bfly(a_words, b_words, stage, first, conj=False):
    """One BFLY operation: S words in order S[0], S[1], ... for len(a_words) butterflies."""
    results = []
    for n, (a_word, b_word) in enumerate(zip(a_words, b_words)):
        results.extend(butterfly(a_word, b_word, twiddle_index(stage, first, n), conj))
    return results


def twiddle_index4(stage, first, n):
    """k of radix-4 butterfly n of a BFLY4 with stage s and first butterfly n0."""
    return reverse_bits((first + n) % (1 << stage), stage) << (STAGE4_MAX - stage)


def times_i(value, sign=1):
    """Exact product by i (sign 1) or -i (sign -1): i x (I, Q) = (-Q, I)."""
    return (-sign * value[1], sign * value[0])


def butterfly4(x_words, k, conj=False):
    """Result words S[4n] to S[4n+3] of one radix-4 butterfly: X0, X2, X1, X3."""
    x = [unpack(word) for word in x_words]
    a = (x[0][0] << 15, x[0][1] << 15)
    t1, t2, t3 = (product(x[q], twiddle(q * k, conj)) for q in (1, 2, 3))

    # Two rounds of exact additions
    u0 = (a[0] + t2[0], a[1] + t2[1])
    u1 = (a[0] - t2[0], a[1] - t2[1])
    v0 = (t1[0] + t3[0], t1[1] + t3[1])
    v1 = times_i((t1[0] - t3[0], t1[1] - t3[1]), 1 if conj else -1)
    x_0 = (u0[0] + v0[0], u0[1] + v0[1])
    x_2 = (u0[0] - v0[0], u0[1] - v0[1])
    x_1 = (u1[0] + v1[0], u1[1] + v1[1])
    x_3 = (u1[0] - v1[0], u1[1] - v1[1])
    return [pack(tuple(sat16(round_shift(part, BFLY4_SHIFT)) for part in value)) for value in (x_0, x_2, x_1, x_3)]


def bfly4(x0_words, x1_words, x2_words, x3_words, stage, first, conj=False):
    """One BFLY4 operation: S words in order for len(x0_words) butterflies."""
    results = []
    for n, quad in enumerate(zip(x0_words, x1_words, x2_words, x3_words)):
        results.extend(butterfly4(quad, twiddle_index4(stage, first, n), conj))
    return results


def stage_plan(points):
    """Stages of a 2^m-point transform as (radix, stage) pairs; an odd m puts the radix-2 stage first."""
    stages = points.bit_length() - 1
    if points != 1 << stages or not 4 <= stages <= STAGE_MAX + 1:
        raise ValueError("the transform needs 2^m points, m from 4 to 10")
    plan = [(2, 0)] if stages % 2 else []
    plan += [(4, stage) for stage in range(stages % 2, stages, 2)]
    return plan


def fft4_stages(words, conj=False):
    """Radix-4 or mixed-radix constant-geometry transform as the BFLY4, BFLY and COPY passes run it.

    Returns the natural-order output words, scaled by 1 / 2^m.
    """
    data = [int(word) & 0xFFFF_FFFF for word in words]
    points = len(data)
    quarter, eighth = points // 4, points // 8
    for radix, stage in stage_plan(points):
        if radix == 2:
            half = points // 2
            low, high = data[:half], data[half:]
            data = bfly(low[:quarter], high[:quarter], stage, 0, conj) + bfly(low[quarter:], high[quarter:], stage, quarter, conj)
            continue
        output = []
        for first in (0, eighth):
            picks = [data[first + q * quarter : first + q * quarter + eighth] for q in range(4)]
            output += bfly4(*picks, stage, first, conj)
        data = output
    stages = points.bit_length() - 1
    natural = [0] * points
    for q, word in enumerate(data):
        natural[reverse_bits(q, stages)] = word
    return natural


# ============================================================================
# Accumulators and dumps
# ============================================================================


class Accumulators:
    """acc[lane] as (I, Q), 40 bits per part with saturation and sticky per-lane flags."""

    def __init__(self):
        self.values = [(0, 0)] * LANES
        self.overflow = 0

    def clear(self):
        self.values = [(0, 0)] * LANES

    def add(self, lane, term):
        old_i, old_q = self.values[lane]
        new_i, new_q = old_i + term[0], old_q + term[1]
        if new_i != sat40(new_i) or new_q != sat40(new_q):
            self.overflow |= 1 << lane
        self.values[lane] = (sat40(new_i), sat40(new_q))

    def dump(self, shift):
        """Lane sum (42 bits), convergent rounding by shift, sat16; the accumulators clear."""
        total_i = sum(value[0] for value in self.values)
        total_q = sum(value[1] for value in self.values)
        self.clear()
        return pack((sat16(round_shift(total_i, shift)), sat16(round_shift(total_q, shift))))


def accumulate(accumulators, op, a_words, b_words=None, conj=False, shift=0, per_step=4, period=0, dump_shift=0):
    """Run CMAC or MAG2 over a vector; return the dump words.

    Element n is processed by lane n mod per_step, the lane of its place in
    its step. A dump follows every element n with (n + 1) mod period = 0.
    """
    dumps = []
    for n, a_word in enumerate(a_words):
        a = unpack(a_word)
        if op == OP_CMAC:
            term = cmac_term(a, unpack(b_words[n]), conj, shift)
        elif op == OP_MAG2:
            term = mag2_term(a, shift)
        else:
            raise ValueError(f"operation {op} does not accumulate")
        accumulators.add(n % per_step, term)
        if period and (n + 1) % period == 0:
            dumps.append(accumulators.dump(dump_shift))
    return dumps


# ============================================================================
# Running maximum and result FIFO
# ============================================================================


def search(a_words):
    """(maximum, index) of A.I^2 + A.Q^2; the earliest index wins a tie, zero gives (0, 0)."""
    best, index = 0, 0
    for n, a_word in enumerate(a_words):
        value = magnitude(unpack(a_word))
        if value > best:
            best, index = value, n
    return best, index


class ResultFifo:
    """Eight entries of (maximum, index) with a sticky overflow bit."""

    def __init__(self):
        self.entries = []
        self.overflow = False

    def push(self, maximum, index):
        """Return False when the FIFO is full and the entry is dropped."""
        if len(self.entries) >= FIFO_DEPTH:
            self.overflow = True
            return False
        self.entries.append((maximum & 0xFFFF_FFFF, index & 0xFFF))
        return True

    def peek(self):
        return self.entries[0] if self.entries else (0, 0)

    def pop(self):
        return self.entries.pop(0) if self.entries else (0, 0)

    def level(self):
        return len(self.entries)


# ============================================================================
# Vector forms on NumPy arrays
# ============================================================================


def split_words(words):
    """int64 arrays of I and Q from sample words."""
    words = np.asarray(words, dtype=np.int64) & 0xFFFF_FFFF
    in_phase = ((words >> 16) & 0xFFFF).astype(np.int64)
    quadrature = (words & 0xFFFF).astype(np.int64)
    return np.where(in_phase >= 0x8000, in_phase - 0x10000, in_phase), np.where(quadrature >= 0x8000, quadrature - 0x10000, quadrature)


def join_words(in_phase, quadrature):
    return ((np.asarray(in_phase, dtype=np.int64) & 0xFFFF) << 16) | (np.asarray(quadrature, dtype=np.int64) & 0xFFFF)


def round_shift_array(values, shift):
    """Convergent rounding of int64 values by shift bits."""
    values = np.asarray(values, dtype=np.int64)
    if shift == 0:
        return values
    quotient = values >> shift
    remainder = values - (quotient << shift)
    half = 1 << (shift - 1)
    up = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return quotient + up.astype(np.int64)


def sat16_array(values):
    return np.clip(values, S16_MIN, S16_MAX)


def cmul_array(a_words, b_words, conj=False):
    a_i, a_q = split_words(a_words)
    b_i, b_q = split_words(b_words)
    if conj:
        b_q = -b_q
    real = a_i * b_i - a_q * b_q
    imag = a_i * b_q + a_q * b_i
    return join_words(sat16_array(round_shift_array(real, 15)), sat16_array(round_shift_array(imag, 15)))


def bfly_array(a_words, b_words, stage, first, conj=False):
    """Vector form of bfly(): S words in order, as an int64 array."""
    a_i, a_q = split_words(a_words)
    b_i, b_q = split_words(b_words)
    table = np.array(TWIDDLES, dtype=np.int64)
    ks = np.array([twiddle_index(stage, first, n) for n in range(len(a_i))], dtype=np.int64)
    w_i = table[ks, 0]
    w_q = -table[ks, 1] if conj else table[ks, 1]
    t_i = b_i * w_i - b_q * w_q
    t_q = b_i * w_q + b_q * w_i
    upper_i = sat16_array(round_shift_array((a_i << 15) + t_i, 16))
    upper_q = sat16_array(round_shift_array((a_q << 15) + t_q, 16))
    lower_i = sat16_array(round_shift_array((a_i << 15) - t_i, 16))
    lower_q = sat16_array(round_shift_array((a_q << 15) - t_q, 16))
    results = np.empty(2 * len(a_i), dtype=np.int64)
    results[0::2] = join_words(upper_i, upper_q)
    results[1::2] = join_words(lower_i, lower_q)
    return results


def fft_stages(words, conj=False):
    """Constant-geometry transform of 2^m words (m up to 10) as the BFLY and COPY passes run it.

    Returns the natural-order output words, scaled by 1 / 2^m.
    """
    data = np.asarray(words, dtype=np.int64)
    points = len(data)
    stages = points.bit_length() - 1
    if points != 1 << stages or stages > STAGE_MAX + 1:
        raise ValueError("the transform needs 2^m points, m up to 10")
    half = points // 2
    quarter = points // 4
    for stage in range(stages):
        low, high = data[:half], data[half:]
        if quarter:
            data = np.concatenate(
                [
                    bfly_array(low[:quarter], high[:quarter], stage, 0, conj),
                    bfly_array(low[quarter:], high[quarter:], stage, quarter, conj),
                ]
            )
        else:
            data = bfly_array(low, high, stage, 0, conj)
    order = [reverse_bits(q, stages) for q in range(points)]
    output = np.empty(points, dtype=np.int64)
    output[order] = data
    return output
