#!/usr/bin/env python3
# ============================================================================
# gen_top_cgen_random.py  Random context code programs for the top level
# ============================================================================

import argparse
import json
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))

OPERATIONS = 40
RESULT_BANKS = (2, 3)
REGISTERS = {"poly_a": 0x00, "poly_b": 0x04, "state_a": 0x08, "state_b": 0x0C, "mask_ai": 0x10, "mask_bi": 0x14,
             "mask_aq": 0x18, "mask_bq": 0x1C, "ovsf": 0x20, "jump_a": 0x24, "jump_b": 0x28, "jump_n": 0x2C,
             "cfg": 0x30}


def polynomial(generator):
    if generator.random() < 0.1:
        return 0
    degree = generator.randint(2, 25)
    return (1 << (degree - 1)) | generator.getrandbits(degree - 1)


def register_value(generator, name):
    if name.startswith("poly"):
        return polynomial(generator)
    if name == "ovsf":
        return generator.getrandbits(9) | (generator.randint(0, 15) << 16) | (generator.getrandbits(9) << 20)
    if name == "cfg":
        value = generator.getrandbits(5)
        return value & ~4 if generator.random() < 0.8 else value
    if name == "jump_n":
        return generator.getrandbits(generator.choice((4, 12, 32)))
    return generator.getrandbits(25)


def store(lines, context, name, value):
    lines += [
        f"        li      t0, MBP_CGEN_CTX({context})",
        f"        li      t1, {value:#x}",
        f"        sw      t1, {REGISTERS[name]:#x}(t0)",
    ]


