#!/usr/bin/env python3
# ============================================================================
# mbp_cgen_cases.py  Code generator stimulus and expected chips
# ============================================================================
"""Write the code generator's stimulus with the chips, errors and read data
expected in every cycle."""

import argparse
import array
import functools
import random
import sys

LFSR_BITS = 25
LFSR_MASK = (1 << LFSR_BITS) - 1
COUNTER_MOD = 512
CONTEXTS = 8
CHIPS_AHEAD = 4

# Register offsets of one context
POLY_A, POLY_B, STATE_A, STATE_B = 0x00, 0x04, 0x08, 0x0C
MASK_AI, MASK_BI, MASK_AQ, MASK_BQ = 0x10, 0x14, 0x18, 0x1C
OVSF, JUMP_A, JUMP_B, JUMP_N, CFG = 0x20, 0x24, 0x28, 0x2C, 0x30
REGISTERS = [POLY_A, POLY_B, STATE_A, STATE_B, MASK_AI, MASK_BI, MASK_AQ, MASK_BQ, OVSF, JUMP_A,
             JUMP_B, JUMP_N, CFG]
CFG_GOLD, CFG_OVSF, CFG_ZERO, CFG_FIB_A, CFG_FIB_B = 1, 2, 4, 8, 16

# 3GPP TS 25.213 downlink scrambling code generator
X_POLY = (1 << 17) | (1 << 6)                                    # x^18 + x^7 + 1
Y_POLY = (1 << 17) | (1 << 9) | (1 << 6) | (1 << 4)              # x^18 + x^10 + x^7 + x^5 + 1
GOLD_PERIOD = (1 << 18) - 1
Q_SHIFT = 131072
X_Q_MASK = (1 << 4) | (1 << 6) | (1 << 15)
Y_Q_MASK = sum(1 << b for b in (5, 6, 8, 9, 10, 11, 12, 13, 14, 15))


# ----------------------------------------------------------------------------
# GF(2)[x] arithmetic
# ----------------------------------------------------------------------------


def parity(value):
    return bin(value).count("1") & 1


def poly_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        a <<= 1
        b >>= 1
    return product


def poly_mod(a, p):
    degree = p.bit_length() - 1
    while a.bit_length() - 1 >= degree:
        a ^= p << (a.bit_length() - 1 - degree)
    return a


def poly_pow_x(n, p):
    """x^n mod p by square and multiply."""
    result, base = 1, poly_mod(2, p)
    while n:
        if n & 1:
            result = poly_mod(poly_mul(result, base), p)
        base = poly_mod(poly_mul(base, base), p)
        n >>= 1
    return result


def full_poly(taps):
    """p(x) = 1 + sum of taps[j-1] x^j, as an integer."""
    return (taps << 1) | 1


# ----------------------------------------------------------------------------
# Sequences
# ----------------------------------------------------------------------------


class Recurrence:
    """a(k+d) = sum over j < d of c_j a(k+j), c_j the coefficients of p(x).
    windows[k] holds a(k) to a(k+d-1), a(k+i) in bit i."""

    def __init__(self, taps, window):
        self.degree = taps.bit_length()
        self.coefficients = full_poly(taps) & ((1 << self.degree) - 1)
        self.windows = array.array("L", [window & ((1 << self.degree) - 1)])

    def window(self, start):
        windows, coefficients, top = self.windows, self.coefficients, self.degree - 1
        tail = windows[-1]
        while len(windows) <= start:
            new = (tail & coefficients).bit_count() & 1
            tail = (tail >> 1) | (new << top)
            windows.append(tail)
        return windows[start]


@functools.lru_cache(maxsize=None)
def recurrence(taps, window):
    return Recurrence(taps, window)


@functools.lru_cache(maxsize=None)
def ovsf_chip(spreading, code, t):
    """Chip t of C(spreading, code) from the code tree: C(2n, 2k) = [C(n, k) C(n, k)],
    C(2n, 2k+1) = [C(n, k) -C(n, k)]."""
    if spreading == 1:
        return 1
    half = spreading // 2
    parent = ovsf_chip(half, code >> 1, t % half)
    return -parent if (code & 1) and t >= half else parent


