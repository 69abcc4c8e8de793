#!/usr/bin/env python3
# ============================================================================
# check_fft.py  SQNR and cycles of the 1024-point transform test
# ============================================================================

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mbp_model.dma import read_rows  # noqa: E402
from run_top import build_memory  # noqa: E402

POINTS = 1024
HALF = POINTS // 2
STAGES = 10
OPS_PER_TRANSFORM = 2 * STAGES + 2
SQNR_TARGET_DB = 55.0
CYCLE_BUDGET = STAGES * POINTS // 4 + POINTS

# First BFLY of a transform: 128 steps, so it retires 9 + 128 cycles after its start
FIRST_RETIRE_AFTER_START = 9 + POINTS // 8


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
    words = np.asarray(words, dtype=np.int64)
    in_phase = (words >> 16) & 0xFFFF
    quadrature = words & 0xFFFF
    in_phase = np.where(in_phase >= 0x8000, in_phase - 0x10000, in_phase)
    quadrature = np.where(quadrature >= 0x8000, quadrature - 0x10000, quadrature)
    return in_phase + 1j * quadrature


def retire_cycles(path):
    with open(path, encoding="ascii") as log:
        return sorted(int(line.split()[0]) for line in log if line.strip())


def main():
    parser = argparse.ArgumentParser(description="SQNR against numpy.fft and cycles per transform.")
    parser.add_argument("--setup", required=True, help="setup file of the test")
    parser.add_argument("--sample-seed", type=int, help="test seed of the run")
    parser.add_argument("--sysmem", required=True, help="final system memory image")
    parser.add_argument("--retire-mac", help="MAC retire log")
    parser.add_argument("--transforms", type=int, default=8)
    parser.add_argument("--input", type=lambda text: int(text, 0), default=0x20000, help="address of the first halves")
    parser.add_argument("--output", type=lambda text: int(text, 0), default=0x40000, help="address of the outputs")
    args = parser.parse_args()

    try:
        with open(args.setup, encoding="utf-8") as handle:
            setup = json.load(handle)
        inputs = build_memory(setup, None, args.sample_seed).rows
        outputs = read_rows(args.sysmem)
        retires = retire_cycles(args.retire_mac) if args.retire_mac else []
    except (OSError, ValueError, KeyError) as error:
        print(f"check_fft: {error}", file=sys.stderr)
        return 2

    # SQNR of every transform against numpy.fft scaled by 1/1024
    results = []
    for transform in range(args.transforms):
        try:
            first = words_at(inputs, args.input + 4 * HALF * transform, HALF)
            second = words_at(inputs, args.input + 0x4000 + 4 * HALF * transform, HALF)
            measured = complex_samples(words_at(outputs, args.output + 4 * POINTS * transform, POINTS))
        except ValueError as error:
            print(f"check_fft: transform {transform}: {error}", file=sys.stderr)
            return 1
        reference = np.fft.fft(complex_samples(first + second)) / POINTS
        noise = np.sum(np.abs(measured - reference) ** 2)
        signal = np.sum(np.abs(reference) ** 2)
        sqnr = float("inf") if noise == 0 else 10 * np.log10(signal / noise)
        results.append(sqnr)
        print(f"transform {transform}: SQNR {sqnr:.2f} dB")
    worst = min(results)
    print(f"minimum SQNR {worst:.2f} dB over {len(results)} transforms, target {SQNR_TARGET_DB:.0f} dB")

    # Cycles per transform from the retire log
    if retires:
        expected = OPS_PER_TRANSFORM * args.transforms
        if len(retires) < expected:
            print(f"check_fft: {len(retires)} MAC retires, expected {expected}", file=sys.stderr)
            return 1
        ends = [retires[OPS_PER_TRANSFORM * (index + 1) - 1] for index in range(args.transforms)]
        first_span = ends[0] - (retires[0] - FIRST_RETIRE_AFTER_START)
        steady = [later - earlier for earlier, later in zip(ends, ends[1:])]
        print(f"cycles per transform: first {first_span} from its first start, then {min(steady)} to {max(steady)}, "
              f"budget {CYCLE_BUDGET} (10 x 256 + 1024) plus the pipeline fill of each operation")

    if worst < SQNR_TARGET_DB:
        print(f"check_fft: SQNR {worst:.2f} dB is below {SQNR_TARGET_DB:.0f} dB", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
