#!/usr/bin/env python3
# ============================================================================
# check_top_demap_chain.py  Receive chain of top_demap_chain, end to end
# ============================================================================

import argparse
import cmath
import itertools
import json
import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from mbp_model.dma import ROW_BYTES, read_rows  # noqa: E402

SYMBOLS = 256
CHANNEL_RADIUS = 23170
NOISE_RMS = 150.0
SEED = 5301

# Blocks of the chain: constellation, transmit amplitude, demapper amplitude
# and shift, and the system addresses of h, y and the saved x, w and LLRs
BLOCKS = [
    {"name": "64QAM", "bits": 6, "tx_amp": 3000, "amp": 1500, "shift": 22,
     "h": 0x20000, "y": 0x20400, "x": 0x40000, "w": 0x41000, "llr": 0x42000},
    {"name": "16QAM", "bits": 4, "tx_amp": 6000, "amp": 3000, "shift": 21,
     "h": 0x20800, "y": 0x20C00, "x": 0x40800, "w": 0x41800, "llr": 0x42800},
]

# ============================================================================
# Arithmetic
# ============================================================================


def sat(value, limit):
    return max(-limit - 1, min(limit, value))


def round_shift(value, shift):
    """Convergent rounding of value / 2^shift."""
    if shift == 0:
        return value
    quotient, remainder = divmod(value, 1 << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def parts(word):
    in_phase, quadrature = (word >> 16) & 0xFFFF, word & 0xFFFF
    return in_phase - (in_phase >> 15 << 16), quadrature - (quadrature >> 15 << 16)


def word_of(in_phase, quadrature):
    return ((in_phase & 0xFFFF) << 16) | (quadrature & 0xFFFF)


def cmul_conj(a_word, b_word):
    """CMUL with CONJ: sat16(rnd(A conj(B) / 2^15)) per part."""
    ai, aq = parts(a_word)
    bi, bq = parts(b_word)
    real = ai * bi + aq * bq
    imag = aq * bi - ai * bq
    return word_of(sat(round_shift(real, 15), 32767), sat(round_shift(imag, 15), 32767))


def unit_point(bits_per_symbol, bits):
    """Point of 3GPP TS 38.211 section 5.1 in units of the amplitude."""
    s = [1 - 2 * bit for bit in bits]
    if bits_per_symbol == 4:
        return s[0] * (2 - s[2]), s[1] * (2 - s[3])
    return s[0] * (4 - s[2] * (2 - s[4])), s[1] * (4 - s[3] * (2 - s[5]))


def llrs(bits_per_symbol, amp, shift, weight, word):
    """Max-log LLRs by a search over every point of the constellation."""
    xi, xq = parts(word)
    points = []
    for bits in itertools.product((0, 1), repeat=bits_per_symbol):
        unit_i, unit_q = unit_point(bits_per_symbol, bits)
        points.append((bits, unit_i * amp, unit_q * amp))
    result = []
    for bit in range(bits_per_symbol):
        nearest = [min((xi - pi) ** 2 + (xq - pq) ** 2 for bits, pi, pq in points if bits[bit] == side) for side in (0, 1)]
        gap = nearest[1] - nearest[0]
        if gap % (4 * amp):
            raise ValueError(f"distance gap {gap} is no multiple of 4a")
        value = max(weight, 0) * (gap // (4 * amp))
        result.append(max(-127, min(127, round_shift(value, shift))))
    return result


def pack(llr_bytes):
    words = []
    for start in range(0, len(llr_bytes), 4):
        words.append(sum((byte & 0xFF) << (8 * lane) for lane, byte in enumerate(llr_bytes[start:start + 4])))
    return words


# ============================================================================
# Transmitted blocks
# ============================================================================


def generate():
    """Channel, received symbols and transmitted bits of every block."""
    generator = random.Random(SEED)
    blocks = []
    for block in BLOCKS:
        channel, received, bits = [], [], []
        for _ in range(SYMBOLS):
            symbol_bits = [generator.getrandbits(1) for _ in range(block["bits"])]
            unit_i, unit_q = unit_point(block["bits"], symbol_bits)
            tap = cmath.rect(CHANNEL_RADIUS, generator.uniform(-math.pi, math.pi))
            tap = complex(round(tap.real), round(tap.imag))
            clean = tap * complex(unit_i, unit_q) * block["tx_amp"] / 32768
            noisy = [round(part + generator.gauss(0.0, NOISE_RMS)) for part in (clean.real, clean.imag)]
            channel.append(word_of(int(tap.real), int(tap.imag)))
            received.append(word_of(sat(noisy[0], 32767), sat(noisy[1], 32767)))
            bits.extend(symbol_bits)
        blocks.append((channel, received, bits))
    return blocks


def write_setup(path, blocks):
    words = []
    for block, (channel, received, _) in zip(BLOCKS, blocks):
        words.append({"address": f"{block['h']:#x}", "values": [f"{word:#010x}" for word in channel]})
        words.append({"address": f"{block['y']:#x}", "values": [f"{word:#010x}" for word in received]})
    with open(path, encoding="utf-8") as handle:
        setup = json.load(handle)
    setup["words"] = words
    with open(path, "w", encoding="utf-8") as handle:
        json.dump(setup, handle, indent=1)
        handle.write("\n")


# ============================================================================
# Check
# ============================================================================


def words_at(rows, address, count):
    words = []
    for index in range(count):
        byte = address + 4 * index
        row = rows.get(byte // ROW_BYTES)
        if row is None:
            raise ValueError(f"no data at system address {byte:#x}")
        words.append((row >> (32 * ((byte >> 2) & 3))) & 0xFFFF_FFFF)
    return words


def setup_words(setup, address):
    for block in setup.get("words", []):
        if int(block["address"], 0) == address:
            return [int(word, 0) for word in block["values"]]
    raise ValueError(f"the setup has no words at {address:#x}")


def check(setup, rows):
    failures = 0
    for block, (channel, received, bits) in zip(BLOCKS, generate()):
        name = block["name"]

        # Inputs as generated
        if setup_words(setup, block["h"]) != channel or setup_words(setup, block["y"]) != received:
            print(f"{name}: setup words differ from the generator, rerun with --generate")
            failures += 1
            continue

        # Equalized symbols and weights; the first block takes MAG2 with a
        # dump per symbol, the second CMUL of h by conj(h), and both give
        # sat16(rnd(|h|^2 / 2^15)) in the I part
        symbols = [cmul_conj(y, h) for y, h in zip(received, channel)]
        weights = [cmul_conj(h, h) for h in channel]
        stages = (("x", symbols), ("w", weights))
        for label, expected in stages:
            measured = words_at(rows, block[label], SYMBOLS)
            bad = [n for n in range(SYMBOLS) if measured[n] != expected[n]]
            for n in bad[:4]:
                print(f"{name}: {label}[{n}] expected {expected[n]:08x}, saved {measured[n]:08x}")
            failures += bool(bad)

        # LLR words, bit-exact
        llr_bytes = []
        for weight, symbol in zip(weights, symbols):
            llr_bytes.extend(llrs(block["bits"], block["amp"], block["shift"], parts(weight)[0], symbol))
        expected = pack(llr_bytes)
        measured = words_at(rows, block["llr"], len(expected))
        bad = [m for m in range(len(expected)) if measured[m] != expected[m]]
        for m in bad[:4]:
            print(f"{name}: LLR word {m} expected {expected[m]:08x}, saved {measured[m]:08x}")
        failures += bool(bad)

        # Hard decisions of the saved LLRs against the transmitted bits
        saved_bytes = [(measured[k // 4] >> (8 * (k % 4))) & 0xFF for k in range(len(llr_bytes))]
        errors = sum(1 for byte, bit in zip(saved_bytes, bits) if byte == 0 or (byte >= 0x80) != bool(bit))
        low, high = min(parts(weight)[0] for weight in weights), max(parts(weight)[0] for weight in weights)
        print(f"{name}: {SYMBOLS} symbols, weights {low} to {high}, {len(expected)} LLR words, "
              f"{len(bad)} differ, {errors} bit errors")
        failures += bool(errors)
    return failures


def main():
    parser = argparse.ArgumentParser(description="Check the equalized symbols, weights and LLRs of the receive chain test.")
    parser.add_argument("--setup", required=True, help="setup file of the test")
    parser.add_argument("--sysmem", help="final system memory image of the testbench")
    parser.add_argument("--generate", action="store_true", help="write the channel and received words into the setup file")
    args = parser.parse_args()
    if args.generate:
        write_setup(args.setup, generate())
        return 0
    if not args.sysmem:
        parser.error("--sysmem is needed unless --generate is given")
    try:
        with open(args.setup, encoding="utf-8") as handle:
            setup = json.load(handle)
        rows = read_rows(args.sysmem)
        failures = check(setup, rows)
    except (OSError, ValueError, KeyError) as error:
        print(f"check_top_demap_chain: {error}", file=sys.stderr)
        return 2
    print(f"check_top_demap_chain: {'FAIL' if failures else 'pass'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
