#!/usr/bin/env python3
# ============================================================================
# gen_top_demap.py  Programs and setups of the demapper tests
# ============================================================================

import json
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import demap_brute  # noqa: E402

BANK_WORDS = 4096
INPUT_BASE = 0x00020000
SAVE_BASE = 0x00040000
FILL_BASE = 0x00060000
BANK_BYTES = 4 * BANK_WORDS
FILL = 0x5A5A0F0F
LOAD_LIST = 0x1000
SAVE_LIST = 0x1100

NAMES = {0: "BPSK", 1: "QPSK", 2: "QAM16", 3: "QAM64"}
TITLES = {0: "BPSK", 1: "QPSK", 2: "16QAM", 3: "64QAM"}


def word(in_phase, quadrature):
    return ((in_phase & 0xFFFF) << 16) | (quadrature & 0xFFFF)


def clip16(value):
    return max(-32768, min(32767, value))


def output_words(const, length):
    return -(-length * demap_brute.BITS[const] // 4)


# ============================================================================
# Test builder
# ============================================================================


class Test:
    def __init__(self, name, title, comment, inputs, outputs, seed):
        self.name = name
        self.title = title
        self.comment = comment
        self.inputs = inputs
        self.outputs = outputs
        self.rng = random.Random(seed)
        self.asm = []
        self.ops = []
        self.words = {bank: {} for bank in inputs}
        self.samples = []
        self.cursor = {bank: 0 for bank in list(inputs) + list(outputs)}
        self.placed = {}
        self.require = []
        self.max_cycles = 400_000

    # Directed input words from the next free row of bank, rest of the row random
    def place(self, bank, words):
        key = (bank, tuple(words))
        if key in self.placed:
            return self.placed[key]
        offset = self.cursor[bank] + (-self.cursor[bank]) % 4
        end = offset + len(words) + (-len(words)) % 4
        if end > BANK_WORDS:
            raise ValueError(f"{self.name}: bank {bank} is full")
        padded = list(words) + [self.rng.getrandbits(32) for _ in range(end - offset - len(words))]
        for index, value in enumerate(padded):
            self.words[bank][offset + index] = value & 0xFFFF_FFFF
        self.cursor[bank] = end
        self.placed[key] = offset
        return offset

    # Output words at the next free offset, one fill word left after them
    def reserve(self, bank, count):
        offset = self.cursor[bank]
        if offset + count + 1 > BANK_WORDS:
            raise ValueError(f"{self.name}: output bank {bank} is full")
        self.cursor[bank] = offset + count + 1
        return offset

    def comment_line(self, text):
        self.asm.append("")
        self.asm.append(f"# {text}")

    def config(self, index, value):
        self.asm.append(f"        VMCFG   {index}, {value}")

    def stream(self, prefix, spec):
        mode = spec.get("mode", "LINEAR")
        stride = spec.get("stride", 1)
        self.config(f"CFG_{prefix}0", f"DESC0({spec['offset']}, {spec['bank']}, {mode}, {stride})")
        if mode == "CIRC":
            base, length = spec["circ"]
            self.config(f"CFG_{prefix}1", f"DESC1_CIRC({base}, {length})")
        elif mode == "PAIRED":
            self.config(f"CFG_{prefix}1", f"DESC1_PAIRED({spec['log2_j']})")

    def demap(self, text, const, amplitude, shift, length, a, b=None, weight=None, s=None, timed=None):
        """One DEMAP; b is read for the weights unless weight is given."""
        if s is None:
            bank = self.outputs[len(self.ops) % len(self.outputs)]
            s = {"bank": bank, "offset": self.reserve(bank, output_words(const, length))}
        if timed == "alone":
            self.asm.append("")
            self.asm.append(f"        MAC_SETTLE {len(self.ops)}, {10 + len(self.ops)}")
        self.comment_line(text)
        self.stream("A", a)
        if b is not None:
            self.stream("B", b)
        self.stream("S", s)
        self.asm.append(f"        DEMAP_SCALE {amplitude}, {shift}")
        operand = NAMES[const]
        if weight is not None:
            self.asm.append(f"        DEMAP_WEIGHT {weight}")
            operand += " | WCONST"
        self.asm.append(f"        DEMAP   {length}, {operand}")
        entry = {"name": text, "constellation": const, "amplitude": amplitude, "shift": shift,
                 "length": length, "a": a, "s": s}
        if weight is None:
            entry["b"] = b
        else:
            entry["weight"] = weight
        if timed:
            entry["timed"] = timed
        self.ops.append(entry)

    # Symbols and per-symbol weights placed linearly, then one DEMAP
    def demap_data(self, text, const, amplitude, shift, symbols, weights=None, weight=None,
                   a_bank=0, b_bank=1, timed=None):
        a = {"bank": a_bank, "offset": self.place(a_bank, [word(i, q) for i, q in symbols])}
        b = None
        if weights is not None:
            rubbish = [self.rng.getrandbits(16) for _ in weights]
            b = {"bank": b_bank, "offset": self.place(b_bank, [word(w, r) for w, r in zip(weights, rubbish)])}
        self.demap(text, const, amplitude, shift, len(symbols), a, b, weight, timed=timed)

    # ------------------------------------------------------------------------
    # Output files
    # ------------------------------------------------------------------------

    def setup(self):
        descriptors = []
        loads = []
        for bank, spec in self.inputs.items():
            if spec is not None:
                self.samples.append(dict(spec, address=f"0x{INPUT_BASE + BANK_BYTES * bank:08X}", count=BANK_WORDS))
            loads.append((INPUT_BASE + BANK_BYTES * bank, bank))
        self.samples.append({"address": f"0x{FILL_BASE:08X}", "count": BANK_WORDS, "kind": "constant",
                             "value": f"0x{FILL:08X}"})
        loads += [(FILL_BASE, bank) for bank in self.outputs]
        for index, (system, bank) in enumerate(loads):
            entry = {"address": f"0x{LOAD_LIST + 16 * index:X}", "system": f"0x{system:08X}", "bank": bank,
                     "offset": 0, "rows": BANK_WORDS // 4, "direction": "load"}
            if index + 1 < len(loads):
                entry["next"] = f"0x{LOAD_LIST + 16 * (index + 1):X}"
            else:
                entry["last"] = True
            descriptors.append(entry)
        for index, bank in enumerate(self.outputs):
            entry = {"address": f"0x{SAVE_LIST + 16 * index:X}", "system": f"0x{SAVE_BASE + BANK_BYTES * bank:08X}",
                     "bank": bank, "offset": 0, "rows": BANK_WORDS // 4, "direction": "save"}
            if index + 1 < len(self.outputs):
                entry["next"] = f"0x{SAVE_LIST + 16 * (index + 1):X}"
            else:
                entry["last"] = True
            descriptors.append(entry)

        blocks = []
        for bank, placed in self.words.items():
            run_start = None
            for offset in sorted(placed) + [None]:
                if run_start is not None and offset != previous + 1:
                    first = run_start - run_start % 4
                    last = previous | 3
                    values = [placed.get(k) for k in range(first, last + 1)]
                    if None in values:
                        raise ValueError(f"{self.name}: bank {bank} block at {first} is not whole rows")
                    blocks.append({"address": f"0x{INPUT_BASE + BANK_BYTES * bank + 4 * first:08X}",
                                   "values": [f"0x{value:08X}" for value in values]})
                    run_start = None
                if offset is not None and run_start is None:
                    run_start = offset
                previous = offset
        setup = {
            "comment": f"{self.comment}. Written by gen_top_demap.py, do not edit",
            "max_cycles": self.max_cycles,
            "samples": self.samples,
            "words": blocks,
            "descriptors": descriptors,
            "demap": self.ops,
        }
        if self.require:
            setup["require"] = self.require
        return setup

    def program(self):
        banks = sorted(list(self.inputs) + list(self.outputs))
        first, last = banks[0], banks[-1]
        if banks != list(range(first, last + 1)):
            raise ValueError(f"{self.name}: banks are not contiguous")
        out_first, out_last = min(self.outputs), max(self.outputs)
        lines = [
            "# " + "=" * 76,
            f"# {self.name}.S  {self.title}",
            "# " + "=" * 76,
            "# Written by gen_top_demap.py, do not edit",
            "",
            '#include "top_demap_macros.inc"',
            "",
            f"        .equ    LOAD_LIST,      0x{LOAD_LIST:08X}",
            f"        .equ    SAVE_LIST,      0x{SAVE_LIST:08X}",
            f"        .equ    OPS,            {len(self.ops)}",
            "",
            "        .text",
            "        .globl  main",
            "main:",
            "        mv      s0, ra",
            "",
            "# Inputs and fill pattern in",
            f"        OWN_BANKS MBP_OWN_CLAIM, {first}, {last}, 0, MBP_OWNER_DMA",
            "        DMA_RUN LOAD_LIST, 2",
            f"        OWN_BANKS MBP_OWN_TRANSFER, {first}, {last}, MBP_OWNER_DMA, MBP_OWNER_MAC",
        ]
        lines += self.asm
        lines += [
            "",
            "# Results out",
            "        MAC_SETTLE OPS, 3",
            f"        OWN_BANKS MBP_OWN_TRANSFER, {out_first}, {out_last}, MBP_OWNER_MAC, MBP_OWNER_DMA",
            "        DMA_RUN SAVE_LIST, 4",
            "        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)",
            "        lw      t1, 0(t0)",
            "        EXPECT  t1, OPS, 5",
            "        li      a0, 1",
            "        mv      ra, s0",
            "        ret",
        ]
        return "\n".join(lines) + "\n"

    def write(self):
        if sorted(self.outputs) != list(range(min(self.outputs), max(self.outputs) + 1)):
            raise ValueError(f"{self.name}: output banks are not contiguous")
        with open(os.path.join(HERE, f"{self.name}.S"), "w", encoding="ascii") as handle:
            handle.write(self.program())
        with open(os.path.join(HERE, f"{self.name}.mem.json"), "w", encoding="ascii") as handle:
            handle.write(setup_text(self.setup()))


def setup_text(setup):
    """One line for every block, descriptor and operation, eight words to a line."""
    lines = ["{"]
    keys = list(setup)
    for number, key in enumerate(keys):
        tail = "," if number + 1 < len(keys) else ""
        value = setup[key]
        if not isinstance(value, list):
            lines.append(f"  {json.dumps(key)}: {json.dumps(value)}{tail}")
            continue
        lines.append(f"  {json.dumps(key)}: [")
        for index, item in enumerate(value):
            comma = "," if index + 1 < len(value) else ""
            if isinstance(item, dict) and "values" in item:
                head = json.dumps({name: field for name, field in item.items() if name != "values"})[:-1]
                rows = [", ".join(json.dumps(v) for v in item["values"][k:k + 8])
                        for k in range(0, len(item["values"]), 8)]
                lines.append(f"    {head}, \"values\": [")
                lines += [f"      {row}{',' if k + 1 < len(rows) else ''}" for k, row in enumerate(rows)]
                lines.append(f"    ]}}{comma}")
            else:
                lines.append(f"    {json.dumps(item)}{comma}")
        lines.append(f"  ]{tail}")
    lines.append("}")
    return "\n".join(lines) + "\n"


# ============================================================================
# Data
# ============================================================================


def levels(const):
    return {0: [1], 1: [1], 2: [1, 3], 3: [1, 3, 5, 7]}[const]


def noisy_points(rng, const, amplitude, count, spread=0.8):
    """Symbols near random constellation points, in every quadrant."""
    symbols = []
    for _ in range(count):
        parts = []
        for _ in range(2):
            level = rng.choice(levels(const)) * rng.choice((-1, 1)) * amplitude
            parts.append(clip16(round(level + rng.gauss(0.0, spread * amplitude))))
        if const == 0:
            parts[1] = clip16(parts[0] + round(rng.gauss(0.0, spread * amplitude)))
        symbols.append(tuple(parts))
    return symbols


def full_range(rng, count):
    return [(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) for _ in range(count)]


def breakpoint_parts(amplitude):
    parts = set()
    for multiple in range(9):
        for delta in (-1, 0, 1):
            for sign in (-1, 1):
                value = sign * (multiple * amplitude + delta)
                if -32768 <= value <= 32767:
                    parts.add(value)
    return sorted(parts)


def breakpoint_symbols(rng, amplitude):
    """Every breakpoint part as I and as Q, against shuffled partners."""
    parts = breakpoint_parts(amplitude)
    partners = parts[:]
    rng.shuffle(partners)
    symbols = list(zip(parts, partners))
    rng.shuffle(partners)
    symbols += list(zip(partners, parts))
    return symbols


EXTREMES = (-32768, -32767, -1, 0, 1, 32766, 32767)


def fit_shift(const, amplitude, weights, symbols, target=100):
    """Smallest shift that keeps nine in ten LLRs within target."""
    magnitudes = sorted(abs(value) for w, (i, q) in zip(weights, symbols)
                        for value in demap_brute.values(const, amplitude, w, i, q))
    top = magnitudes[(9 * len(magnitudes)) // 10]
    shift = 0
    while shift < 31 and top > target << shift:
        shift += 1
    return shift


# ============================================================================
# Tests
# ============================================================================


def arith():
    test = Test("top_demap_arith", "Demapper arithmetic, weights, scales and streams",
                "Directed demapper cases of every constellation. Symbols in banks 0 and 2, weights in banks 1 "
                "and 3, LLR words in banks 4 and 5 over a fill pattern",
                {0: {"kind": "random", "seed": 501}, 1: {"kind": "random", "seed": 502},
                 2: {"kind": "random", "seed": 503}, 3: {"kind": "random", "seed": 504}},
                [4, 5], seed=2024)
    rng = test.rng
    test.require = ["saturated_high", "saturated_low", "tie_down", "tie_up", "padded", "weight_zero",
                    "weight_negative", "shift_0", "shift_31", "zero_llr", "amplitude_1", "amplitude_32767"]

    for const in range(4):
        title = TITLES[const]

        # Shortest and odd lengths with weights from B
        amplitude = rng.choice((300, 1000, 2500, 4000))
        symbols = noisy_points(rng, const, amplitude, 2)
        weights = [rng.randint(1, 32767) for _ in symbols]
        test.demap_data(f"{title}, L = 2", const, amplitude, fit_shift(const, amplitude, weights, symbols),
                        symbols, weights)
        for length in {0: (7, 13), 1: (5, 3), 2: (9, 3), 3: (11, 3)}[const]:
            symbols = noisy_points(rng, const, amplitude, length)
            weights = [rng.randint(1, 32767) for _ in symbols]
            test.demap_data(f"{title}, odd L = {length}", const, amplitude,
                            fit_shift(const, amplitude, weights, symbols), symbols, weights,
                            a_bank=2, b_bank=3)

        # Every breakpoint and quadrant with a unit weight, exact at a = 8
        for amplitude, shift in ((8, 1), (8, 0), (1000, 7), (4095, 10)):
            test.demap_data(f"{title}, breakpoints of a = {amplitude}, shift {shift}", const, amplitude, shift,
                            breakpoint_symbols(rng, amplitude), weight=1)

        # Per-symbol weights of every sign, the constant weight and its extremes
        symbols = noisy_points(rng, const, 2000, 64)
        weights = [rng.choice((0, -1, -32768, 32767, 1, rng.randint(-32768, -2), rng.randint(2, 32767)))
                   for _ in symbols]
        test.demap_data(f"{title}, weights of every sign", const, 2000, 12, symbols, weights)
        symbols = noisy_points(rng, const, 2000, 21)
        for weight, shift in ((0, 0), (-7, 0), (-32768, 3), (32767, 14), (3, 0)):
            test.demap_data(f"{title}, constant weight {weight}, shift {shift}", const, 2000, shift,
                            symbols, weight=weight, a_bank=2)

        # Full-scale symbols at the smallest and largest amplitude
        extremes = [(i, q) for i in EXTREMES for q in EXTREMES]
        for amplitude in (1, 32767):
            for shift in (0, 16, 31):
                test.demap_data(f"{title}, full scale, a = {amplitude}, shift {shift}", const, amplitude, shift,
                                extremes, weight=32767)
            weights = [rng.choice((32767, -32768, 0, 1, rng.randint(1, 32767))) for _ in extremes]
            test.demap_data(f"{title}, full scale, a = {amplitude}, weights from B", const, amplitude, 24,
                            extremes, weights, a_bank=2, b_bank=3)

        # Random symbols over the whole range at random scales
        for _ in range(2):
            amplitude = rng.choice((1, 2, 3, 77, 1023, 5461, 12000, 32767))
            symbols = full_range(rng, rng.randint(20, 60))
            weights = [rng.randint(-4000, 32767) for _ in symbols]
            shift = rng.choice((0, 5, 13, 21, 31))
            test.demap_data(f"{title}, full range, a = {amplitude}, shift {shift}", const, amplitude, shift,
                            symbols, weights)

    # Streams: odd and negative strides, circular A and S with a wrap
    for const in range(4):
        title = TITLES[const]
        amplitude = 1500
        count = 40
        pool = test.place(0, [word(i, q) for i, q in noisy_points(rng, const, amplitude, 3 * count + 3)])
        weights = test.place(1, [word(rng.randint(0, 9000), rng.getrandbits(16)) for _ in range(count + 1)])
        test.demap(f"{title}, A stride 3, B stride -1", const, amplitude, 10, count,
                   {"bank": 0, "offset": pool, "stride": 3},
                   {"bank": 1, "offset": weights + count, "stride": -1})

        base = test.place(2, [word(i, q) for i, q in noisy_points(rng, const, amplitude, 64)])
        test.demap(f"{title}, circular A with a wrap, constant weight, B left PAIRED", const, amplitude, 2, 90,
                   {"bank": 2, "offset": base + 50, "stride": 1, "mode": "CIRC", "circ": [base, 64]},
                   {"bank": 2, "offset": 0, "mode": "PAIRED", "log2_j": 3}, weight=200)

        count = 30
        words = output_words(const, count)
        length = 4 * (-(-words // 4)) + 4
        s_base = test.cursor[5] + (-test.cursor[5]) % 4
        if s_base + length > 4096:
            raise ValueError("top_demap_arith: output bank 5 is full")
        test.cursor[5] = s_base + length + 1
        test.demap(f"{title}, circular S with a wrap", const, amplitude, 9, count,
                   {"bank": 0, "offset": pool, "stride": -5},
                   {"bank": 3, "offset": test.place(3, [word(rng.randint(0, 9000), 0) for _ in range(count)])},
                   s={"bank": 5, "offset": s_base + length - 3, "mode": "CIRC", "circ": [s_base, length]})

    # BPSK x = (-100, 300) with a = 1000 and w = 1 gives V = 200, positive although I is negative
    for shift in (0, 1):
        test.demap_data(f"BPSK, negative I with a positive sum, shift {shift}", 0, 1000, shift,
                        [(-100, 300), (100, -300)], weight=1)
    return test


def long_vectors():
    test = Test("top_demap_long", "Demapper operations of full length",
                "BPSK, QPSK and 16QAM operations of 4096 symbols and a 64QAM one of 2730, the largest that "
                "fits one bank. Symbols in bank 0, weights (the ramp 0 to 4095) in bank 1, LLR words in banks 2 "
                "to 5 over a fill pattern",
                {0: {"kind": "gauss", "rms": 11585.2, "seed": 511}, 1: {"kind": "ramp"}},
                [2, 3, 4, 5], seed=7)
    test.require = ["saturated_high", "saturated_low"]
    a = {"bank": 0, "offset": 0}
    b = {"bank": 1, "offset": 0}
    test.demap("BPSK, 4096 symbols", 0, 5000, 19, 4096, a, b, s={"bank": 2, "offset": 0})
    test.demap("QPSK, 4096 symbols, constant weight", 1, 9000, 16, 4096, a, weight=300,
               s={"bank": 3, "offset": 0})
    test.demap("16QAM, 4096 symbols", 2, 6000, 18, 4096, a, b, s={"bank": 4, "offset": 0})
    test.demap("64QAM, 2730 symbols", 3, 3000, 19, 2730, {"bank": 0, "offset": 1366}, {"bank": 1, "offset": 7},
               s={"bank": 5, "offset": 0})
    return test


def rates():
    test = Test("top_demap_rate", "Demapper element rates and pipeline fill",
                "Timed demapper operations, each alone in the cluster except the last pair. Symbols in banks 0 "
                "and 2, weights in banks 1 and 3, LLR words in banks 4 to 6 over a fill pattern",
                {0: {"kind": "gauss", "rms": 9000.0, "seed": 521}, 1: {"kind": "ramp"},
                 2: {"kind": "small", "seed": 523}, 3: {"kind": "random", "seed": 524}},
                [4, 5, 6], seed=99)
    cases = [
        ("16QAM, 1200 symbols at rate 4", 2, 1200, (0, 0, 1), (1, 0, 1), None),
        ("BPSK at rate 4", 0, 1001, (0, 7, 1), (1, 3, 1), None),
        ("QPSK at rate 4, constant weight past a B of stride 4", 1, 998, (2, 0, 1), (3, 0, 4), 1234),
        ("64QAM at rate 2", 3, 601, (0, 100, 1), (1, 0, 1), None),
        ("16QAM, A stride 2", 2, 500, (0, 4000, 2), (1, 9, 1), None),
        ("BPSK, B stride -2", 0, 333, (2, 5, 1), (1, 3000, -2), None),
        ("QPSK, A stride 4", 1, 257, (0, 1, 4), (3, 0, 1), None),
        ("16QAM, B stride 0", 2, 130, (2, 17, 3), (1, 2000, 0), None),
        ("64QAM, A stride 2", 3, 300, (0, 5, 2), (1, 0, 1), None),
        ("64QAM, B stride 4", 3, 151, (2, 0, 1), (1, 1, 4), None),
        ("BPSK, A stride 6, B stride 3", 0, 402, (0, 11, 6), (1, 1, 3), None),
        ("QPSK, A stride 12, constant weight", 1, 203, (2, 3, 12), (3, 0, 1), 77),
        ("64QAM, A stride -3 at rate 2", 3, 88, (0, 4000, -3), (3, 0, 1), None),
    ]
    amplitude = {0: 6000, 1: 6000, 2: 3000, 3: 1500}
    shift = {0: 17, 1: 16, 2: 17, 3: 17}
    for text, const, length, (a_bank, a_offset, a_stride), (b_bank, b_offset, b_stride), weight in cases:
        test.demap(text, const, amplitude[const], shift[const] - (0 if weight is None else 6), length,
                   {"bank": a_bank, "offset": a_offset, "stride": a_stride},
                   {"bank": b_bank, "offset": b_offset, "stride": b_stride}, weight, timed="alone")

    # Back to back: the second starts after the first's last read step
    test.demap("16QAM, 400 symbols, then", 2, 3000, 17, 400, {"bank": 0, "offset": 0}, {"bank": 1, "offset": 0},
               timed="alone")
    test.demap("QPSK, 203 symbols right behind it", 1, 6000, 16, 203, {"bank": 2, "offset": 0},
               {"bank": 3, "offset": 0}, timed="follows")
    return test


def main():
    for test in (arith(), long_vectors(), rates()):
        test.write()
        print(f"{test.name}: {len(test.ops)} operations")


if __name__ == "__main__":
    main()
