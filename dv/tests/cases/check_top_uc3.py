#!/usr/bin/env python3
# ============================================================================
# check_top_uc3.py  Detected peaks and bank reads of the multipath search
# ============================================================================

import argparse
import json
import os
import re
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import uc_signals as uc  # noqa: E402
from gen_top_uc3 import correlation  # noqa: E402

READ_TARGET = 1 / 8
COUNT_REGISTERS = {"broadcast": 18, "broadcast_1": 21, "plain": 19, "staggered": 20}


def labels(listing):
    found = {}
    with open(listing, encoding="ascii") as handle:
        for line in handle:
            match = re.match(r"^([0-9a-f]+) <(\w+)>:", line)
            if match:
                found[match.group(2)] = int(match.group(1), 16)
    return found


def commits(path):
    rows = []
    with open(path, encoding="ascii") as log:
        for line in log:
            fields = line.split()
            if len(fields) == 5:
                rows.append((int(fields[0], 16), int(fields[1], 16), int(fields[2]), int(fields[3], 16)))
    return rows


def loads_after(rows, address, count):
    """Values of the first count loads from address on, in program order."""
    values = []
    for pc, insn, rd, value in rows:
        if pc >= address and insn & 0x7F == 0x03 and len(values) < count:
            values.append(value)
    return values


def last_value(rows, register):
    values = [value for _, insn, rd, value in rows if rd == register and insn & 0x7F == 0x03]
    return values[-1] if values else None


def compare_with_model(elf, setup, run):
    model = os.path.join(HERE, "..", "..", "model", "run_top.py")
    command = [sys.executable, model, "--elf", elf, "--setup", setup,
               "--measured-commits", os.path.join(run, "commit.log"), "--out", os.path.join(run, "commit.expected"),
               "--retire-alu", os.path.join(run, "retire_alu.expected"),
               "--retire-mac", os.path.join(run, "retire_mac.expected"),
               "--compare-commits", os.path.join(run, "commit.log"),
               "--compare-retire-alu", os.path.join(run, "retire_alu.log"),
               "--compare-retire-mac", os.path.join(run, "retire_mac.log")]
    return subprocess.run(command, check=False).returncode


def power(values):
    return values.real.astype(np.int64) ** 2 + values.imag.astype(np.int64) ** 2


def main():
    parser = argparse.ArgumentParser(description="Check the detected peaks and print the bank read figures.")
    parser.add_argument("--params", required=True)
    parser.add_argument("--setup", required=True)
    parser.add_argument("--sysmem", required=True, help="final system memory image")
    parser.add_argument("--commits", required=True, help="commit log of the run")
    parser.add_argument("--elf", required=True)
    parser.add_argument("--run", help="folder of the run's logs, to run the model's comparison first")
    args = parser.parse_args()

    failures = []
    if args.run and compare_with_model(args.elf, args.setup, args.run) != 0:
        failures.append("the run differs from the model")

    with open(args.params, encoding="utf-8") as handle:
        parameters = json.load(handle)
    chips_count = parameters["chips"]
    lags = parameters["lags"]
    block = parameters["block"]
    subset = parameters["subset"]
    blocks = lags // block
    scale = 1 << parameters["shift"]
    chips = uc.Scrambling().chips(parameters["code_number"], 0, chips_count)
    rows = commits(args.commits)
    found = labels(os.path.splitext(args.elf)[0] + ".dis")
    save = parameters["save_address"]
    outputs = uc.read_sysmem(args.sysmem, save, 2 * lags)
    subset_words = uc.read_sysmem(args.sysmem, save + 0x4000, 9 * subset)
    if None in outputs or None in subset_words:
        print("check_top_uc3: the saved correlations are missing")
        return 1

    whole = loads_after(rows, found["peak_loads_whole"], 4)
    for signal, address in enumerate(parameters["signal_addresses"]):
        samples = uc.unpack_words(uc.setup_words(args.setup, address, 4096))
        floating = correlation(samples, chips, lags) / scale
        fixed = uc.unpack_words(outputs[signal * lags:(signal + 1) * lags])
        fixed_power = power(fixed)
        float_power = np.abs(floating) ** 2
        # A part rounds by at most 1/2, so a power moves by at most |I| + |Q| + 1/2
        tolerance = np.abs(floating.real) + np.abs(floating.imag) + 0.5
        if np.max(np.maximum(np.abs(fixed.real - floating.real), np.abs(fixed.imag - floating.imag))) > 0.5:
            failures.append(f"signal {signal}: a correlation differs from the floating-point one by more than 1/2")

        searched = loads_after(rows, found[f"peak_loads_{signal}"], 2 * blocks)
        path_lags = [lag for lag, _ in parameters["paths"][signal]]
        print(f"signal {signal}: paths at lags {path_lags}")
        for index in range(blocks):
            span = slice(block * index, block * (index + 1))
            expected = int(np.argmax(fixed_power[span]))
            maximum, found_index = searched[2 * index], searched[2 * index + 1]
            detected = block * index + found_index
            best = block * index + int(np.argmax(float_power[span]))
            near = float_power[best] - float_power[detected] <= tolerance[best] + tolerance[detected]
            print(f"  block {index}: SEARCH lag {detected} power {maximum}, numpy argmax lag {block * index + expected}"
                  f" power {fixed_power[block * index + expected]}, floating-point argmax lag {best}"
                  + ("" if best == detected else " (within rounding)" if near else " (differs)"))
            if found_index != expected or maximum != fixed_power[block * index + expected]:
                failures.append(f"signal {signal} block {index}: SEARCH disagrees with numpy argmax")
            if not near:
                failures.append(f"signal {signal} block {index}: peak differs from the floating-point argmax")
        overall = int(np.argmax(fixed_power))
        print(f"  whole signal: SEARCH lag {whole[2 * signal + 1]}, numpy argmax lag {overall}")
        if whole[2 * signal + 1] != overall or whole[2 * signal] != fixed_power[overall]:
            failures.append(f"signal {signal}: SEARCH over all lags disagrees with numpy argmax")

        if signal == 0:
            plain = uc.unpack_words([subset_words[8 * lag] for lag in range(subset)])
            if (plain != fixed[:subset]).any():
                failures.append("plain bank-parallel correlations differ from the broadcast ones")

    # Bank reads per output
    counts = {name: last_value(rows, register) for name, register in COUNT_REGISTERS.items()}
    broadcast = counts["broadcast"] / lags
    plain = counts["plain"] / subset
    staggered = counts["staggered"] / subset
    expected_ratio = (chips_count + 63) / (8 * (chips_count + 7))
    print(f"bank reads per output: broadcast {broadcast:.3f} ({counts['broadcast']} reads, {lags} lags), "
          f"plain bank-parallel {plain:.3f} ({counts['plain']} reads, {subset} lags), "
          f"staggered contexts {staggered:.3f} ({counts['staggered']} reads, {subset} lags)")
    print(f"broadcast / plain = {broadcast / plain:.4f} (target at most {READ_TARGET:.4f})")
    print(f"broadcast / staggered = {broadcast / staggered:.4f} (expected (N+63)/(8(N+7)) = {expected_ratio:.4f}"
          f" for N = {chips_count})")
    if broadcast > READ_TARGET * plain:
        failures.append("broadcast reads per output above 1/8 of the plain bank-parallel figure")

    for failure in failures:
        print(f"check_top_uc3: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
