#!/usr/bin/env python3
# ============================================================================
# check_top_uc2.py  Combined symbols against a floating-point rake receiver
# ============================================================================

import argparse
import json
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import uc_signals as uc  # noqa: E402

BUSY_TARGET = 0.90
DESPREAD_ERROR = 0.5
FULL_SCALE = 32767


def floating_point(parameters, samples):
    """Despread symbols, channel estimates and combined symbols without any rounding."""
    spread = parameters["spread"]
    symbols = parameters["symbols"]
    chips = spread * symbols
    scrambling = uc.Scrambling()
    fingers = parameters["fingers"]
    despread = np.zeros((len(fingers), 3, symbols), dtype=complex)
    for index, (cell, _, delay) in enumerate(fingers):
        gold = scrambling.chips(parameters["cells"][cell], 0, chips)
        window = samples[delay:delay + chips]
        for code, number in enumerate(parameters["ovsf"]):
            spreading = gold * np.tile(uc.ovsf_row(number, spread), symbols)
            # i^-r of the chip (1 + i) i^r is its conjugate times (1 + i) / 2
            rotated = np.conj(spreading) * (1 + 1j) / 2 * window
            despread[index, code] = rotated.reshape(symbols, spread).sum(axis=1)
    despread /= 1 << parameters["despread_shift"]
    estimate = despread[:, 0].sum(axis=1) / (1 << parameters["estimate_shift"])
    scale = 1 << (parameters["product_shift"] + parameters["combine_shift"])
    combined = (despread[:, 1:] * np.conj(estimate)[:, None, None]).sum(axis=0) / scale
    return despread, estimate, combined


def estimate_error(parameters):
    """A mean of S rounded pilots, rounded once more."""
    return 0.5 + parameters["symbols"] * DESPREAD_ERROR / (1 << parameters["estimate_shift"])


def combined_bound(parameters, despread, estimate):
    """Largest error per part of each combined symbol, from the rounding steps of the fixed-point path."""
    product_shift = parameters["product_shift"]
    combine_shift = parameters["combine_shift"]
    fingers = len(parameters["fingers"])
    data = despread[:, 1:]
    spread_h = np.abs(estimate.real) + np.abs(estimate.imag)
    spread_d = np.abs(data.real) + np.abs(data.imag)
    error_h = estimate_error(parameters)
    products = (DESPREAD_ERROR * spread_h[:, None, None] + error_h * spread_d
                + 2 * DESPREAD_ERROR * error_h).sum(axis=0)
    floors = fingers * (1 - 2.0 ** -product_shift)
    return 0.5 + (floors + products / (1 << product_shift)) / (1 << combine_shift)


def busy_figure(path):
    with open(path, encoding="ascii") as log:
        cycles = [int(line) for line in log if line.strip()]
    if not cycles:
        raise ValueError(f"{path}: no ALU step")
    return len(set(cycles)), cycles[-1] - cycles[0] + 1


def compare_with_model(elf, setup, run):
    """The model's commit, retire and memory comparison of the run, as for every top-level test."""
    model = os.path.join(HERE, "..", "..", "model", "run_top.py")
    command = [sys.executable, model, "--elf", elf, "--setup", setup,
               "--measured-commits", os.path.join(run, "commit.log"), "--out", os.path.join(run, "commit.expected"),
               "--retire-alu", os.path.join(run, "retire_alu.expected"),
               "--retire-mac", os.path.join(run, "retire_mac.expected"),
               "--compare-commits", os.path.join(run, "commit.log"),
               "--compare-retire-alu", os.path.join(run, "retire_alu.log"),
               "--compare-retire-mac", os.path.join(run, "retire_mac.log")]
    return subprocess.run(command, check=False).returncode


def part_error(fixed, floating):
    return np.maximum(np.abs(fixed.real - floating.real), np.abs(fixed.imag - floating.imag))


