#!/usr/bin/env python3
# ============================================================================
# gen_top_uc2.py  Multipath despreading and combining test, made from a seed
# ============================================================================

import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import uc_signals as uc  # noqa: E402
from mbp_model import cgen  # noqa: E402


# ============================================================================
# Scenario
# ============================================================================

CELLS = 6
PATHS = 4
FINGERS = CELLS * PATHS
SPREAD = 32
LOG2_SPREAD = 5
SYMBOLS = 16
CHIPS = SPREAD * SYMBOLS
OVSF_CODES = (0, 5, 17)
PILOT, DATA = 0, (1, 2)
CELL_CODES = (0, 16 * 37, 16 * 101, 16 * 200, 16 * 313, 16 * 500)
FINGER_STRIDE = 136
DESPREAD_SHIFT = 2
ESTIMATE_SHIFT = 4
PRODUCT_SHIFT = 4
SET_BASES = (0, 4)
PEAK = 2000

SAMPLE_ADDRESS = 0x0002_0000
ZERO_ADDRESS = 0x0002_4000
ONES_ADDRESS = 0x0002_8000
SAVE_ADDRESS = 0x0004_0000


def scenario(seed):
    generator = np.random.default_rng(seed)
    delays = np.zeros((CELLS, PATHS), dtype=int)
    for cell in range(CELLS):
        delays[cell] = np.sort(generator.choice(np.arange(0, 240), PATHS, replace=False))
    gains = (generator.normal(size=(CELLS, PATHS)) + 1j * generator.normal(size=(CELLS, PATHS))) / np.sqrt(2)
    gains *= np.array([1.0, 0.7, 0.5, 0.35])
    bits = generator.integers(0, 2, size=(2, SYMBOLS, 2))
    data = (1 - 2 * bits[..., 0]) + 1j * (1 - 2 * bits[..., 1])
    return delays, gains, data, generator