def gold_3gpp_sequences(length):
    x = bytearray(length)
    y = bytearray(length)
    x[0] = 1
    for i in range(18):
        y[i] = 1
    for i in range(length - 18):
        x[i + 18] = x[i + 7] ^ x[i]
        y[i + 18] = y[i + 10] ^ y[i + 7] ^ y[i + 5] ^ y[i]
    return x, y


GOLD_X, GOLD_Y = gold_3gpp_sequences(GOLD_PERIOD + 64)


def gold_3gpp_chip(n, i):
    """(I, Q) bits of chip i of downlink scrambling code n, 1 meaning -1."""
    def z(k):
        return GOLD_X[(k + n) % GOLD_PERIOD] ^ GOLD_Y[k % GOLD_PERIOD]
    return z(i), z((i + Q_SHIFT) % GOLD_PERIOD)


# ----------------------------------------------------------------------------
# Reference context
# ----------------------------------------------------------------------------


# Expected values come from the textbook definitions rather than from shift
# logic: a Galois state n chips on is s x^n mod p(x), and a Fibonacci state is
# a window of the sequence its recurrence generates.
class Lfsr:
    """A state held as a written value and the chips advanced since."""

    def __init__(self):
        self.taps = 0
        self.fib = False
        self.base = 0
        self.offset = 0
        self.cache = (0, 0)

    def low(self):
        return (1 << self.taps.bit_length()) - 1

    def value(self, ahead=0):
        target = self.offset + ahead
        if self.taps == 0 or target == 0:
            return self.base
        start = self.base & self.low()
        if self.fib:
            return recurrence(self.taps, start).window(target)
        p = full_poly(self.taps)
        known_offset, known = self.cache
        if known_offset == 0 or known_offset > target:
            known_offset, known = 0, start
        result = poly_mod(poly_mul(known, poly_pow_x(target - known_offset, p)), p)
        if ahead == 0:
            self.cache = (target, result)
        return result

    def load(self, value):
        self.base, self.offset, self.cache = value, 0, (0, 0)

    def fold(self):
        self.load(self.value())

    def advance(self, chips):
        if self.taps != 0:
            self.offset += chips

    def jump(self, j):
        if self.taps == 0:
            return
        start = self.value() & self.low()
        j &= self.low()
        if self.fib:
            # J(x) applied to the sequence: the sum of the windows n places on
            # for the set bits n of J
            sequence = recurrence(self.taps, start)
            landed = 0
            for n in range(self.taps.bit_length()):
                if (j >> n) & 1:
                    landed ^= sequence.window(n)
        else:
            landed = poly_mod(poly_mul(start, j), full_poly(self.taps))
        self.load(landed)


