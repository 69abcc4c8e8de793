#!/usr/bin/env python3
# ============================================================================
# gen_top_random.py  Random ALU instruction streams for the top level
# ============================================================================

import argparse
import json
import random

BANKS = 4
ELEMENT_OPS = {"ADD": 2, "SUB": 3, "MAX": 4, "MIN": 5}
LOAD_ONE, LOAD_TWO, LOAD_OPND, LOAD_BCAST = range(4)
CLR = 16


def descriptor(generator, bank, length):
    """DESCx0 and DESCx1 words of a stream that keeps its rules."""
    roll = generator.random()
    stride = generator.choice([1, 1, 1, 2, 3, -1, -2, 4, 5, -3, 0])
    if roll < 0.15:
        span = generator.randint(1, 12)
        start = generator.randrange(0, 4096)
        return (start | (bank << 12) | (2 << 16), span << 16)
    if roll < 0.35:
        size = 4 * generator.randint(max(1, abs(stride)), 256)
        base = 4 * generator.randrange(0, (4096 - size) // 4 + 1)
        start = base + generator.randrange(0, size)
        return (start | (bank << 12) | (1 << 16) | ((stride & 0xFFF) << 18), base | (size << 16))
    start = generator.randrange(0, 4096)
    return (start | (bank << 12) | ((stride & 0xFFF) << 18), 0)


def operation(generator):
    """One operation as (lines of assembly, comment)."""
    banks = generator.sample(range(BANKS), 3)
    length = generator.choice([2, 3, 4, 5, 7, 8, 16, 33, 64, 100, 250, 512]) if generator.random() < 0.97 else 4096
    lines = []

    def config(index, value):
        lines.append(f"        VCFG    {index}, 0x{value & 0xFFFFFFFF:08x}")

    kind = generator.choice(["ADD", "SUB", "MAX", "MIN", "THR", "DESCR", "CORR", "CORR", "CORR"])
    mods = 0
    operand = 0
    streams = {"A": banks[0]}
    if kind in ELEMENT_OPS:
        func, mods = ELEMENT_OPS[kind], LOAD_OPND
        streams.update({"B": banks[1], "S": banks[2]})
        operand = generator.randrange(4)
    elif kind == "THR":
        func, operand = 6, generator.randrange(0, 1 << 17)
        streams["S"] = banks[2]
    elif kind == "DESCR":
        func = 1
        streams["S"] = banks[2]
    else:
        func = 0
        mods = generator.choice([LOAD_ONE, LOAD_TWO, LOAD_BCAST])
        if mods == LOAD_TWO:
            streams["B"] = banks[1]
        if mods == LOAD_BCAST:
            period = generator.choice([64, 72, 128])
        else:
            period = generator.choice([0, 1, 2, 4, 8, 16, 5, 12, 32])
        config(6, period | (generator.randrange(32) << 16))
        if period:
            streams["S"] = banks[2]
        if generator.random() < 0.6:
            mods |= CLR
    if kind in ("CORR", "DESCR"):
        config(7, generator.getrandbits(24))

    names = {"A": (0, 1), "B": (2, 3), "S": (4, 5)}
    for name, bank in streams.items():
        first, second = descriptor(generator, bank, length)
        config(names[name][0], first)
        if first >> 16 & 3:
            config(names[name][1], second)
    lines.append(f"        li      a0, {length}")
    lines.append(f"        li      a1, 0x{operand:x}")
    lines.append(f"        VALU    {func}, {mods}")
    return lines, kind


def main():
    parser = argparse.ArgumentParser(description="Write a random ALU test program and its memory setup.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=60)
    parser.add_argument("--name", required=True, help="program name, for example top_random_1")
    args = parser.parse_args()
    generator = random.Random(args.seed)

    body = []
    for _ in range(args.count):
        lines, kind = operation(generator)
        body.append(f"# {kind}")
        body.extend(lines)
        body.append("")

    banner = "# " + "=" * 76
    program = [
        banner,
        f"# {args.name}.S  Random ALU instructions, seed {args.seed}",
        banner,
        "",
        '#include "top_macros.inc"',
        "",
        "        .equ    LOAD_LIST,      0x00001000",
        "        .equ    SAVE_LIST,      0x00001100",
        "",
        "        .text",
        "        .globl  main",
        "main:",
        "        mv      s0, ra",
    ]
    for bank in range(BANKS):
        program.append(f"        OWN     MBP_OWN_CLAIM, {bank}, 0, MBP_OWNER_DMA")
    program.append("        DMA_RUN LOAD_LIST, 2")
    for bank in range(BANKS):
        program.append(f"        OWN     MBP_OWN_TRANSFER, {bank}, MBP_OWNER_DMA, MBP_OWNER_ALU")
    program.append("")
    program.extend(body)
    program.append("# Results out")
    program.append(f"        WAIT_RETIRED {args.count}")
    for bank in range(BANKS):
        program.append(f"        OWN     MBP_OWN_TRANSFER, {bank}, MBP_OWNER_ALU, MBP_OWNER_DMA")
    program += ["        DMA_RUN SAVE_LIST, 3", "        li      a0, 1", "        mv      ra, s0", "        ret", ""]

    with open(f"{args.name}.S", "w", encoding="ascii") as source:
        source.write("\n".join(program))

    samples = []
    descriptors = []
    for bank in range(BANKS):
        address = 0x20000 + 0x4000 * bank
        kind = "small" if bank % 2 else "random"
        samples.append({"address": f"0x{address:08X}", "count": 4096, "kind": kind, "seed": 100 * args.seed + bank})
        descriptors.append(
            {"address": f"0x{0x1000 + 16 * bank:x}", "next": f"0x{0x1010 + 16 * bank:x}", "system": f"0x{address:08X}",
             "bank": bank, "offset": 0, "rows": 1024, "direction": "load", "last": bank == BANKS - 1}
        )
        descriptors.append(
            {"address": f"0x{0x1100 + 16 * bank:x}", "next": f"0x{0x1110 + 16 * bank:x}",
             "system": f"0x{0x40000 + 0x4000 * bank:08X}", "bank": bank, "offset": 0, "rows": 1024,
             "direction": "save", "last": bank == BANKS - 1}
        )
    setup = {"comment": f"Banks 0 to 3 in and out, seed {args.seed}", "samples": samples, "descriptors": descriptors}
    with open(f"{args.name}.mem.json", "w", encoding="ascii") as handle:
        json.dump(setup, handle, indent=2)
        handle.write("\n")


if __name__ == "__main__":
    main()