def received(delays, gains, data, generator, scrambling):
    length = 4096
    amplitudes = {PILOT: 1.0, DATA[0]: 0.8, DATA[1]: 0.8}
    signal = np.zeros(length, dtype=complex)
    for cell in range(CELLS):
        gold = scrambling.chips(CELL_CODES[cell], 0, length)
        transmitted = np.zeros(length, dtype=complex)
        for code in (PILOT,) + DATA:
            ovsf = np.tile(uc.ovsf_row(OVSF_CODES[code], SPREAD), length // SPREAD)
            symbols = np.ones(length // SPREAD, dtype=complex)
            if code != PILOT:
                symbols[:SYMBOLS] = data[DATA.index(code)]
            transmitted += amplitudes[code] * np.repeat(symbols, SPREAD) * ovsf * gold
        for path in range(PATHS):
            delay = delays[cell, path]
            signal[delay:] += gains[cell, path] * transmitted[:length - delay]
    noise = (generator.normal(size=length) + 1j * generator.normal(size=length)) * 0.6
    signal += noise
    scale = PEAK / max(np.abs(signal.real).max(), np.abs(signal.imag).max())
    return np.round(signal.real * scale) + 1j * np.round(signal.imag * scale)


# ============================================================================
# Context phases
# ============================================================================


def fibonacci_jump(shift, poly):
    return cgen.x_power_mod(shift % uc.PERIOD, poly)


def finger_plan(delays):
    """Fingers in cell order; each finger's set is jumped while the other set runs."""
    fingers = [(cell, path, int(delays[cell, path])) for cell in range(CELLS) for path in range(PATHS)]
    plans = []
    positions = {0: None, 1: None}
    for index, (cell, path, delay) in enumerate(fingers):
        chosen = index % 2
        target_x = CELL_CODES[cell]
        if index < 2:
            consumed = CHIPS * index
            current_x, current_y = CELL_CODES[0] + consumed, consumed
        else:
            previous_x, previous_y = positions[chosen]
            consumed = 2 * CHIPS
            current_x, current_y = previous_x + consumed, previous_y + consumed
        positions[chosen] = (target_x, 0)
        jump = None
        if consumed:
            jump = (fibonacci_jump(target_x - current_x, uc.POLY_X), fibonacci_jump(-current_y, uc.POLY_Y), consumed)
        plans.append({"cell": cell, "path": path, "delay": delay, "base": SET_BASES[chosen], "jump": jump})
    return plans


# ============================================================================
# Program
# ============================================================================


def program(name, plans, scrambling, combine_shift):
    lines = [
        "# " + "=" * 76,
        f"# {name}.S  Rake despreading and combining, made by gen_top_uc2.py",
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
        "",
        "# Samples in bank 0, zeros in the despread bank 1, (1, 0) in bank 2",
    ]
    for bank in range(3):
        lines.append(f"        OWN     MBP_OWN_CLAIM, {bank}, 0, MBP_OWNER_DMA")
    lines += ["        DMA_RUN LOAD_LIST, 2"]
    for bank in range(2):
        lines.append(f"        OWN     MBP_OWN_TRANSFER, {bank}, MBP_OWNER_DMA, MBP_OWNER_ALU")
    lines += [
        "        OWN     MBP_OWN_TRANSFER, 2, MBP_OWNER_DMA, MBP_OWNER_MAC",
        "        OWN     MBP_OWN_CLAIM, 3, 0, MBP_OWNER_MAC",
        "        OWN     MBP_OWN_CLAIM, 4, 0, MBP_OWNER_MAC",
        "",
        "# Both context sets on the first cell at chip 0",
    ]
    state_x = scrambling.state_x(CELL_CODES[0], 0)
    state_y = scrambling.state_y(0)
    config = "CG_GOLD + CG_OVSF + CG_FIB_A + CG_FIB_B"
    for base in SET_BASES:
        for code in range(3):
            ovsf = f"OVSF_WORD({OVSF_CODES[code]}, {LOG2_SPREAD}, 0)"
            lines.append(
                f"        CONTEXT {base + code}, {uc.POLY_X:#x}, {uc.POLY_Y:#x}, {state_x:#x}, {state_y:#x}, "
                f"1, 1, {uc.MASK_Q_X:#x}, {uc.MASK_Q_Y:#x}, {ovsf}, {config}")
    lines += [
        "",
        "        VCFG    CFG_CODE, 0",
        f"        VCFG    CFG_POST, POST({SPREAD}, {DESPREAD_SHIFT})",
        f"        li      a0, {CHIPS}",
        "        li      a1, CONJ_CODES",
        "        li      t0, MBP_MBX_C2H_MSG(1)",
        "        li      t1, 1",
        "        sw      t1, 0(t0)",
    ]
    for index, plan in enumerate(plans):
        lines += ["", f"# Finger {index}: cell {plan['cell']}, path {plan['path']}, delay {plan['delay']}"]
        if index >= 2:
            lines.append(f"        WAIT_RETIRED {index - 1}")
        if plan["jump"]:
            jump_x, jump_y, chips = plan["jump"]
            for code in range(3):
                context = plan["base"] + code
                lines += [
                    f"        li      t0, MBP_CGEN_CTX({context})",
                    f"        li      t1, {jump_x:#x}",
                    "        sw      t1, 0x24(t0)",
                    f"        li      t1, {jump_y:#x}",
                    "        sw      t1, 0x28(t0)",
                    f"        li      t1, {chips}",
                    "        sw      t1, 0x2C(t0)",
                ]
        lines += [
            f"        VCFG    CFG_A0, DESC0({plan['delay']}, 0, LINEAR, 1)",
            f"        VCFG    CFG_S0, DESC0({FINGER_STRIDE * index}, 1, LINEAR, 1)",
            f"        VCFG    CFG_CTXBASE, {plan['base']}",
            "        VALU    OP_CORR, LM_ONE + CS_COMP + CLR",
        ]
    circular = FINGERS * FINGER_STRIDE - 8
    lines += [
        "",
        f"        WAIT_RETIRED {FINGERS}",
        "        li      t0, MBP_MBX_C2H_MSG(1)",
        "        li      t1, 2",
        "        sw      t1, 0(t0)",
        "",
        "# Channel estimates: the pilot mean of each finger, 17 elements with the zero gap",
        "        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_ALU, MBP_OWNER_MAC",
        "        VMCFG   CFG_A0, DESC0(0, 1, LINEAR, 8)",
        "        VMCFG   CFG_B0, DESC0(0, 2, LINEAR, 1)",
        "        VMCFG   CFG_S0, DESC0(0, 3, LINEAR, 1)",
        f"        VMCFG   CFG_POST, POST({SYMBOLS + 1}, {ESTIMATE_SHIFT})",
        f"        li      a0, {(SYMBOLS + 1) * FINGERS}",
        "        li      a1, 0",
        "        VMAC    MOP_CMAC, MAC_CLR",
        "",
        "# Maximal ratio combining of both data codes, finger by finger in each symbol",
        f"        VMCFG   CFG_A1, DESC1_CIRC(0, {circular})",
        "        VMCFG   CFG_B0, DESC0(0, 3, CIRC, 1)",
        f"        VMCFG   CFG_B1, DESC1_CIRC(0, {FINGERS})",
        f"        VMCFG   CFG_POST, POST({FINGERS}, {combine_shift})",
        f"        li      a0, {FINGERS * SYMBOLS}",
        f"        li      a1, {PRODUCT_SHIFT}",
    ]
    for index, code in enumerate(DATA):
        lines += [
            f"        VMCFG   CFG_A0, DESC0({code}, 1, CIRC, {FINGER_STRIDE})",
            f"        VMCFG   CFG_S0, DESC0({SYMBOLS * index}, 4, LINEAR, 1)",
            "        VMAC    MOP_CMAC, MAC_CONJ + MAC_CLR",
        ]
    lines += [
        "        WAIT_MAC_RETIRED 3",
        "",
        "        OWN     MBP_OWN_TRANSFER, 1, MBP_OWNER_MAC, MBP_OWNER_DMA",
        "        OWN     MBP_OWN_TRANSFER, 3, MBP_OWNER_MAC, MBP_OWNER_DMA",
        "        OWN     MBP_OWN_TRANSFER, 4, MBP_OWNER_MAC, MBP_OWNER_DMA",
        "        DMA_RUN SAVE_LIST, 3",
        "        li      a0, 1",
        "        mv      ra, s0",
        "        ret",
    ]
    return "\n".join(lines) + "\n"


def setup(samples):
    words = uc.pack_words(samples)
    descriptors = [
        {"address": "0x1000", "next": "0x1010", "system": f"{SAMPLE_ADDRESS:#x}", "bank": 0, "offset": 0, "rows": 1024,
         "direction": "load"},
        {"address": "0x1010", "next": "0x1020", "system": f"{ZERO_ADDRESS:#x}", "bank": 1, "offset": 0, "rows": 1024,
         "direction": "load"},
        {"address": "0x1020", "system": f"{ONES_ADDRESS:#x}", "bank": 2, "offset": 0, "rows": 1024, "direction": "load",
         "last": True},
        {"address": "0x1100", "next": "0x1110", "system": f"{SAVE_ADDRESS:#x}", "bank": 1, "offset": 0, "rows": 1024,
         "direction": "save"},
        {"address": "0x1110", "next": "0x1120", "system": f"{SAVE_ADDRESS + 0x4000:#x}", "bank": 3, "offset": 0,
         "rows": FINGERS // 4, "direction": "save"},
        {"address": "0x1120", "system": f"{SAVE_ADDRESS + 0x8000:#x}", "bank": 4, "offset": 0, "rows": 8,
         "direction": "save", "last": True},
    ]
    return {
        "comment": f"Made by gen_top_uc2.py: received chips of {CELLS} cells with {PATHS} paths each",
        "samples": [
            {"address": f"{ZERO_ADDRESS:#x}", "count": 4096, "kind": "constant", "value": "0"},
            {"address": f"{ONES_ADDRESS:#x}", "count": 4096, "kind": "constant", "value": "0x00010000"},
        ],
        "words": [{"address": f"{SAMPLE_ADDRESS:#x}", "values": [f"{word:#010x}" for word in words]}],
        "descriptors": descriptors,
    }


def combine_shift_for(samples, plans, scrambling):
    """Dump shift that keeps the largest combined part below 3/4 of full scale."""
    despread = np.zeros((FINGERS, 3, SYMBOLS), dtype=complex)
    for index, plan in enumerate(plans):
        window = samples[plan["delay"]:plan["delay"] + CHIPS]
        gold = scrambling.chips(CELL_CODES[plan["cell"]], 0, CHIPS)
        for code in range(3):
            chips = gold * np.tile(uc.ovsf_row(OVSF_CODES[code], SPREAD), SYMBOLS)
            despread[index, code] = (np.conj(chips) * (1 + 1j) / 2 * window).reshape(SYMBOLS, SPREAD).sum(axis=1)
    despread /= 1 << DESPREAD_SHIFT
    estimate = despread[:, PILOT].mean(axis=1)
    combined = (despread[:, 1:] * np.conj(estimate)[:, None, None]).sum(axis=0) / (1 << PRODUCT_SHIFT)
    largest = max(np.abs(combined.real).max(), np.abs(combined.imag).max())
    return max(0, int(np.ceil(np.log2(largest / 24576))))


def main():
    parser = argparse.ArgumentParser(description="Write the despreading and combining program and its setup.")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--name", default="top_uc2_rake")
    parser.add_argument("--out", default=HERE)
    args = parser.parse_args()

    delays, gains, data, generator = scenario(args.seed)
    scrambling = uc.Scrambling()
    samples = received(delays, gains, data, generator, scrambling)
    plans = finger_plan(delays)
    combine_shift = combine_shift_for(samples, plans, scrambling)

    with open(os.path.join(args.out, f"{args.name}.S"), "w", encoding="ascii") as handle:
        handle.write(program(args.name, plans, scrambling, combine_shift))
    with open(os.path.join(args.out, f"{args.name}.mem.json"), "w", encoding="ascii") as handle:
        json.dump(setup(samples), handle, indent=1)
        handle.write("\n")
    parameters = {
        "comment": "Made by gen_top_uc2.py: scenario of the check",
        "seed": args.seed, "cells": list(CELL_CODES), "ovsf": list(OVSF_CODES), "spread": SPREAD,
        "symbols": SYMBOLS, "fingers": [[plan["cell"], plan["path"], plan["delay"]] for plan in plans],
        "finger_stride": FINGER_STRIDE, "despread_shift": DESPREAD_SHIFT, "estimate_shift": ESTIMATE_SHIFT,
        "product_shift": PRODUCT_SHIFT, "combine_shift": combine_shift, "sample_address": SAMPLE_ADDRESS,
        "save_address": SAVE_ADDRESS,
        "data": [[[int(symbol.real), int(symbol.imag)] for symbol in row] for row in data],
    }
    with open(os.path.join(args.out, f"{args.name}.params.json"), "w", encoding="ascii") as handle:
        json.dump(parameters, handle, indent=1)
        handle.write("\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