class Context:
    def __init__(self):
        self.a = Lfsr()
        self.b = Lfsr()
        self.masks = {MASK_AI: 0, MASK_BI: 0, MASK_AQ: 0, MASK_BQ: 0}
        self.code = 0
        self.log_sf = 0
        self.counter = 0
        self.cfg = 0
        # As written, for reads and for jumps
        self.written = {reg: 0 for reg in REGISTERS}

    def chip(self, ahead):
        a, b = self.a.value(ahead), self.b.value(ahead)
        low_a, low_b = self.a.low(), self.b.low()
        neg_i = neg_q = 0
        if self.cfg & CFG_GOLD:
            neg_i = parity(a & self.masks[MASK_AI] & low_a) ^ parity(b & self.masks[MASK_BI] & low_b)
            neg_q = parity(a & self.masks[MASK_AQ] & low_a) ^ parity(b & self.masks[MASK_BQ] & low_b)
        ovsf = 1
        if self.cfg & CFG_OVSF:
            spreading = 1 << self.log_sf
            ovsf = ovsf_chip(spreading, self.code % spreading, (self.counter + ahead) % COUNTER_MOD % spreading)
        chip_i = (-1 if neg_i else 1) * ovsf
        chip_q = (-1 if neg_q else 1) * ovsf
        rotation = {(1, 1): 0, (-1, 1): 1, (-1, -1): 2, (1, -1): 3}[(chip_i, chip_q)]
        zero = 1 if self.cfg & CFG_ZERO else 0
        return (zero << 2) | rotation

    def consume(self, chips):
        self.a.advance(chips)
        self.b.advance(chips)
        self.counter = (self.counter + chips) % COUNTER_MOD

    def apply(self, reg, data, jump_a, jump_b):
        if reg in (POLY_A, POLY_B, CFG):
            self.a.fold()
            self.b.fold()
        if reg == POLY_A:
            self.a.taps = data & LFSR_MASK
        elif reg == POLY_B:
            self.b.taps = data & LFSR_MASK
        elif reg == STATE_A:
            self.a.load(data & LFSR_MASK)
        elif reg == STATE_B:
            self.b.load(data & LFSR_MASK)
        elif reg in self.masks:
            self.masks[reg] = data & LFSR_MASK
        elif reg == OVSF:
            self.code = data & 0x1FF
            self.log_sf = (data >> 16) & 0xF
            self.counter = (data >> 20) & 0x1FF
        elif reg == CFG:
            self.cfg = data & 0x1F
            self.a.fib = bool(self.cfg & CFG_FIB_A)
            self.b.fib = bool(self.cfg & CFG_FIB_B)
        elif reg == JUMP_N:
            self.a.jump(jump_a)
            self.b.jump(jump_b)
            self.counter = (self.counter + data) % COUNTER_MOD

    def read(self, reg):
        if reg == STATE_A:
            return self.a.value()
        if reg == STATE_B:
            return self.b.value()
        if reg == OVSF:
            return (self.written[OVSF] & 0xF01FF) | (self.counter << 20)
        if reg == JUMP_N:
            return 0
        masks = {POLY_A: LFSR_MASK, POLY_B: LFSR_MASK, CFG: 0x1F, JUMP_A: LFSR_MASK, JUMP_B: LFSR_MASK}
        return self.written[reg] & masks.get(reg, LFSR_MASK)


# ----------------------------------------------------------------------------
# Cycle model and file writer
# ----------------------------------------------------------------------------


class Bench:
    """Collects one line per cycle. A write in cycle m takes effect for the
    chips of cycle m+3, and the consumption of m+1 and m+2 advances the old
    state."""

    EFFECT_DELAY = 3

    def __init__(self):
        self.contexts = [Context() for _ in range(CONTEXTS)]
        self.pending = []
        self.lines = []
        self.cycle = 0
        self.anchors = []

    def step(self, count=0, op="N", ctx=0, reg=0, data=0, garbage=0, offset=None):
        """One cycle: apply writes that take effect now, record the chips,
        then the bus operation and the consumption."""
        for item in [p for p in self.pending if p[0] == self.cycle]:
            _, c, r, d, ja, jb = item
            self.contexts[c].apply(r, d, ja, jb)
        self.pending = [p for p in self.pending if p[0] != self.cycle]

        chips = 0
        for c, context in enumerate(self.contexts):
            for k in range(CHIPS_AHEAD):
                chips |= context.chip(k) << (3 * (CHIPS_AHEAD * c + k))
        for anchor in self.anchors:
            anchor(self)

        expect = 0
        if op == "W":
            context = self.contexts[ctx]
            self.pending.append((self.cycle + self.EFFECT_DELAY, ctx, reg, data, context.written[JUMP_A],
                                 context.written[JUMP_B]))
            context.written[reg] = data
        elif op == "R":
            expect = self.contexts[ctx].read(reg)
        elif op == "Z":
            self.contexts = [Context() for _ in range(CONTEXTS)]
            self.pending = []

        advance = 1 if count > 0 else 0
        shown_count = count if count > 0 else garbage
        if op != "Z":
            for context in self.contexts:
                context.consume(count)
        value = expect if op == "R" else data
        if offset is None:
            offset = 64 * ctx + reg
        self.lines.append(f"{advance} {shown_count} {op} {offset:03x} {value & 0xFFFFFFFF:08x} {chips:024x}")
        self.cycle += 1

    def idle(self, cycles, count=0):
        for _ in range(cycles):
            self.step(count)

    def write(self, ctx, reg, data, count=0):
        self.step(count, "W", ctx, reg, data)

    def read(self, ctx, reg, count=0):
        self.step(count, "R", ctx, reg)

    def save(self, path):
        with open(path, "w", encoding="ascii") as out:
            out.write("\n".join(self.lines) + "\n")


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------