def main():
    parser = argparse.ArgumentParser(description="Check the combined symbols and the ALU cluster's busy figure.")
    parser.add_argument("--params", required=True)
    parser.add_argument("--setup", required=True)
    parser.add_argument("--sysmem", required=True, help="final system memory image")
    parser.add_argument("--alu-steps", help="cycles with an ALU read step, from the testbench")
    parser.add_argument("--elf", help="program, to run the model's comparison of the logs in --run first")
    parser.add_argument("--run", help="folder of the run's logs")
    args = parser.parse_args()

    failures = []
    if args.elf and compare_with_model(args.elf, args.setup, args.run) != 0:
        failures.append("the run differs from the model")

    with open(args.params, encoding="utf-8") as handle:
        parameters = json.load(handle)
    samples = uc.unpack_words(uc.setup_words(args.setup, parameters["sample_address"], 4096))
    despread, estimate, combined = floating_point(parameters, samples)
    fingers = len(parameters["fingers"])
    symbols = parameters["symbols"]
    stride = parameters["finger_stride"]
    save = parameters["save_address"]

    words = uc.read_sysmem(args.sysmem, save, fingers * stride)
    words_h = uc.read_sysmem(args.sysmem, save + 0x4000, fingers)
    words_y = uc.read_sysmem(args.sysmem, save + 0x8000, 2 * symbols)
    if None in words_h or None in words_y:
        print("check_top_uc2: the saved estimates or combined symbols are missing")
        return 1
    offsets = np.array([[[stride * finger + 8 * symbol + code for symbol in range(symbols)] for code in range(3)]
                        for finger in range(fingers)])
    fixed_d = uc.unpack_words([words[offset] for offset in offsets.ravel()]).reshape(offsets.shape)
    fixed_h = uc.unpack_words(words_h)
    fixed_y = uc.unpack_words(words_y).reshape(2, symbols)

    error_d = part_error(fixed_d, despread).max()
    error_h = part_error(fixed_h, estimate).max()
    error_y = part_error(fixed_y, combined)
    bound = combined_bound(parameters, despread, estimate)
    print(f"despread symbols: largest error {error_d:.3f} LSB, bound {DESPREAD_ERROR}")
    print(f"channel estimates: largest error {error_h:.3f} LSB, bound {estimate_error(parameters)}")
    print(f"combined symbols: largest error {error_y.max():.3f} LSB, bound {bound.min():.2f} to {bound.max():.2f} LSB,"
          f" largest part {np.abs(np.concatenate([combined.real, combined.imag])).max():.0f}")
    if error_d > DESPREAD_ERROR:
        failures.append("despread symbols outside their bound")
    if error_h > estimate_error(parameters):
        failures.append("channel estimates outside their bound")
    if (error_y > bound).any():
        worst = np.unravel_index(np.argmax(error_y - bound), bound.shape)
        failures.append(f"combined symbol {worst} off by {error_y[worst]:.3f} LSB, bound {bound[worst]:.3f}")
    if (np.abs(fixed_y.real) >= FULL_SCALE).any() or (np.abs(fixed_y.imag) >= FULL_SCALE).any():
        failures.append("a combined symbol saturated, so the bound does not apply")

    sent = np.array(parameters["data"])
    decided = np.stack([np.sign(fixed_y.real), np.sign(fixed_y.imag)], axis=-1)
    print(f"QPSK decisions: {int((decided != sent).sum())} of {sent.size} bits differ from the sent data")

    if args.alu_steps:
        busy, cycles = busy_figure(args.alu_steps)
        print(f"ALU cluster busy in the despreading phase: {busy} of {cycles} cycles, {100 * busy / cycles:.1f} %"
              f" (target at least {100 * BUSY_TARGET:.0f} %)")
        if busy < BUSY_TARGET * cycles:
            failures.append("ALU cluster busy below target")

    for failure in failures:
        print(f"check_top_uc2: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
