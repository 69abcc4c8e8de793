#!/usr/bin/env python3
# ============================================================================
# mbp_cmac_cases.py  MAC datapath cases and their expected results
# ============================================================================

import argparse
import math
import os
import random

import numpy as np
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
from mbp_model import cmac  # noqa: E402

FULL = 0x8000_8000
MAX_WORD = 0x7FFF_7FFF
EDGE_WORDS = [0, FULL, MAX_WORD, 0x8000_7FFF, 0x7FFF_8000, 0x0001_FFFF, 0xFFFF_0001, 0x4000_C000]

# MAC operation numbers of the radix-4 butterfly and the soft-bit demapper
OP_BFLY4 = 6
OP_DEMAP = 8


# ============================================================================
# Radix-4 butterflies, written from the specification's arithmetic with
# Python integers, apart from the reference model
# ============================================================================


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def split(word):
    return signed16(word >> 16), signed16(word)


def join(re, im):
    return ((re & 0xFFFF) << 16) | (im & 0xFFFF)


def quantize(x):
    return max(-32768, min(32767, math.floor(32768 * x + 0.5)))


def quad_twiddle(k, conj):
    angle = 2 * math.pi * k / 1024
    re, im = quantize(math.cos(angle)), quantize(-math.sin(angle))
    return (re, -im) if conj else (re, im)


def quad_index(stage, base, n):
    low = (base + n) % (1 << stage)
    reversed_low = int(format(low, "0%db" % stage)[::-1], 2) if stage else 0
    return reversed_low << (8 - stage)


def times(x, w):
    return x[0] * w[0] - x[1] * w[1], x[0] * w[1] + x[1] * w[0]


def quarter(value):
    # sat16(rnd(value / 2^17)), ties to even
    low = value & 0x1FFFF
    result = value >> 17
    if low > 0x10000 or (low == 0x10000 and result & 1):
        result += 1
    return max(-32768, min(32767, result))