def set_context(bench, ctx, rng, settings, count_range=(0, 0)):
    """Write settings (register, value) pairs, consuming a random count each cycle."""
    for reg, value in settings:
        bench.write(ctx, reg, value, rng.randint(*count_range))


def scenario_gold3gpp(bench, rng):
    """Downlink scrambling codes, loaded by state write and by jump, checked
    against the sequence definition while 0 to 4 chips go per cycle."""
    codes = {0: 0, 1: 1, 2: 16 * 37, 3: 8191, 4: 262142 - 5, 5: 77, 6: 1 << 17, 7: 12345}
    load_by_jump = {3, 4, 6, 7}
    for ctx, n in codes.items():
        x_window = sum(GOLD_X[(n + i) % GOLD_PERIOD] << i for i in range(18))
        settings = [(POLY_A, X_POLY), (POLY_B, Y_POLY), (MASK_AI, 1), (MASK_BI, 1), (MASK_AQ, X_Q_MASK),
                    (MASK_BQ, Y_Q_MASK), (CFG, CFG_GOLD | CFG_FIB_A | CFG_FIB_B)]
        if ctx in load_by_jump:
            settings += [(STATE_A, 1), (STATE_B, (1 << 18) - 1), (JUMP_A, poly_pow_x(n, full_poly(X_POLY))),
                         (JUMP_B, 1), (JUMP_N, 0)]
        else:
            settings += [(STATE_A, x_window), (STATE_B, (1 << 18) - 1)]
        if ctx == 5:
            settings += [(OVSF, (7 << 16) | 5), (CFG, CFG_GOLD | CFG_OVSF | CFG_FIB_A | CFG_FIB_B)]
        set_context(bench, ctx, rng, settings)
    bench.idle(4)

    # Every chip must match the code's definition from here on
    start = {ctx: 0 for ctx in codes}

    def anchor(b):
        for ctx, n in codes.items():
            context = b.contexts[ctx]
            for k in range(CHIPS_AHEAD):
                index = context.a.offset + k - start[ctx]
                i_bit, q_bit = gold_3gpp_chip(n, index)
                neg_ovsf = 0
                if context.cfg & CFG_OVSF:
                    neg_ovsf = 1 if ovsf_chip(1 << context.log_sf, context.code, (context.counter + k) % 512 % (1 << context.log_sf)) < 0 else 0
                expected = {(0, 0): 0, (1, 0): 1, (1, 1): 2, (0, 1): 3}[(i_bit ^ neg_ovsf, q_bit ^ neg_ovsf)]
                if context.chip(k) != expected:
                    sys.exit(f"reference disagrees with the 3GPP definition: code {n} chip {index}")

    for ctx in codes:
        start[ctx] = bench.contexts[ctx].a.offset
    bench.anchors.append(anchor)
    for _ in range(1500):
        bench.step(rng.randint(0, 4), garbage=rng.randint(0, 7))
    bench.anchors.clear()

    # Long jumps within the code period, then more chips
    for ctx in (0, 2, 5):
        n = rng.randint(1 << 16, 1 << 20)
        bench.write(ctx, JUMP_A, poly_pow_x(n, full_poly(X_POLY)), rng.randint(0, 4))
        bench.write(ctx, JUMP_B, poly_pow_x(n, full_poly(Y_POLY)), rng.randint(0, 4))
        bench.write(ctx, JUMP_N, n, rng.randint(0, 4))
        check_long_jump(bench, ctx, n)
    for _ in range(300):
        bench.step(rng.randint(0, 4))


def check_long_jump(bench, ctx, n):
    """Confirm by brute force that x^N mod p lands N chips ahead."""
    context = bench.contexts[ctx]
    for lfsr in (context.a, context.b):
        if lfsr.taps == 0:
            continue
        probe = Lfsr()
        probe.taps, probe.fib, probe.base, probe.offset = lfsr.taps, lfsr.fib, lfsr.value(), 0
        direct = probe.value(n)
        probe.jump(poly_pow_x(n, full_poly(lfsr.taps)))
        if probe.value() != direct:
            sys.exit(f"jump of {n} does not land on the advanced state")