def results_of(op, mode, length, period):
    if op == "DESCR":
        return length
    if period == 0:
        return 0
    if mode == "BCAST":
        return sum(1 for n in range(length) for index in range(8) if n - 6 - 8 * index > 0
                   and (n - 6 - 8 * index) % period == 0) * 8
    return (length // period) * (16 if mode == "TWO" else 8)


def program(seed):
    generator = random.Random(seed)
    lines = [
        "# " + "=" * 76,
        f"# top_cgen_random_{seed}.S  Random context codes, made by gen_top_cgen_random.py",
        "# " + "=" * 76,
        "",
        '#include "top_cgen_macros.inc"',
        "",
        "        .equ    LOAD_LIST,      0x00001000",
        "        .equ    SAVE_LIST,      0x00001100",
        "",
        "        .text",
        "        .globl  main",
        "main:",
        "        mv      s0, ra",
    ]
    for bank in range(4):
        lines.append(f"        OWN     MBP_OWN_CLAIM, {bank}, 0, MBP_OWNER_DMA")
    lines.append("        DMA_RUN LOAD_LIST, 2")
    for bank in range(4):
        lines.append(f"        OWN     MBP_OWN_TRANSFER, {bank}, MBP_OWNER_DMA, MBP_OWNER_ALU")

    lines += ["", "# Random start of every context"]
    for context in range(8):
        for name in REGISTERS:
            if name != "jump_n":
                store(lines, context, name, register_value(generator, name))

    free = {bank: 0 for bank in RESULT_BANKS}
    retired = 0
    for index in range(OPERATIONS):
        op = "DESCR" if generator.random() < 0.25 else "CORR"
        mode = "ONE" if op == "DESCR" else generator.choice(("ONE", "TWO", "BCAST"))
        source = generator.choice(("CS_CTX", "CS_CTXB", "CS_COMP"))
        length = generator.randint(2, 320)
        if mode == "BCAST":
            period = generator.choice((64, 72, 128))
        else:
            period = generator.choice((0, 1, 2, 4, 8, 12, 16, 32))
        stride_a = generator.choice((1, 1, 1, 2, 3, 4, -1))
        stride_s = generator.choice((1, 1, 2, 4))
        results = results_of(op, mode, length, period)
        span = results * stride_s
        bank = min(RESULT_BANKS, key=lambda candidate: free[candidate])
        if free[bank] + span > 4096:
            lines.append(f"        WAIT_RETIRED {retired}")
            free = {candidate: 0 for candidate in RESULT_BANKS}
        start = free[bank]
        free[bank] += span

        lines += ["", f"# Operation {index}: {op} {mode} {source}, {length} elements, P = {period}"]
        lines += [
            f"        VCFG    CFG_A0, DESC0({generator.randrange(4096)}, 0, LINEAR, {stride_a})",
            f"        VCFG    CFG_POST, POST({period}, {generator.randint(0, 4)})",
            f"        VCFG    CFG_CTXBASE, {generator.randrange(8)}",
            f"        VCFG    CFG_CODE, {generator.getrandbits(24):#x}",
        ]
        if mode == "TWO":
            lines.append(f"        VCFG    CFG_B0, DESC0({generator.randrange(4096)}, 1, LINEAR, {stride_a})")
        if op == "DESCR" or period:
            lines.append(f"        VCFG    CFG_S0, DESC0({start}, {bank}, LINEAR, {stride_s})")
        lines += [
            f"        li      a0, {length}",
            f"        li      a1, {generator.choice((0, 0x80000000)):#x}",
            f"        VALU    OP_{op}, LM_{mode} + {source} + CLR",
        ]
        retired += 1

        # Writes, jumps and reads in the shadow of the operation
        for _ in range(generator.randint(0, 4)):
            context = generator.randrange(8)
            kind = generator.random()
            if kind < 0.35:
                store(lines, context, "jump_n", register_value(generator, "jump_n"))
            elif kind < 0.7:
                name = generator.choice([name for name in REGISTERS if name != "jump_n"])
                store(lines, context, name, register_value(generator, name))
            else:
                name = generator.choice(list(REGISTERS))
                lines += [f"        li      t0, MBP_CGEN_CTX({context})",
                          f"        lw      t1, {REGISTERS[name]:#x}(t0)"]
            if generator.random() < 0.3:
                lines += [f"        li      t2, {generator.randint(1, 40)}", "1:      addi    t2, t2, -1",
                          "        bnez    t2, 1b"]

    lines += ["", f"        WAIT_RETIRED {retired}", "        li      s1, 0"]
    for context in range(8):
        lines.append(f"        li      t0, MBP_CGEN_CTX({context})")
        for name in ("state_a", "state_b", "ovsf"):
            lines += [f"        lw      t1, {REGISTERS[name]:#x}(t0)", "        add     s1, s1, t1"]
    lines += [
        "",
        "        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_ALU, MBP_OWNER_DMA",
        "        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_ALU, MBP_OWNER_DMA",
        "        DMA_RUN SAVE_LIST, 3",
        "        li      a0, 1",
        "        mv      ra, s0",
        "        ret",
    ]
    return "\n".join(lines) + "\n"


def setup(seed):
    loads = []
    for bank in range(4):
        loads.append({"address": f"{0x1000 + 16 * bank:#x}", "system": f"{0x20000 + 0x4000 * bank:#x}", "bank": bank,
                      "offset": 0, "rows": 1024, "direction": "load"})
        if bank < 3:
            loads[-1]["next"] = f"{0x1010 + 16 * bank:#x}"
    loads[-1]["last"] = True
    saves = [
        {"address": "0x1100", "next": "0x1110", "system": "0x00040000", "bank": 2, "offset": 0, "rows": 1024,
         "direction": "save"},
        {"address": "0x1110", "system": "0x00044000", "bank": 3, "offset": 0, "rows": 1024, "direction": "save",
         "last": True},
    ]
    kinds = ("small", "extreme", "random", "random")
    return {
        "comment": f"Made by gen_top_cgen_random.py for seed {seed}",
        "samples": [{"address": f"{0x20000 + 0x4000 * bank:#x}", "count": 4096, "kind": kinds[bank],
                     "seed": 100 * seed + bank} for bank in range(4)],
        "descriptors": loads + saves,
    }


def main():
    parser = argparse.ArgumentParser(description="Write a random context code program and its setup.")
    parser.add_argument("seeds", nargs="+", type=int)
    parser.add_argument("--out", default=HERE)
    args = parser.parse_args()
    for seed in args.seeds:
        name = f"top_cgen_random_{seed}"
        with open(os.path.join(args.out, f"{name}.S"), "w", encoding="ascii") as handle:
            handle.write(program(seed))
        with open(os.path.join(args.out, f"{name}.mem.json"), "w", encoding="ascii") as handle:
            json.dump(setup(seed), handle, indent=1)
            handle.write("\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
