#!/usr/bin/env python3
# ============================================================================
# gen_top_uc3.py  Multipath search test, made from a seed
# ============================================================================

import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import uc_signals as uc  # noqa: E402

NAME = "top_uc3_search"

# ============================================================================
# Scenario
# ============================================================================

CODE_NUMBER = 16 * 77
CHIPS = 256
LAGS = 1024
LAGS_PER_OP = 64
BLOCK = 128
SUBSET = 64
PEAK = 2000
SIGNAL_BANKS = (0, 3)
OUTPUT_BANK = 1
SUBSET_BANK = 2
SIGNAL_ADDRESSES = (0x0002_0000, 0x0002_4000)
ZERO_ADDRESS = 0x0002_8000
SAVE_ADDRESS = 0x0004_0000

# Paths as (lag, amplitude); the first signal has two equal paths on adjacent lags
PATHS = (
    ((40, 1.0), (41, 1.0), (300, 0.6), (555, 0.45), (870, 0.8), (1000, 0.3)),
    ((12, 0.5), (200, 1.0), (201, 0.35), (640, 0.7), (641, 0.7), (1020, 0.4)),
)
NOISE = (0.25, 0.45)


def received(paths, noise, generator, chips):
    length = 4096
    signal = np.zeros(length, dtype=complex)
    for lag, amplitude in paths:
        phase = np.exp(2j * np.pi * generator.random())
        signal[lag:lag + CHIPS] += amplitude * phase * chips
    signal += noise * (generator.normal(size=length) + 1j * generator.normal(size=length))
    scale = PEAK / max(np.abs(signal.real).max(), np.abs(signal.imag).max())
    return np.round(signal.real * scale) + 1j * np.round(signal.imag * scale)


def correlation(samples, chips, lags):
    """Matched filter with i^-r of each chip, at lags 0 to lags - 1."""
    rotations = np.conj(chips) * (1 + 1j) / 2
    return np.array([(rotations * samples[lag:lag + CHIPS]).sum() for lag in range(lags)])


# ============================================================================
# Program
# ============================================================================


def context_lines(scrambling, offsets, contexts):
    """State writes that put context j at chip offsets[j] of the code."""
    lines = []
    for context, offset in zip(contexts, offsets):
        lines += [
            f"        li      t0, MBP_CGEN_CTX({context})",
            f"        li      t1, {scrambling.state_x(CODE_NUMBER, offset):#x}",
            "        sw      t1, 0x08(t0)",
            f"        li      t1, {scrambling.state_y(offset):#x}",
            "        sw      t1, 0x0C(t0)",
        ]
    return lines