def scenario_galois(bench, rng):
    """Galois pairs: the degree-5 preferred pair x^5+x^2+1, x^5+x^4+x^3+x^2+1,
    and degree 25 with long jumps."""
    pair_a = (1 << 4) | (1 << 1)
    pair_b = (1 << 4) | (1 << 3) | (1 << 2) | (1 << 1)
    check_preferred_pair(pair_a, pair_b)
    wide = (1 << 24) | (1 << 2)                                  # x^25 + x^3 + 1
    for ctx in range(CONTEXTS):
        if ctx < 4:
            settings = [(POLY_A, pair_a), (POLY_B, pair_b), (STATE_A, 1 + ctx), (STATE_B, 1),
                        (MASK_AI, 1 << 4), (MASK_BI, 1 << 4), (MASK_AQ, rng.randint(1, 31)),
                        (MASK_BQ, rng.randint(1, 31)), (CFG, CFG_GOLD)]
        else:
            settings = [(POLY_A, wide), (POLY_B, rng.randint(1 << 20, LFSR_MASK)),
                        (STATE_A, rng.randint(1, LFSR_MASK)), (STATE_B, rng.randint(1, LFSR_MASK)),
                        (MASK_AI, rng.randint(0, LFSR_MASK)), (MASK_BI, rng.randint(0, LFSR_MASK)),
                        (MASK_AQ, rng.randint(0, LFSR_MASK)), (MASK_BQ, rng.randint(0, LFSR_MASK)),
                        (CFG, CFG_GOLD | (CFG_FIB_B if ctx == 7 else 0))]
        set_context(bench, ctx, rng, settings, (0, 4))
    for _ in range(400):
        bench.step(rng.randint(0, 4), garbage=rng.randint(0, 7))
    for _ in range(6):
        ctx = rng.randint(0, CONTEXTS - 1)
        n = rng.randint(1, 1 << 20)
        context = bench.contexts[ctx]
        bench.write(ctx, JUMP_A, poly_pow_x(n, full_poly(context.a.taps)), rng.randint(0, 4))
        bench.write(ctx, JUMP_B, poly_pow_x(n, full_poly(context.b.taps)), rng.randint(0, 4))
        bench.write(ctx, JUMP_N, n, rng.randint(0, 4))
        check_long_jump(bench, ctx, n)
        for _ in range(rng.randint(0, 30)):
            bench.step(rng.randint(0, 4))
    for reg in (STATE_A, STATE_B, POLY_A, MASK_BQ, CFG):
        for ctx in range(CONTEXTS):
            bench.read(ctx, reg, rng.randint(0, 4))
    bench.idle(200, 1)


def check_preferred_pair(taps_a, taps_b):
    """The two m-sequences must have the three-valued cross-correlation of a Gold pair."""
    length = 31
    seq_a = [recurrence(taps_a, 1).window(i) & 1 for i in range(length)]
    seq_b = [recurrence(taps_b, 1).window(i) & 1 for i in range(length)]
    values = set()
    for shift in range(length):
        total = sum(1 - 2 * (seq_a[i] ^ seq_b[(i + shift) % length]) for i in range(length))
        values.add(total)
    if not values <= {-1, -9, 7}:
        sys.exit(f"degree-5 pair is not preferred: {sorted(values)}")


def scenario_ovsf(bench, rng):
    """OVSF rows for SF 4 to 512 and several code numbers, Gold off."""
    for ctx in range(CONTEXTS):
        log_sf = 2 + ctx
        code = rng.randint(0, (1 << log_sf) - 1)
        bench.write(ctx, OVSF, (log_sf << 16) | code | (rng.randint(0, 511) << 20))
        bench.write(ctx, CFG, CFG_OVSF)
    bench.idle(4)
    for _ in range(1200):
        bench.step(rng.randint(0, 4), garbage=rng.randint(0, 7))
        if rng.random() < 0.05:
            ctx = rng.randint(0, CONTEXTS - 1)
            log_sf = rng.randint(2, 9)
            bench.write(ctx, OVSF, (log_sf << 16) | rng.randint(0, (1 << log_sf) - 1) | (rng.randint(0, 511) << 20),
                        rng.randint(0, 4))
        if rng.random() < 0.05:
            bench.read(rng.randint(0, CONTEXTS - 1), OVSF, rng.randint(0, 4))
        if rng.random() < 0.02:
            ctx = rng.randint(0, CONTEXTS - 1)
            bench.write(ctx, CFG, rng.choice([CFG_OVSF, CFG_OVSF | CFG_ZERO, 0, CFG_OVSF | CFG_GOLD]),
                        rng.randint(0, 4))
        if rng.random() < 0.02:
            bench.write(rng.randint(0, CONTEXTS - 1), JUMP_N, rng.randint(0, 0xFFFFFFFF), rng.randint(0, 4))


