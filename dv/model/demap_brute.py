#!/usr/bin/env python3
# ============================================================================
# demap_brute.py  Exhaustive-search soft-bit demapper reference
# ============================================================================

import itertools

import numpy as np

BPSK = 0
QPSK = 1
QAM16 = 2
QAM64 = 3

BITS = {BPSK: 1, QPSK: 2, QAM16: 4, QAM64: 6}
LLR_LIMIT = 127


# ----------------------------------------------------------------------------
# Constellations of 3GPP TS 38.211 section 5.1 in units of a
# ----------------------------------------------------------------------------

def _unit_point(const, bits):
    s = [1 - 2 * bit for bit in bits]
    if const == BPSK:
        return s[0], s[0]
    if const == QPSK:
        return s[0], s[1]
    if const == QAM16:
        return s[0] * (2 - s[2]), s[1] * (2 - s[3])
    if const == QAM64:
        return (s[0] * (4 - s[2] * (2 - s[4])),
                s[1] * (4 - s[3] * (2 - s[5])))
    raise ValueError(f"constellation {const} out of range")


def points(const, amp):
    """Every (bits, I, Q) of the constellation with amplitude amp."""
    table = []
    for bits in itertools.product((0, 1), repeat=BITS[const]):
        unit_i, unit_q = _unit_point(const, bits)
        table.append((bits, unit_i * amp, unit_q * amp))
    return table


# ----------------------------------------------------------------------------
# Max-log values and LLRs
# ----------------------------------------------------------------------------

def values(const, amp, weight, xi, xq):
    """Exact V of every bit of one symbol."""
    if not 1 <= amp <= 32767:
        raise ValueError(f"amplitude {amp} out of range")
    clipped = max(weight, 0)
    result = []
    for bit in range(BITS[const]):
        nearest = {0: None, 1: None}
        for bits, pi, pq in points(const, amp):
            distance = (xi - pi) ** 2 + (xq - pq) ** 2
            best = nearest[bits[bit]]
            if best is None or distance < best:
                nearest[bits[bit]] = distance
        gap = nearest[1] - nearest[0]
        if gap % (4 * amp):
            raise AssertionError(
                f"D1 - D0 = {gap} is no multiple of 4a (a = {amp})")
        result.append(clipped * (gap // (4 * amp)))
    return result


def round_half_even(value, shift):
    if shift == 0:
        return value
    quotient, remainder = divmod(value, 1 << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def saturate(value):
    return max(-LLR_LIMIT, min(LLR_LIMIT, value))


def llrs(const, amp, shift, weight, xi, xq):
    """Signed 8-bit LLRs of every bit of one symbol."""
    if not 0 <= shift <= 31:
        raise ValueError(f"shift {shift} out of range")
    return [saturate(round_half_even(value, shift))
            for value in values(const, amp, weight, xi, xq)]


def pack(llr_bytes):
    """S words of a byte stream, the last word padded with zero bytes."""
    words = []
    for start in range(0, len(llr_bytes), 4):
        word = 0
        for lane, byte in enumerate(llr_bytes[start:start + 4]):
            word |= (byte & 0xFF) << (8 * lane)
        words.append(word)
    return words


def stream(const, amp, shift, weights, symbols):
    """S words of a whole operation over (I, Q) symbols."""
    llr_bytes = []
    for weight, (xi, xq) in zip(weights, symbols):
        llr_bytes.extend(llrs(const, amp, shift, weight, xi, xq))
    return pack(llr_bytes)


# ----------------------------------------------------------------------------
# Hard decision
# ----------------------------------------------------------------------------

def nearest_bits(const, amp, xi, xq):
    """Bits of the point nearest to the symbol, ties to the first point."""
    table = points(const, amp)
    grid = np.array([[pi, pq] for _, pi, pq in table], dtype=np.float64)
    offset = grid - np.array([xi, xq], dtype=np.float64)
    distance = np.einsum("ij,ij->i", offset, offset)
    return list(table[int(np.argmin(distance))][0])


# ----------------------------------------------------------------------------
# Self-test
# ----------------------------------------------------------------------------

def _self_test():
    # BPSK with a negative I part and a positive sum
    assert values(BPSK, 1000, 1, -100, 300) == [200]
    assert llrs(BPSK, 1000, 0, 1, -100, 300) == [127]

    # negative and zero weights give zero
    assert values(QAM64, 5, -3, 17, -40) == [0] * 6
    assert values(QAM16, 5, 0, 17, -40) == [0] * 4

    # rounding and saturation
    assert round_half_even(5, 1) == 2
    assert round_half_even(7, 1) == 4
    assert round_half_even(-5, 1) == -2
    assert round_half_even(-7, 1) == -4
    assert round_half_even(6, 2) == 2
    assert saturate(-500) == -127
    assert pack([1, -1, 2]) == [0x0002FF01]

    # sign agrees with the nearest point
    rng = np.random.default_rng(1)
    for _ in range(2000):
        const = int(rng.integers(0, 4))
        amp = int(rng.integers(1, 200))
        xi, xq = (int(v) for v in rng.integers(-9 * amp, 9 * amp, 2))
        decision = nearest_bits(const, amp, xi, xq)
        for bit, value in enumerate(values(const, amp, 1, xi, xq)):
            if value:
                assert (value > 0) == (decision[bit] == 0)
    print("demap_brute self-test passed")


if __name__ == "__main__":
    _self_test()
