#!/usr/bin/env python3
# ============================================================================
# check_fft4.py  SQNR and cycles of the radix-4 transform tests
# ============================================================================

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mbp_model import cmac  # noqa: E402
from mbp_model.dma import read_rows  # noqa: E402
from run_top import build_memory, number  # noqa: E402

SQNR_TARGET_DB = 55.0
TARGET_POINTS = 1024


def words_at(rows, address, count):
    words = []
    for index in range(count):
        byte = address + 4 * index
        row = rows.get(byte // 16)
        if row is None:
            raise ValueError(f"no data at system address {byte:#x}")
        words.append((row >> (32 * ((byte >> 2) & 3))) & 0xFFFF_FFFF)
    return words


def complex_samples(words):
    in_phase, quadrature = cmac.split_words(words)
    return in_phase + 1j * quadrature


def sqnr_db(measured, reference):
    noise = np.sum(np.abs(measured - reference) ** 2)
    signal = np.sum(np.abs(reference) ** 2)
    return float("inf") if noise == 0 else float(10 * np.log10(signal / noise))


def retire_cycles(path):
    with open(path, encoding="ascii") as log:
        return sorted(int(line.split()[0]) for line in log if line.strip())


def budget(points):
    """Stage and reorder cycles of one transform, without the pipeline fill."""
    return len(cmac.stage_plan(points)) * points // 4 + points


def plan_text(points):
    return " + ".join(f"BFLY{'4' if radix == 4 else ''} s{stage}" for radix, stage in cmac.stage_plan(points))


# ============================================================================
# Checks
# ============================================================================


def check_transforms(transforms, inputs, outputs):
    """Print the SQNR of every transform; return the failures and the 1024-point minima."""
    failures = []
    minima = {}
    forward_inputs = {}
    for spec in transforms:
        name = spec["name"]
        points = number(spec["points"])
        half = points // 2
        measured = complex_samples(words_at(outputs, number(spec["output"]), points))

        if "inverse_of" in spec:
            # Inverse of a forward result: compare with the forward input scaled by 1/N
            source = forward_inputs[spec["inverse_of"]]
            reference = source / points
            error = measured - reference
            worst = max(np.max(np.abs(error.real)), np.max(np.abs(error.imag)))
            rms = float(np.sqrt(np.mean(np.abs(error) ** 2)))
            print(f"{name}: inverse of {spec['inverse_of']}, {points} points, error against the input / {points}: "
                  f"largest {worst:.2f} LSB per part, rms {rms:.3f} LSB, SQNR {sqnr_db(measured, reference):.2f} dB")
            continue

        words = words_at(inputs, number(spec["first"]), half) + words_at(inputs, number(spec["second"]), half)
        samples = complex_samples(words)
        forward_inputs[name] = samples
        reference = np.fft.fft(samples) / points
        radix4 = sqnr_db(measured, reference)
        in_phase, quadrature = cmac.split_words(cmac.fft_stages(words))
        radix2 = sqnr_db(in_phase + 1j * quadrature, reference)
        print(f"{name}: {points} points ({plan_text(points)}), SQNR {radix4:.2f} dB, radix-2 model {radix2:.2f} dB")
        low = minima.setdefault(points, [radix4, radix2])
        low[0], low[1] = min(low[0], radix4), min(low[1], radix2)
        if points == TARGET_POINTS and radix4 < SQNR_TARGET_DB:
            failures.append(f"{name}: SQNR {radix4:.2f} dB is below {SQNR_TARGET_DB:.0f} dB")

    for points, (radix4, radix2) in sorted(minima.items()):
        target = f", target {SQNR_TARGET_DB:.0f} dB" if points == TARGET_POINTS else ""
        print(f"minimum SQNR at {points} points: {radix4:.2f} dB, radix-2 model {radix2:.2f} dB on the same inputs{target}")
    return failures


def check_cycles(transforms, retires):
    """Print the cycles of every transform from the MAC retire log."""
    failures = []
    for spec in transforms:
        if "ops" not in spec:
            continue
        first, ops = number(spec["first_op"]), number(spec["ops"])
        if first + ops > len(retires):
            failures.append(f"{spec['name']}: {len(retires)} MAC retires, expected at least {first + ops}")
            continue
        end = retires[first + ops - 1]
        points = number(spec["points"])
        if first == 0:
            span, since = end - retires[0], "its first retire"
        else:
            span, since = end - retires[first - 1], "the previous retire"
        print(f"{spec['name']}: {span} cycles from {since} to its last retire, "
              f"budget {budget(points)} ({len(cmac.stage_plan(points))} x {points // 4} + {points}) plus fill")
    return failures


def main():
    parser = argparse.ArgumentParser(description="SQNR against numpy.fft and cycles of the radix-4 transform tests.")
    parser.add_argument("--setup", required=True, help="setup file of the test, with its transforms list")
    parser.add_argument("--sample-seed", type=int, help="test seed of the run")
    parser.add_argument("--sysmem", required=True, help="final system memory image")
    parser.add_argument("--retire-mac", help="MAC retire log")
    args = parser.parse_args()

    try:
        with open(args.setup, encoding="utf-8") as handle:
            setup = json.load(handle)
        transforms = setup["transforms"]
        inputs = build_memory(setup, None, args.sample_seed).rows
        outputs = read_rows(args.sysmem)
        retires = retire_cycles(args.retire_mac) if args.retire_mac else []
        failures = check_transforms(transforms, inputs, outputs)
        if args.retire_mac:
            failures += check_cycles(transforms, retires)
    except (OSError, ValueError, KeyError) as error:
        print(f"check_fft4: {error}", file=sys.stderr)
        return 2

    for failure in failures:
        print(f"check_fft4: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