def legal(reg, value, rng):
    """Keep log2 SF inside the specified 2 to 9."""
    if reg == OVSF:
        return (value & ~0xF0000) | (rng.randint(2, 9) << 16)
    return value


def random_settings(rng, ctx):
    degree_a = rng.randint(1, LFSR_BITS)
    degree_b = rng.randint(1, LFSR_BITS)
    return [(POLY_A, (1 << (degree_a - 1)) | rng.randint(0, (1 << (degree_a - 1)) - 1)),
            (POLY_B, (1 << (degree_b - 1)) | rng.randint(0, (1 << (degree_b - 1)) - 1)),
            (STATE_A, rng.randint(0, 0xFFFFFFFF)), (STATE_B, rng.randint(0, 0xFFFFFFFF)),
            (MASK_AI, rng.randint(0, 0xFFFFFFFF)), (MASK_BI, rng.randint(0, 0xFFFFFFFF)),
            (MASK_AQ, rng.randint(0, 0xFFFFFFFF)), (MASK_BQ, rng.randint(0, 0xFFFFFFFF)),
            (OVSF, legal(OVSF, rng.randint(0, 0xFFFFFFFF), rng)),
            (CFG, rng.randint(0, 31) & ~CFG_ZERO)]


def scenario_jump(bench, rng):
    """Jumps in both forms, N up to 2^20, back to back and between steps."""
    for ctx in range(CONTEXTS):
        settings = random_settings(rng, ctx)
        set_context(bench, ctx, rng, settings, (0, 4))
    bench.idle(3)
    for round_index in range(60):
        ctx = rng.randint(0, CONTEXTS - 1)
        context = bench.contexts[ctx]
        n = rng.choice([rng.randint(0, 16), rng.randint(1, 1 << 20), 1 << 20, rng.randint(1, 4096)])
        bench.write(ctx, JUMP_A, poly_pow_x(n, full_poly(context.written[POLY_A] & LFSR_MASK)),
                    rng.randint(0, 4))
        bench.write(ctx, JUMP_B, poly_pow_x(n, full_poly(context.written[POLY_B] & LFSR_MASK)),
                    rng.randint(0, 4))
        bench.write(ctx, JUMP_N, n, rng.randint(0, 4))
        if round_index % 10 == 0:
            check_long_jump(bench, ctx, n)
        # Jumps of other contexts in the next cycles
        for _ in range(rng.randint(0, 3)):
            other = rng.randint(0, CONTEXTS - 1)
            bench.write(other, JUMP_N, rng.randint(0, 600), rng.randint(0, 4))
        # Arbitrary jump polynomials
        if rng.random() < 0.3:
            other = rng.randint(0, CONTEXTS - 1)
            bench.write(other, JUMP_A, rng.randint(0, 0xFFFFFFFF), rng.randint(0, 4))
            bench.write(other, JUMP_B, rng.randint(0, 0xFFFFFFFF), rng.randint(0, 4))
            bench.write(other, JUMP_N, rng.randint(0, 0xFFFFFFFF), rng.randint(0, 4))
        for _ in range(rng.randint(0, 6)):
            bench.step(rng.randint(0, 4), garbage=rng.randint(0, 7))
        if rng.random() < 0.3:
            bench.read(ctx, rng.choice([STATE_A, STATE_B, OVSF, JUMP_A, JUMP_N]), rng.randint(0, 4))
    # A jump right after the writes it depends on: polynomial, form and
    # state written one and two cycles before it, then a state write right
    # after it
    for _ in range(40):
        ctx = rng.randint(0, CONTEXTS - 1)
        taps = rng.choice([X_POLY, Y_POLY, (1 << 24) | (1 << 2), rng.randint(1, LFSR_MASK)])
        n = rng.randint(0, 1 << 20)
        taps_b = rng.choice([Y_POLY, rng.randint(1, LFSR_MASK)])
        racing = [(POLY_A, taps), (JUMP_A, poly_pow_x(n, full_poly(taps))),
                  (POLY_B, taps_b), (JUMP_B, poly_pow_x(n, full_poly(taps_b))),
                  (CFG, rng.randint(0, 31)), (STATE_A, rng.randint(0, LFSR_MASK))]
        rng.shuffle(racing)
        for reg, value in racing[:rng.randint(1, 6)]:
            bench.write(ctx, reg, value, rng.randint(0, 4))
        bench.write(ctx, JUMP_N, n, rng.randint(0, 4))
        if rng.random() < 0.5:
            reg = rng.choice([STATE_A, STATE_B, OVSF, POLY_B])
            bench.write(ctx, reg, legal(reg, rng.randint(0, 0xFFFFFFFF), rng), rng.randint(0, 4))
        for _ in range(rng.randint(0, 4)):
            bench.step(rng.randint(0, 4))
    bench.idle(20, 2)