def program(scrambling, shift):
    retired = 0
    lines = [
        "# " + "=" * 76,
        f"# {NAME}.S  Matched filter and peak search, made by gen_top_uc3.py",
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
        "# Two received signals in banks 0 and 3, zeros in the result banks 1 and 2",
    ]
    for bank in range(4):
        lines.append(f"        OWN     MBP_OWN_CLAIM, {bank}, 0, MBP_OWNER_DMA")
    lines.append("        DMA_RUN LOAD_LIST, 2")
    for bank in range(4):
        lines.append(f"        OWN     MBP_OWN_TRANSFER, {bank}, MBP_OWNER_DMA, MBP_OWNER_ALU")
    lines += ["", "# Every context runs the same code, Fibonacci forms, no OVSF"]
    for context in range(8):
        lines.append(
            f"        CONTEXT {context}, {uc.POLY_X:#x}, {uc.POLY_Y:#x}, 0, 0, 1, 1, {uc.MASK_Q_X:#x}, {uc.MASK_Q_Y:#x},"
            " 0, CG_GOLD + CG_FIB_A + CG_FIB_B")
    lines += [
        "        VCFG    CFG_CODE, 0",
        "        VCFG    CFG_CTXBASE, 0",
        "        li      a1, CONJ_CODES",
    ]

    # Broadcast: accumulator j of an operation takes chip n - 7 - 8j of the code
    staggered = [-7 - 8 * index for index in range(8)]
    for signal, bank in enumerate(SIGNAL_BANKS):
        lines += [
            "",
            f"# Broadcast matched filter of signal {signal}, 64 lags an operation",
            f"        li      t0, MBP_XBAR_RD_COUNT({bank})",
            "        sw      zero, 0(t0)",
            f"        VCFG    CFG_POST, POST({CHIPS}, {shift})",
            f"        li      a0, {CHIPS + LAGS_PER_OP - 1}",
        ]
        for operation in range(LAGS // LAGS_PER_OP):
            if retired:
                lines.append(f"        WAIT_RETIRED {retired}")
            lines += context_lines(scrambling, staggered, range(8))
            first = LAGS_PER_OP * operation
            lines += [
                f"        VCFG    CFG_A0, DESC0({first}, {bank}, LINEAR, 1)",
                f"        VCFG    CFG_S0, DESC0({LAGS * signal + first}, {OUTPUT_BANK}, LINEAR, 1)",
                "        VALU    OP_CORR, LM_BCAST + CS_COMP + CLR",
            ]
            retired += 1
        register = ("s2", "s5")[signal]
        lines += [
            f"        WAIT_RETIRED {retired}",
            f"        li      t0, MBP_XBAR_RD_COUNT({bank})",
            f"        lw      {register}, 0(t0)",
        ]

    # Plain bank-parallel: one lag's window an operation
    lines += [
        "",
        f"# Plain bank-parallel correlation of the first {SUBSET} lags of signal 0",
        f"        li      t0, MBP_XBAR_RD_COUNT({SIGNAL_BANKS[0]})",
        "        sw      zero, 0(t0)",
        f"        li      a0, {CHIPS}",
    ]
    for lag in range(SUBSET):
        lines.append(f"        WAIT_RETIRED {retired}")
        lines += context_lines(scrambling, [0], [0])
        lines += [
            f"        VCFG    CFG_A0, DESC0({lag}, {SIGNAL_BANKS[0]}, LINEAR, 1)",
            f"        VCFG    CFG_S0, DESC0({8 * lag}, {SUBSET_BANK}, LINEAR, 1)",
            "        VALU    OP_CORR, LM_ONE + CS_COMP + CLR",
        ]
        retired += 1
    lines += [
        f"        WAIT_RETIRED {retired}",
        f"        li      t0, MBP_XBAR_RD_COUNT({SIGNAL_BANKS[0]})",
        "        lw      s3, 0(t0)",
    ]

    # Staggered contexts: accumulator j takes chip n - j, eight lags an operation
    lines += [
        "",
        f"# Bank-parallel correlation with staggered contexts, eight lags an operation",
        f"        li      t0, MBP_XBAR_RD_COUNT({SIGNAL_BANKS[0]})",
        "        sw      zero, 0(t0)",
        f"        VCFG    CFG_POST, POST({CHIPS + 7}, {shift})",
        f"        li      a0, {CHIPS + 7}",
    ]
    for group in range(SUBSET // 8):
        lines.append(f"        WAIT_RETIRED {retired}")
        lines += context_lines(scrambling, [-index for index in range(8)], range(8))
        lines += [
            f"        VCFG    CFG_A0, DESC0({8 * group}, {SIGNAL_BANKS[0]}, LINEAR, 1)",
            f"        VCFG    CFG_S0, DESC0({8 * SUBSET + 8 * group}, {SUBSET_BANK}, LINEAR, 1)",
            "        VALU    OP_CORR, LM_ONE + CS_COMP + CLR",
        ]
        retired += 1
    lines += [
        f"        WAIT_RETIRED {retired}",
        f"        li      t0, MBP_XBAR_RD_COUNT({SIGNAL_BANKS[0]})",
        "        lw      s4, 0(t0)",
    ]

    # Peak search, eight blocks of each signal and then each whole signal
    lines += [
        "",
        "# Peak search on the MAC cluster",
        f"        OWN     MBP_OWN_TRANSFER, {OUTPUT_BANK}, MBP_OWNER_ALU, MBP_OWNER_MAC",
        "        li      a1, 0",
        f"        li      a0, {BLOCK}",
    ]
    searches = 0
    blocks = LAGS // BLOCK
    for signal in range(len(SIGNAL_BANKS)):
        for block in range(blocks):
            lines += [
                f"        VMCFG   CFG_A0, DESC0({LAGS * signal + BLOCK * block}, {OUTPUT_BANK}, LINEAR, 1)",
                "        VMAC    MOP_SEARCH, 0",
            ]
            searches += 1
        lines += [f"        WAIT_MAC_RETIRED {searches}", f"peak_loads_{signal}:"]
        lines += ["        li      t0, MBP_VMAC_RES_MAX", "        li      t2, MBP_VMAC_RES_INDEX"]
        for _ in range(blocks):
            lines += ["        lw      t1, 0(t0)", "        lw      t3, 0(t2)"]
    lines += [f"        li      a0, {LAGS}"]
    for signal in range(len(SIGNAL_BANKS)):
        lines += [
            f"        VMCFG   CFG_A0, DESC0({LAGS * signal}, {OUTPUT_BANK}, LINEAR, 1)",
            "        VMAC    MOP_SEARCH, 0",
        ]
        searches += 1
    lines += [f"        WAIT_MAC_RETIRED {searches}", "peak_loads_whole:",
              "        li      t0, MBP_VMAC_RES_MAX", "        li      t2, MBP_VMAC_RES_INDEX"]
    for _ in range(len(SIGNAL_BANKS)):
        lines += ["        lw      t1, 0(t0)", "        lw      t3, 0(t2)"]
    lines += [
        "        li      t0, MBP_VMAC_RES_STATUS",
        "        lw      t1, 0(t0)",
        "        EXPECT  t1, 0, 4",
        "",
        f"        OWN     MBP_OWN_TRANSFER, {OUTPUT_BANK}, MBP_OWNER_MAC, MBP_OWNER_DMA",
        f"        OWN     MBP_OWN_TRANSFER, {SUBSET_BANK}, MBP_OWNER_ALU, MBP_OWNER_DMA",
        "        DMA_RUN SAVE_LIST, 3",
        "        li      a0, 1",
        "        mv      ra, s0",
        "        ret",
    ]
    return "\n".join(lines) + "\n"


def setup(signals):
    descriptors = []
    loads = [(SIGNAL_ADDRESSES[0], 0), (ZERO_ADDRESS, 1), (ZERO_ADDRESS, 2), (SIGNAL_ADDRESSES[1], 3)]
    for index, (address, bank) in enumerate(loads):
        descriptor = {"address": f"{0x1000 + 16 * index:#x}", "system": f"{address:#x}", "bank": bank, "offset": 0,
                      "rows": 1024, "direction": "load"}
        if index + 1 < len(loads):
            descriptor["next"] = f"{0x1000 + 16 * (index + 1):#x}"
        else:
            descriptor["last"] = True
        descriptors.append(descriptor)
    descriptors += [
        {"address": "0x1100", "next": "0x1110", "system": f"{SAVE_ADDRESS:#x}", "bank": OUTPUT_BANK, "offset": 0,
         "rows": 2 * LAGS // 4, "direction": "save"},
        {"address": "0x1110", "system": f"{SAVE_ADDRESS + 0x4000:#x}", "bank": SUBSET_BANK, "offset": 0,
         "rows": 16 * SUBSET // 4, "direction": "save", "last": True},
    ]
    return {
        "comment": "Made by gen_top_uc3.py: two received bursts with several paths and noise",
        "samples": [{"address": f"{ZERO_ADDRESS:#x}", "count": 4096, "kind": "constant", "value": "0"}],
        "words": [{"address": f"{address:#x}", "values": [f"{word:#010x}" for word in uc.pack_words(samples)]}
                  for address, samples in zip(SIGNAL_ADDRESSES, signals)],
        "descriptors": descriptors,
    }


def main():
    parser = argparse.ArgumentParser(description="Write the multipath search program and its setup.")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--out", default=HERE)
    args = parser.parse_args()

    generator = np.random.default_rng(args.seed)
    scrambling = uc.Scrambling()
    chips = scrambling.chips(CODE_NUMBER, 0, CHIPS)
    signals = [received(paths, noise, generator, chips) for paths, noise in zip(PATHS, NOISE)]
    largest = max(np.abs(np.concatenate([value.real, value.imag])).max()
                  for value in (correlation(signal, chips, LAGS) for signal in signals))
    shift = max(0, int(np.ceil(np.log2(largest / 20000))))

    with open(os.path.join(args.out, f"{NAME}.S"), "w", encoding="ascii") as handle:
        handle.write(program(scrambling, shift))
    with open(os.path.join(args.out, f"{NAME}.mem.json"), "w", encoding="ascii") as handle:
        json.dump(setup(signals), handle, indent=1)
        handle.write("\n")
    parameters = {
        "comment": "Made by gen_top_uc3.py: scenario of the check",
        "seed": args.seed, "code_number": CODE_NUMBER, "chips": CHIPS, "lags": LAGS, "block": BLOCK,
        "subset": SUBSET, "shift": shift, "paths": [[list(path) for path in paths] for paths in PATHS],
        "signal_addresses": list(SIGNAL_ADDRESSES), "save_address": SAVE_ADDRESS,
    }
    with open(os.path.join(args.out, f"{NAME}.params.json"), "w", encoding="ascii") as handle:
        json.dump(parameters, handle, indent=1)
        handle.write("\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