def bfly4(a_words, b_words, stage, base, conj):
    """S words of one BFLY4 over 2L elements of A and B, in store order."""
    results = []
    for n in range(len(a_words) // 2):
        j, r = divmod(n, 2)
        x0, x1 = split(a_words[4 * j + r]), split(a_words[4 * j + 2 + r])
        x2, x3 = split(b_words[4 * j + r]), split(b_words[4 * j + 2 + r])
        k = quad_index(stage, base, n)
        t1 = times(x1, quad_twiddle(k, conj))
        t2 = times(x2, quad_twiddle(2 * k, conj))
        t3 = times(x3, quad_twiddle(3 * k, conj))
        a = (x0[0] << 15, x0[1] << 15)
        u0 = (a[0] + t2[0], a[1] + t2[1])
        u1 = (a[0] - t2[0], a[1] - t2[1])
        v0 = (t1[0] + t3[0], t1[1] + t3[1])
        v1 = (t1[0] - t3[0], t1[1] - t3[1])
        # -i v1, or +i v1 with CONJ, where i (I, Q) = (-Q, I)
        rot = (-v1[1], v1[0]) if conj else (v1[1], -v1[0])
        outputs = [
            (u0[0] + v0[0], u0[1] + v0[1]),
            (u0[0] - v0[0], u0[1] - v0[1]),
            (u1[0] + rot[0], u1[1] + rot[1]),
            (u1[0] - rot[0], u1[1] - rot[1]),
        ]
        results.append([join(quarter(re), quarter(im)) for re, im in outputs])
    return results


def quad_stage_streams(data, n0, butterflies):
    """A and B elements of one BFLY4 operation of a stage, as paired streams
    of J = N/4 read them from the two halves of the stage input."""
    half = len(data) // 2
    jump = len(data) // 4
    a_words, b_words = [], []
    for j in range(butterflies // 2):
        for offset in (0, jump):
            for r in range(2):
                a_words.append(data[n0 + offset + 2 * j + r])
                b_words.append(data[half + n0 + offset + 2 * j + r])
    return a_words, b_words


def transform_sqnr(inputs, outputs, conj):
    """SQNR in dB of a bit-reversed 1/N-scaled transform against numpy."""
    points = len(inputs)
    bits = points.bit_length() - 1
    x = np.array([complex(*split(w)) for w in inputs])
    y = np.array([complex(*split(w)) for w in outputs])
    order = [int(format(q, "0%db" % bits)[::-1], 2) for q in range(points)]
    ideal = np.fft.ifft(x)[order] if conj else np.fft.fft(x)[order] / points
    noise = np.sum(np.abs(y - ideal) ** 2)
    return 10 * np.log10(np.sum(np.abs(ideal) ** 2) / noise)


# ============================================================================
# Soft-bit demapper, from the max-log definition with the constellations of
# 3GPP TS 38.211 section 5.1, apart from the reference model
# ============================================================================

BPSK, QPSK, QAM16, QAM64 = range(4)
DEMAP_BITS = {BPSK: 1, QPSK: 2, QAM16: 4, QAM64: 6}
DEMAP_WCONST = 4


def demap_points(constellation):
    """Points as (I, Q) in units of the amplitude, with their bits."""
    points = []
    bits = DEMAP_BITS[constellation]
    for value in range(1 << bits):
        b = [(value >> j) & 1 for j in range(bits)]
        if constellation == BPSK:
            level = (1 - 2 * b[0], 1 - 2 * b[0])
        elif constellation == QPSK:
            level = (1 - 2 * b[0], 1 - 2 * b[1])
        elif constellation == QAM16:
            level = ((1 - 2 * b[0]) * (2 - (1 - 2 * b[2])), (1 - 2 * b[1]) * (2 - (1 - 2 * b[3])))
        else:
            level = ((1 - 2 * b[0]) * (4 - (1 - 2 * b[2]) * (2 - (1 - 2 * b[4]))),
                     (1 - 2 * b[1]) * (4 - (1 - 2 * b[3]) * (2 - (1 - 2 * b[5]))))
        points.append((level, b))
    return points


def convergent(value, shift):
    """rnd(value / 2^shift), ties to even."""
    if shift == 0:
        return value
    result = value >> shift
    rest = value - (result << shift)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and result & 1):
        result += 1
    return result


def demap_llrs(word, weight, amp, shift, constellation):
    i, q = split(word)
    weight = max(weight, 0)
    llrs = []
    for j in range(DEMAP_BITS[constellation]):
        nearest = [None, None]
        for (p_i, p_q), b in demap_points(constellation):
            distance = (i - p_i * amp) ** 2 + (q - p_q * amp) ** 2
            if nearest[b[j]] is None or distance < nearest[b[j]]:
                nearest[b[j]] = distance
        numerator = weight * (nearest[1] - nearest[0])
        if numerator % (4 * amp):
            raise SystemExit("cases: D1 - D0 not a multiple of 4a")
        value = numerator // (4 * amp)
        llrs.append(max(-127, min(127, convergent(value, shift))))
    return llrs


def demap_stores(a_words, b_words, amp, shift, weight, operand, per_step):
    """S steps of one DEMAP as (open, words), the words that each step completes."""
    constellation = operand & 3
    bits = DEMAP_BITS[constellation]
    stream = []
    for n, word in enumerate(a_words):
        w = weight if operand & DEMAP_WCONST else b_words[n] >> 16
        stream.extend(demap_llrs(word, signed16(w), amp, shift, constellation))
    stream.extend([0] * (-len(stream) % 4))
    words = [sum((stream[4 * m + k] & 0xFF) << (8 * k) for k in range(4)) for m in range(len(stream) // 4)]
    stores = []
    length = len(a_words)
    for start in range(0, length, per_step):
        end = min(start + per_step, length)
        first, last = bits * start // 4, (bits * end // 4 if end < length else len(words))
        if last > first:
            stores.append((not stores, words[first:last]))
    return stores


# ============================================================================
# Case builder and model run
# ============================================================================


class Cases:
    def __init__(self):
        self.lines = []
        self.expected = []
        self.acc = cmac.Accumulators()
        self.fifo = cmac.ResultFifo()
        self.drops = 0

    def op(self, kind, a, b=None, conj=False, clear=False, shift=0, stage=0, base=0,
           log_e=2, interval=1, period=0, post_shift=0, gap=12):
        length = len(a)
        b = b if b is not None else [0] * length
        operand = (stage | (base << 16)) if kind in (cmac.OP_BFLY, OP_BFLY4) else shift
        self.lines.append("op %d %d %d %x %d %d %d %d %d %d" % (
            kind, int(conj), int(clear), operand, log_e, interval, period, post_shift, length, gap))
        self.lines.extend("%08x %08x" % (a[n], b[n]) for n in range(length))
        per_step = 1 << log_e

        if kind == OP_BFLY4:
            for number, group in enumerate(bfly4(a, b, stage, base, conj)):
                self.expected.append("store %d 4 %s" % (int(number == 0), " ".join("%08x" % w for w in group)))
        elif kind in (cmac.OP_CMAC, cmac.OP_MAG2):
            if clear:
                self.acc.clear()
            dumps = cmac.accumulate(self.acc, kind, a, b, conj, shift, per_step, period, post_shift)
            for number, word in enumerate(dumps):
                self.expected.append("store %d 1 %08x" % (int(number == 0), word))
        elif kind == cmac.OP_SEARCH:
            maximum, index = cmac.search(a)
            if not self.fifo.push(maximum, index):
                self.drops += 1
        else:
            if kind == cmac.OP_CMUL:
                words = [cmac.cmul(a[n], b[n], conj) for n in range(length)]
            elif kind == cmac.OP_COPY:
                words = [cmac.copy(word) for word in a]
            else:
                words = cmac.bfly(a, b, stage, base, conj)
            group = 2 * per_step if kind == cmac.OP_BFLY else per_step
            for start in range(0, len(words), group):
                chunk = words[start:start + group]
                self.expected.append("store %d %d %s" % (
                    int(start == 0), len(chunk), " ".join("%08x" % w for w in chunk)))

    def demap(self, a, b, operand, amp, shift, weight, log_e=2, interval=1, gap=12):
        length = len(a)
        self.lines.append("demap %d %d %04x" % (amp, shift, weight & 0xFFFF))
        self.lines.append("op %d 0 0 %x %d %d 0 0 %d %d" % (OP_DEMAP, operand, log_e, interval, length, gap))
        self.lines.extend("%08x %08x" % (a[n], b[n]) for n in range(length))
        for opened, group in demap_stores(a, b, amp, shift, weight, operand, 1 << log_e):
            self.expected.append("store %d %d %s" % (int(opened), len(group), " ".join("%08x" % w for w in group)))

    def read_fifo(self, reads):
        self.lines.append("fifo %d" % reads)
        for _ in range(reads):
            maximum, index = self.fifo.pop()
            self.expected.append("fifo %08x %03x" % (maximum, index))

    def status(self):
        self.lines.append("status")
        self.expected.append("status %d %d drops %d" % (self.fifo.level(), int(self.fifo.overflow), self.drops))
        self.fifo.overflow = False
        self.drops = 0

    def overflow(self):
        self.lines.append("ovf")
        self.expected.append("ovf %x" % self.acc.overflow)
        self.acc.overflow = 0


def words(rng, count, edge=0.1, scale=0xFFFF):
    result = []
    for _ in range(count):
        if rng.random() < edge:
            result.append(rng.choice(EDGE_WORDS))
        else:
            re = rng.randint(-scale // 2 - 1, scale // 2) & 0xFFFF
            im = rng.randint(-scale // 2 - 1, scale // 2) & 0xFFFF
            result.append((re << 16) | im)
    return result


# ============================================================================
# Directed cases
# ============================================================================


def directed(cases, rng):
    # Element operations at every rate
    for log_e, interval in ((2, 1), (1, 1), (0, 1), (0, 2), (0, 16)):
        cases.op(cmac.OP_CMUL, words(rng, 11), words(rng, 11), log_e=log_e, interval=interval)
        cases.op(cmac.OP_CMUL, words(rng, 9), words(rng, 9), conj=True, log_e=log_e, interval=interval)
        cases.op(cmac.OP_COPY, words(rng, 7), log_e=log_e, interval=interval)

    # Products of full-scale parts and rounding ties
    cases.op(cmac.OP_CMUL, EDGE_WORDS * 2, EDGE_WORDS[::-1] * 2)
    cases.op(cmac.OP_CMUL, EDGE_WORDS * 2, EDGE_WORDS[::-1] * 2, conj=True)
    ties = [0x0001_0001, 0x0003_0003, 0xFFFF_FFFF, 0x4000_4000]
    cases.op(cmac.OP_CMUL, ties * 3, [0x4000_0000, 0xC000_0000, 0x0000_4000] * 4)

    # Accumulation with dumps, product shifts and POST shifts
    for shift in range(5):
        cases.op(cmac.OP_CMAC, words(rng, 32), words(rng, 32), clear=True, shift=shift, period=8,
                 post_shift=rng.randint(0, 31))
    cases.op(cmac.OP_CMAC, words(rng, 16), words(rng, 16), conj=True, clear=True, period=4, post_shift=16)
    cases.op(cmac.OP_MAG2, words(rng, 24), clear=True, shift=2, period=12, post_shift=20, log_e=2)
    cases.op(cmac.OP_MAG2, words(rng, 6), clear=True, period=3, post_shift=1, log_e=0, interval=2)

    # No dumps: accumulation carries over into the next operation
    cases.op(cmac.OP_CMAC, words(rng, 10), words(rng, 10), clear=True)
    cases.op(cmac.OP_MAG2, words(rng, 6), shift=4)
    cases.op(cmac.OP_CMAC, words(rng, 8), words(rng, 8), period=8, post_shift=12)
    cases.op(cmac.OP_CMAC, [FULL] * 8, [FULL] * 8, clear=True, period=4, post_shift=0)

    # Saturation of the 40-bit accumulators, then an exact pass with shift 2
    cases.op(cmac.OP_CMAC, [FULL] * 2100, [0x8000_7FFF] * 2100, clear=True)
    cases.overflow()
    cases.op(cmac.OP_CMAC, [FULL] * 8, [FULL] * 8, period=8, post_shift=31)
    cases.op(cmac.OP_CMAC, [0xC000_C000] * 2048, [0xC000_C000] * 2048, clear=True, shift=2)
    cases.overflow()
    cases.op(cmac.OP_MAG2, [FULL] * 4, period=4, post_shift=24)

    # Searches with ties, zeros and every rate
    cases.op(cmac.OP_SEARCH, [0] * 9)
    cases.op(cmac.OP_SEARCH, [0x0003_0004, 0x0004_0003, 0x0005_0000, 0x0000_0005, 0x0003_0004])
    cases.op(cmac.OP_SEARCH, words(rng, 37), log_e=1)
    cases.op(cmac.OP_SEARCH, [0x1000_0000] * 3 + [FULL] + [0x8000_0000] * 5, log_e=0, interval=4)
    cases.op(cmac.OP_SEARCH, words(rng, 4096, edge=0.0, scale=0x3FFF))
    cases.read_fifo(6)
    cases.status()

    # Ten back-to-back searches into eight entries
    for _ in range(10):
        cases.op(cmac.OP_SEARCH, words(rng, rng.randint(2, 12)), gap=rng.randint(1, 3))
    cases.status()
    cases.read_fifo(9)
    cases.status()

    # Butterflies of every stage, both directions, with a partial last step
    for stage in range(10):
        length = rng.choice([2, 5, 8, 16])
        base = rng.randint(0, 511)
        cases.op(cmac.OP_BFLY, words(rng, length), words(rng, length), stage=stage, base=base,
                 log_e=1, conj=bool(stage & 1))
    cases.op(cmac.OP_BFLY, [FULL] * 4, [FULL] * 4, stage=9, base=128, log_e=1)
    cases.op(cmac.OP_BFLY, [MAX_WORD] * 4, [FULL] * 4, stage=2, base=1, log_e=1, conj=True)
    cases.overflow()

    # Radix-4 butterflies of every stage, both directions, odd and even n0
    for stage in range(9):
        for conj in (False, True):
            pairs = rng.choice([1, 2, 4, 8, 32])
            cases.op(OP_BFLY4, words(rng, 4 * pairs), words(rng, 4 * pairs), stage=stage,
                     base=rng.randint(0, 511), conj=conj, log_e=1)

    # A 16-point transform's two stages, each as two operations of two
    # butterflies, back to back: x0 and x2 of a pair's first step are used
    # two cycles after they arrive
    data = words(rng, 16)
    for stage in (0, 2):
        for base in (0, 2):
            low = [data[base], data[base + 1], data[base + 4], data[base + 5]]
            high = [data[8 + base], data[9 + base], data[12 + base], data[13 + base]]
            cases.op(OP_BFLY4, low, high, stage=stage, base=base, log_e=1, gap=0)

    # 1024-point transforms both ways, stage by stage, each stage as two
    # operations of 128 butterflies. The reference itself is checked against
    # numpy.
    for conj in (False, True):
        data = words(rng, 1024, edge=0.0, scale=0x7FFF)
        stage_input = data
        for stage in range(0, 10, 2):
            output = []
            for n0 in (0, 128):
                a_words, b_words = quad_stage_streams(stage_input, n0, 128)
                cases.op(OP_BFLY4, a_words, b_words, stage=stage, base=n0, conj=conj, log_e=1, gap=0)
                output.extend(w for group in bfly4(a_words, b_words, stage, n0, conj) for w in group)
            stage_input = output
        sqnr = transform_sqnr(data, stage_input, conj)
        if sqnr < 50.0:
            raise SystemExit("cases: the BFLY4 reference gives %.1f dB on a 1024-point transform" % sqnr)
        print("cases: 1024-point BFLY4 reference transform, CONJ %d, at %.1f dB SQNR" % (conj, sqnr))

    # Full scale, saturation and rounding ties: x0 = 2 mod 4 alone gives
    # X = x0 / 4 exactly half way
    cases.op(OP_BFLY4, [FULL] * 8, [FULL] * 8, stage=0, log_e=1)
    cases.op(OP_BFLY4, [MAX_WORD] * 8, [MAX_WORD] * 8, stage=3, base=5, log_e=1)
    cases.op(OP_BFLY4, [FULL, MAX_WORD] * 4, [MAX_WORD, FULL] * 4, stage=8, base=255, log_e=1, conj=True)
    # The second butterfly of stage 1 turns by 45 degrees, so sums of
    # full-scale parts pass the 16-bit range in each part and direction
    saturating = [
        ([0x5A82_8000, 0xA57E_7FFF, 0x7FFF_7FFF, 0x5A82_7FFF],
         [0x8000_7FFF, 0x7FFF_A57E, 0xA57E_7FFF, 0x8000_7FFF], False),
        ([0x7FFF_8000, 0xA57E_8000, 0x8000_7FFF, 0x5A82_8000],
         [0x5A82_8000, 0x5A82_5A82, 0xA57E_8000, 0x7FFF_5A82], False),
        ([0x5A82_7FFF, 0x7FFF_5A82, 0x7FFF_8000, 0x7FFF_5A82],
         [0x7FFF_A57E, 0x7FFF_5A82, 0xA57E_5A82, 0x8000_7FFF], False),
        ([0x7FFF_8000, 0xA57E_5A82, 0xA57E_8000, 0x5A82_8000],
         [0x7FFF_A57E, 0x8000_7FFF, 0x8000_7FFF, 0x7FFF_7FFF], True),
    ]
    for a_words, b_words, conj in saturating:
        cases.op(OP_BFLY4, a_words, b_words, stage=1, conj=conj, log_e=1)
    ties = [0x0002_0006, 0xFFFE_FFFA, 0x000A_FFF6, 0x0006_0002]
    cases.op(OP_BFLY4, ties + [0] * 4, [0] * 8, stage=1, log_e=1)
    cases.op(OP_BFLY4, [0x8000_0000, 0x0000_8000, 0, 0] * 2, [0, 0, 0x8000_8000, 0x7FFF_8000] * 2,
             stage=2, base=1, log_e=1, conj=True)

    # Back-to-back stages, then each other operation right behind a BFLY4
    cases.op(OP_BFLY4, words(rng, 16), words(rng, 16), stage=4, base=3, log_e=1, gap=0)
    cases.op(OP_BFLY4, words(rng, 8), words(rng, 8), stage=5, base=9, log_e=1, gap=1)
    cases.op(cmac.OP_CMUL, words(rng, 8), words(rng, 8), log_e=2, gap=0)
    cases.op(OP_BFLY4, words(rng, 8), words(rng, 8), stage=6, base=2, log_e=1, gap=1)
    cases.op(cmac.OP_BFLY, words(rng, 4), words(rng, 4), stage=6, base=2, log_e=1, gap=0)
    cases.op(OP_BFLY4, words(rng, 8), words(rng, 8), stage=7, base=1, log_e=1, gap=1)
    cases.op(cmac.OP_COPY, words(rng, 8), log_e=2, gap=0)
    cases.op(OP_BFLY4, words(rng, 4), words(rng, 4), stage=8, base=7, log_e=1, gap=1)
    cases.op(cmac.OP_SEARCH, words(rng, 8), log_e=2, gap=0)
    cases.op(OP_BFLY4, words(rng, 4), words(rng, 4), stage=1, base=1, log_e=1, gap=1)
    cases.op(cmac.OP_CMAC, words(rng, 8), words(rng, 8), clear=True, period=4, post_shift=14, log_e=2, gap=0)
    cases.read_fifo(1)


# ============================================================================
# Random cases
# ============================================================================


def randomized(cases, rng, count):
    for _ in range(count):
        kind = rng.choice([cmac.OP_CMAC, cmac.OP_CMUL, cmac.OP_MAG2, cmac.OP_SEARCH, cmac.OP_BFLY, cmac.OP_COPY,
                           OP_BFLY4, OP_BFLY4])
        length = rng.choice([2, 3, 4, 5, 7, 8, 16, 33, 64, 100, 257])
        gap = rng.randint(4, 14)
        conj = rng.random() < 0.5
        if kind == cmac.OP_BFLY:
            cases.op(kind, words(rng, length), words(rng, length), conj=conj, stage=rng.randint(0, 9),
                     base=rng.randint(0, 511), log_e=1, gap=gap)
            continue
        if kind == OP_BFLY4:
            elements = 4 * rng.choice([1, 2, 3, 8, 16, 64])
            cases.op(kind, words(rng, elements), words(rng, elements), conj=conj, stage=rng.randint(0, 8),
                     base=rng.randint(0, 511), log_e=1, gap=rng.choice([1, gap]))
            continue
        log_e = rng.choice([0, 1, 2])
        interval = rng.choice([1, 2, 4, 8, 16]) if log_e == 0 and length < 40 else 1
        if kind in (cmac.OP_CMAC, cmac.OP_MAG2):
            period = rng.choice([0, 1 << log_e, 4 << log_e, 12 << log_e, length])
            if period % (1 << log_e):
                period = 0
            cases.op(kind, words(rng, length), words(rng, length), conj=conj, clear=rng.random() < 0.7,
                     shift=rng.randint(0, 4), log_e=log_e, interval=interval, period=period,
                     post_shift=rng.randint(0, 31), gap=gap)
        else:
            cases.op(kind, words(rng, length), words(rng, length), conj=conj, log_e=log_e,
                     interval=interval, gap=gap)
    cases.read_fifo(8)
    cases.status()
    cases.overflow()


# ============================================================================
# Soft-bit demapper cases
# ============================================================================


def join_weight(weight):
    return (weight & 0xFFFF) << 16


def demap_directed(cases, rng):
    # Every constellation at every rate, weights from B and constant, with
    # counts that leave bytes of a word to the next step
    for constellation in (BPSK, QPSK, QAM16, QAM64):
        for log_e, interval in ((2, 1), (1, 1), (0, 1), (0, 2), (1, 4)):
            if constellation == QAM64 and log_e == 2:
                continue
            length = rng.choice([2, 3, 5, 7, 9, 13])
            amp = rng.randint(500, 6000)
            a = words(rng, length, edge=0.2)
            b = [join_weight(rng.randint(-2000, 32767)) for _ in range(length)]
            cases.demap(a, b, constellation, amp, rng.randint(14, 22), 0, log_e=log_e, interval=interval)
            cases.demap(a, b, constellation | DEMAP_WCONST, amp, rng.randint(14, 22), rng.randint(1, 32767),
                        log_e=log_e, interval=interval)

    # Every breakpoint of 16QAM and 64QAM in both parts and both signs, at
    # the breakpoint and one either side. With a small amplitude, weight 1
    # and shift 0 the LLR is the term itself.
    for amp in (7, 16, 5461):
        levels = []
        for multiple in (0, 2, 4, 6):
            for offset in (-1, 0, 1):
                level = multiple * amp + offset
                if 0 <= level <= 32767:
                    levels.extend([level, -level])
        levels.extend([32767, -32768])
        symbols = [join(levels[n], levels[-1 - n]) for n in range(len(levels))]
        symbols += [join(v, v) for v in levels]
        for constellation in (QAM16, QAM64):
            shift = 0 if amp < 100 else 9
            cases.demap(symbols, [0] * len(symbols), constellation | DEMAP_WCONST, amp, shift, 1, log_e=1)
            cases.demap(symbols, [join_weight(3000)] * len(symbols), constellation, amp, shift + 12, 0, log_e=1)

    # Saturation at both ends, which never gives -128
    big = [0x7FFF_7FFF, 0x8000_8000, 0x7FFF_8000, 0x8000_7FFF, 0x0001_FFFF]
    for constellation in (BPSK, QPSK, QAM16, QAM64):
        cases.demap(big * 2, [join_weight(32767)] * 10, constellation, 1, 0, 0, log_e=1)
        cases.demap(big * 2, [0] * 10, constellation | DEMAP_WCONST, 32767, 31, 32767, log_e=1)

    # Rounding ties: V of 3, 5, -3 and -5 halved, and a quarter of 6 and -6
    ties = [join(3, 5), join(-3, -5), join(6, -6), join(1, -1)]
    cases.demap(ties, [join_weight(1)] * 4, QPSK, 1, 1, 0)
    cases.demap(ties, [join_weight(1)] * 4, QPSK, 1, 2, 0)
    cases.demap(ties, [0] * 4, BPSK | DEMAP_WCONST, 1, 1, 1)

    # Zero and negative weights count as zero, also the most negative one
    weights = [join_weight(w) for w in (0, -1, -32768, 1, 32767, -2, 5, 0)]
    for constellation in (BPSK, QPSK, QAM16, QAM64):
        cases.demap(words(rng, 8), weights, constellation, 700, 12, 0, log_e=1)
        cases.demap(words(rng, 4), [0] * 4, constellation | DEMAP_WCONST, 700, 12, 0x8000, log_e=1)
        cases.demap(words(rng, 4), [0] * 4, constellation | DEMAP_WCONST, 700, 12, 0, log_e=1)

    # Short operations back to back: each first step starts an empty packer,
    # and each last step flushes its padded word
    for constellation in (BPSK, QPSK, QAM16, QAM64):
        for length in (2, 3, 5):
            cases.demap(words(rng, length), words(rng, length), constellation, rng.randint(1, 32767),
                        rng.randint(0, 31), 0, log_e=1 if constellation == QAM64 else rng.choice([0, 2]), gap=0)
    cases.demap(words(rng, 7), [0] * 7, BPSK | DEMAP_WCONST, 3000, 16, 9000, log_e=0, interval=3, gap=0)
    cases.demap(words(rng, 6), [0] * 6, QPSK | DEMAP_WCONST, 3000, 16, 9000, log_e=0, interval=16, gap=0)

    # A long 64QAM run at its full rate and other operations around DEMAP
    cases.demap(words(rng, 600, edge=0.05), words(rng, 600), QAM64, 4000, 23, 0, log_e=1)
    cases.op(cmac.OP_CMUL, words(rng, 8), words(rng, 8), log_e=2, gap=2)
    cases.demap(words(rng, 9), words(rng, 9), QAM16, 3000, 22, 0, log_e=2, gap=2)
    cases.op(OP_BFLY4, words(rng, 8), words(rng, 8), stage=3, base=1, log_e=1, gap=2)
    cases.demap(words(rng, 11), words(rng, 11), BPSK | DEMAP_WCONST, 3000, 22, 20000, log_e=2, gap=2)
    cases.op(cmac.OP_CMAC, words(rng, 8), words(rng, 8), clear=True, period=4, post_shift=14, log_e=2, gap=2)
    cases.demap(words(rng, 6), words(rng, 6), QPSK, 3000, 22, 0, log_e=2, gap=2)
    cases.op(cmac.OP_SEARCH, words(rng, 8), log_e=2, gap=2)
    cases.read_fifo(1)


def demap_randomized(cases, rng, count):
    for _ in range(count):
        constellation = rng.choice([BPSK, QPSK, QAM16, QAM64])
        operand = constellation | (DEMAP_WCONST if rng.random() < 0.3 else 0)
        length = rng.choice([2, 3, 4, 5, 7, 8, 16, 33, 64, 101, 257])
        log_e = rng.choice([0, 1] if constellation == QAM64 else [0, 1, 2])
        interval = rng.choice([1, 2, 4, 8, 16]) if log_e == 0 and length < 40 else 1
        amp = rng.choice([1, rng.randint(1, 32767), rng.randint(1000, 8000)])
        shift = rng.choice([rng.randint(0, 31), rng.randint(16, 26)])
        weights = [join_weight(rng.randint(-4000, 32767)) for _ in range(length)]
        cases.demap(words(rng, length), weights, operand, amp, shift, rng.randint(-32768, 32767), log_e=log_e,
                    interval=interval, gap=rng.choice([0, 2, 6]))


# ============================================================================
# Entry points
# ============================================================================


def generate(out_dir, seed):
    rng = random.Random(seed)
    cases = Cases()
    directed(cases, rng)
    randomized(cases, rng, 60)
    demap_rng = random.Random(seed + 1000)
    demap_directed(cases, demap_rng)
    demap_randomized(cases, demap_rng, 40)
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / "cases.txt").write_text("\n".join(cases.lines) + "\n")
    (out_dir / "expected.txt").write_text("\n".join(cases.expected) + "\n")
    print("cases: %d lines, %d expected results" % (len(cases.lines), len(cases.expected)))


def check(out_dir):
    expected = (out_dir / "expected.txt").read_text().split("\n")
    results = (out_dir / "results.txt").read_text().split("\n")
    errors = 0
    for number in range(max(len(expected), len(results))):
        want = expected[number] if number < len(expected) else "<none>"
        got = results[number] if number < len(results) else "<none>"
        if want != got:
            errors += 1
            if errors <= 10:
                print("line %d: expected '%s', got '%s'" % (number + 1, want, got))
    print("%d of %d result lines differ" % (errors, len(expected)))
    return 1 if errors else 0


def main():
    parser = argparse.ArgumentParser(description="MAC datapath cases from the reference model")
    parser.add_argument("dir", type=Path)
    parser.add_argument("seed", type=int, nargs="?", default=1)
    parser.add_argument("--check", action="store_true", help="compare results.txt with expected.txt")
    args = parser.parse_args()
    if args.check:
        return check(args.dir)
    generate(args.dir, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