def scenario_timing(bench, rng):
    """Every register written with consumption in the cycles around it, read
    back in the cycles after it, and jumps right after polynomial writes."""
    for ctx in range(CONTEXTS):
        set_context(bench, ctx, rng, random_settings(rng, ctx), (0, 4))
    for _ in range(400):
        ctx = rng.randint(0, CONTEXTS - 1)
        reg = rng.choice(REGISTERS)
        value = legal(reg, rng.randint(0, 0xFFFFFFFF), rng)
        if reg == POLY_A or reg == POLY_B:
            value = rng.choice([0, value, value & 0xFF, 1 << rng.randint(0, 24)])
        bench.write(ctx, reg, value, rng.randint(0, 4))
        for _ in range(rng.randint(0, 3)):
            if rng.random() < 0.5:
                bench.read(ctx, rng.choice(REGISTERS), rng.randint(0, 4))
            else:
                bench.step(rng.randint(0, 4), garbage=rng.randint(0, 7))
    for ctx in range(CONTEXTS):
        for reg in REGISTERS:
            bench.read(ctx, reg, rng.randint(0, 4))


def scenario_random(bench, rng):
    """Random writes, reads, errors, jumps and core resets with random consumption."""
    for ctx in range(CONTEXTS):
        set_context(bench, ctx, rng, random_settings(rng, ctx), (0, 4))
    for _ in range(3000):
        choice = rng.random()
        count = rng.randint(0, 4)
        if choice < 0.15:
            reg = rng.choice(REGISTERS)
            bench.write(rng.randint(0, CONTEXTS - 1), reg, legal(reg, rng.randint(0, 0xFFFFFFFF), rng), count)
        elif choice < 0.25:
            bench.read(rng.randint(0, CONTEXTS - 1), rng.choice(REGISTERS), count)
        elif choice < 0.27:
            bad = rng.choice([0x34, 0x38, 0x3C, 0x200 + rng.randint(0, 0x7F) * 4, 0xFFC, 0x02, 0x11])
            bench.step(count, rng.choice(["E", "F"]), data=rng.randint(0, 0xFFFFFFFF), offset=bad)
        elif choice < 0.272:
            bench.step(0, "Z")
            for ctx in range(CONTEXTS):
                set_context(bench, ctx, rng, random_settings(rng, ctx), (0, 4))
        else:
            bench.step(count, garbage=rng.randint(0, 7))


SCENARIOS = {
    "gold3gpp": scenario_gold3gpp,
    "galois": scenario_galois,
    "ovsf": scenario_ovsf,
    "jump": scenario_jump,
    "timing": scenario_timing,
    "random": scenario_random,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed * 7919 + sorted(SCENARIOS).index(args.scenario))
    bench = Bench()
    bench.idle(2)
    SCENARIOS[args.scenario](bench, rng)
    bench.idle(4)
    bench.save(args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
