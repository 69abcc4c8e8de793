#!/usr/bin/env python3
# ============================================================================
# gen_top_mac_random.py  Random MAC and ALU instruction streams for the top level
# ============================================================================

import argparse
import json
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gen_top_random import descriptor  # noqa: E402
from gen_top_random import operation as alu_operation  # noqa: E402

ALU_BANKS = range(0, 4)
MAC_BANKS = range(4, 8)
MAC_CONJ = 1
MAC_CLR = 2
OPS = {"CMAC": 0, "CMUL": 1, "MAG2": 2, "SEARCH": 3, "BFLY": 4, "COPY": 5, "BFLY4": 6}
PAIRED = 3
STREAM_WORDS = {"A": (0, 1), "B": (2, 3), "S": (4, 5)}
LENGTHS = [2, 3, 4, 5, 7, 8, 16, 33, 64, 100, 250, 512]


def fast_descriptor(generator, bank, rate):
    """A linear or circular stream that allows at least rate elements per cycle."""
    stride = generator.choice([1, 3, -1, 5, -3]) if rate == 4 else generator.choice([1, 2, -2, 3, -1, 6])
    if generator.random() < 0.3:
        size = 4 * generator.randint(abs(stride), 256)
        base = 4 * generator.randrange(0, (4096 - size) // 4 + 1)
        start = base + generator.randrange(0, size)
        return (start | (bank << 12) | (1 << 16) | ((stride & 0xFFF) << 18), base | (size << 16))
    return (generator.randrange(4096) | (bank << 12) | ((stride & 0xFFF) << 18), 0)


def paired_descriptor(generator, bank, log2_j):
    return (generator.randrange(4096) | (bank << 12) | (PAIRED << 16), log2_j << 16)


def mac_operation(generator, bfly4=0.0):
    """One MAC operation as (lines of assembly, comment, whether it pushes a result)."""
    banks = generator.sample(list(MAC_BANKS), 3)
    length = generator.choice(LENGTHS) if generator.random() < 0.97 else 4096
    kind = generator.choice(["CMAC", "CMAC", "CMUL", "MAG2", "SEARCH", "BFLY", "BFLY", "COPY"])
    if bfly4 and generator.random() < bfly4:
        kind = "BFLY4"
    lines = []

    def config(index, value):
        lines.append(f"        VMCFG   {index}, 0x{value & 0xFFFFFFFF:08x}")

    mods = 0
    operand = 0
    streams = {"A": banks[0]}
    words = {}
    if kind in ("CMAC", "CMUL", "BFLY", "BFLY4"):
        streams["B"] = banks[1]
    if kind in ("CMUL", "BFLY", "COPY", "BFLY4"):
        streams["S"] = banks[2]
    if kind in ("CMAC", "MAG2"):
        period = generator.choice([0, 0, 1, 2, 3, 4, 5, 8, 12, 16, 64])
        config(6, period | (generator.randrange(12, 32) << 16))
        if period:
            streams["S"] = banks[2]
        operand = generator.randrange(5)
        mods = (MAC_CLR if generator.random() < 0.6 else 0) | (MAC_CONJ if generator.random() < 0.5 else 0)
    elif kind == "BFLY":
        operand = generator.randrange(10) | (generator.randrange(512) << 16)
        mods = MAC_CONJ if generator.random() < 0.5 else 0
        length = min(length, 2048)
        for name, rate in (("A", 2), ("B", 2), ("S", 4)):
            words[name] = fast_descriptor(generator, streams[name], rate)
    elif kind == "BFLY4":
        operand = generator.randrange(9) | (generator.randrange(512) << 16)
        mods = MAC_CONJ if generator.random() < 0.5 else 0
        length = 2 * max(1, min(length, 1024) // 2)
        log2_j = generator.randrange(2, 12)
        words["A"] = paired_descriptor(generator, streams["A"], log2_j)
        words["B"] = paired_descriptor(generator, streams["B"], log2_j)
        words["S"] = fast_descriptor(generator, streams["S"], 4)
    else:
        mods = MAC_CONJ if generator.random() < 0.3 else 0
        operand = generator.getrandbits(32) if kind != "CMUL" else 0

    for name, bank in streams.items():
        first, second = words.get(name) or descriptor(generator, bank, length)
        config(STREAM_WORDS[name][0], first)
        if first >> 16 & 3:
            config(STREAM_WORDS[name][1], second)
    lines.append(f"        li      a0, {length}")
    lines.append(f"        li      a1, 0x{operand:x}")
    lines.append(f"        VMAC    {OPS[kind]}, {mods}")
    return lines, kind


def probes(generator):
    """Register reads whose values and cycles the trace compares."""
    choice = generator.random()
    if choice < 0.4:
        return ["        li      t0, MBP_VMAC_RES_MAX", "        lw      t1, 0(t0)", "        lw      t2, 4(t0)"]
    if choice < 0.7:
        return ["        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)", "        lw      t1, 0(t0)", "        lw      t2, 16(t0)"]
    return ["        li      t0, MBP_VMAC_RES_STATUS", "        lw      t1, 0(t0)"]


def bank_take(generator):
    """Lend one MAC bank to the DMA for a few cycles, which can refuse steps in flight."""
    bank = generator.choice(list(MAC_BANKS))
    lines = [f"        OWN     MBP_OWN_TRANSFER, {bank}, MBP_OWNER_MAC, MBP_OWNER_DMA"]
    lines += ["        nop"] * generator.randrange(0, 12)
    lines.append(f"        OWN     MBP_OWN_TRANSFER, {bank}, MBP_OWNER_DMA, MBP_OWNER_MAC")
    return ["# MAC bank lent to the DMA"] + lines


# Faults are taken as interrupts, and pushes they drop trap as illegal. The
# handler keeps to s9 to s11, so the program's registers survive.
FAULT_SETUP = [
    "        la      t0, handler",
    "        csrw    mtvec, t0",
    "        li      t0, 0x20000",
    "        csrs    mie, t0",
    "        csrsi   mstatus, 8",
    "",
]

IDLE_WAIT = [
    "        li      t0, MBP_VSEQ_STATUS(MBP_VMAC_BASE)",
    "1:      lw      t1, 0(t0)",
    "        andi    t1, t1, 3",
    "        bnez    t1, 1b",
    "        li      t0, MBP_VSEQ_STATUS(MBP_VALU_BASE)",
    "2:      lw      t1, 0(t0)",
    "        andi    t1, t1, 3",
    "        bnez    t1, 2b",
    "        csrci   mstatus, 8",
    "        li      t0, MBP_VSEQ_RETIRED(MBP_VMAC_BASE)",
    "        lw      t1, 0(t0)",
]

HANDLER = [
    "# Clear the MAC fault; step over an instruction that trapped",
    "handler:",
    "        csrr    s9, mcause",
    "        bltz    s9, 1f",
    "        csrr    s10, mepc",
    "        addi    s10, s10, 4",
    "        csrw    mepc, s10",
    "1:      li      s10, MBP_VSEQ_CTRL(MBP_VMAC_BASE)",
    "        li      s11, MBP_VSEQ_CTRL_CLEAR",
    "        sw      s11, 0(s10)",
    "        li      s10, MBP_VSEQ_FAULT_PC(MBP_VMAC_BASE)",
    "        lw      s11, 0(s10)",
    "        mret",
    "",
]


def main():
    parser = argparse.ArgumentParser(description="Write a random MAC and ALU test program and its memory setup.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=60, help="MAC operations")
    parser.add_argument("--alu-count", type=int, default=30, help="ALU operations mixed in")
    parser.add_argument("--name", required=True, help="program name, for example top_mac_random_1")
    parser.add_argument("--takes", type=float, default=0.0, help="chance that a MAC bank is lent to the DMA after an operation")
    parser.add_argument("--bfly4", type=float, default=0.0, help="chance that a MAC operation is a BFLY4")
    args = parser.parse_args()
    generator = random.Random(args.seed)

    # Operations of both clusters in a random order
    order = ["mac"] * args.count + ["alu"] * args.alu_count
    generator.shuffle(order)
    body = []
    for cluster in order:
        if cluster == "mac":
            lines, kind = mac_operation(generator, args.bfly4)
            body.append(f"# MAC {kind}")
        else:
            lines, kind = alu_operation(generator)
            body.append(f"# ALU {kind}")
        body.extend(lines)
        if generator.random() < 0.2:
            body.extend(probes(generator))
        if args.takes and cluster == "mac" and generator.random() < args.takes:
            body.extend(bank_take(generator))
        body.append("")

    banner = "# " + "=" * 76
    program = [
        banner,
        f"# {args.name}.S  Random MAC and ALU code, made by gen_top_mac_random.py (seed {args.seed})",
        banner,
        "",
        '#include "top_fft4_macros.inc"' if args.bfly4 else '#include "top_macros.inc"',
        "",
        "        .equ    LOAD_LIST,      0x00001000",
        "        .equ    SAVE_LIST,      0x00001100",
        "",
        "        .text",
        "        .globl  main",
        "main:",
        "        mv      s0, ra",
        "        OWN_BANKS MBP_OWN_CLAIM, 0, 7, 0, MBP_OWNER_DMA",
        "        DMA_RUN LOAD_LIST, 2",
        "        OWN_BANKS MBP_OWN_TRANSFER, 0, 3, MBP_OWNER_DMA, MBP_OWNER_ALU",
        "        OWN_BANKS MBP_OWN_TRANSFER, 4, 7, MBP_OWNER_DMA, MBP_OWNER_MAC",
        "",
    ]
    if args.takes:
        program += FAULT_SETUP
    program.extend(body)
    program += ["# Results out"]
    if args.takes:
        program += IDLE_WAIT
    else:
        program += [f"        WAIT_RETIRED {args.alu_count}", f"        WAIT_MAC_RETIRED {args.count}"]
    program += [
        "        li      t0, MBP_VSEQ_ACC_OVF(MBP_VMAC_BASE)",
        "        lw      t1, 0(t0)",
        "        li      t0, MBP_VMAC_RES_STATUS",
        "        lw      t1, 0(t0)",
        "        li      t0, MBP_VMAC_RES_MAX",
        "        li      t3, 9",
        "1:      lw      t1, 0(t0)",
        "        lw      t2, 4(t0)",
        "        addi    t3, t3, -1",
        "        bnez    t3, 1b",
        "        OWN_BANKS MBP_OWN_TRANSFER, 0, 3, MBP_OWNER_ALU, MBP_OWNER_DMA",
        "        OWN_BANKS MBP_OWN_TRANSFER, 4, 7, MBP_OWNER_MAC, MBP_OWNER_DMA",
        "        DMA_RUN SAVE_LIST, 3",
        "        li      a0, 1",
        "        mv      ra, s0",
        "        ret",
        "",
    ]
    if args.takes:
        program += HANDLER
    with open(f"{args.name}.S", "w", encoding="ascii") as source:
        source.write("\n".join(program))

    samples = []
    descriptors = []
    kinds = ["random", "small", "random", "extreme"]
    for bank in range(8):
        address = 0x20000 + 0x4000 * bank
        samples.append({"address": f"0x{address:08X}", "count": 4096, "kind": kinds[bank % 4], "seed": 100 * args.seed + bank})
        last = bank == 7
        descriptors.append(
            {"address": f"0x{0x1000 + 16 * bank:x}", "next": f"0x{0x1010 + 16 * bank:x}", "system": f"0x{address:08X}",
             "bank": bank, "offset": 0, "rows": 1024, "direction": "load", "last": last}
        )
        descriptors.append(
            {"address": f"0x{0x1100 + 16 * bank:x}", "next": f"0x{0x1110 + 16 * bank:x}",
             "system": f"0x{0x60000 + 0x4000 * bank:08X}", "bank": bank, "offset": 0, "rows": 1024,
             "direction": "save", "last": last}
        )
    setup = {"comment": f"Banks 0 to 7 in and out, seed {args.seed}", "samples": samples, "descriptors": descriptors}
    with open(f"{args.name}.mem.json", "w", encoding="ascii") as handle:
        json.dump(setup, handle, indent=2)
        handle.write("\n")


if __name__ == "__main__":
    main()
