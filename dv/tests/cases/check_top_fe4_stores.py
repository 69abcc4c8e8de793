#!/usr/bin/env python3
# ============================================================================
# check_top_fe4_stores.py  Store order of channels that share banks
# ============================================================================

import argparse
import sys

from check_top_fe4_logs import elf_symbols, model_options, read_stores, run_model

CHANNELS = 4
EXECUTE_TO_WRITEBACK = 2
SAMPLE_TO_JOB = 9


def symbol(path, wanted):
    symbols, _ = elf_symbols(path)
    if wanted not in symbols:
        raise ValueError(f"{path}: no symbol {wanted}")
    return symbols[wanted]


def job_samples(path, entry):
    """Cycles of the trigger samples of the jobs that start on time at entry."""
    samples = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 5 and int(fields[0], 16) == entry:
                samples.append(int(fields[4]) - EXECUTE_TO_WRITEBACK - SAMPLE_TO_JOB)
    return samples


def waited_samples(logs, pair, samples):
    """Samples stored by the higher channel of a pair one cycle after the
    lower one stored. Both are ready in the same cycles, so the higher one
    waited."""
    low, high = pair
    low_cycles = {store[0] for store in logs[low]}
    high_cycles = {store[0] for store in logs[high]}
    return sum(1 for cycle in samples if cycle in high_cycles and cycle - 1 in low_cycles)


def parse_range(text):
    low, _, high = text.partition(",")
    return int(low, 0), int(high, 0)


def check_delays(logs, args):
    """Every index once per channel inside the range, stored at the given
    offsets from channel 0's store."""
    delays = [int(value) for value in args.delays.split(",")]
    if len(delays) != CHANNELS or delays[0] != 0:
        print("stores: --delays needs four values, the first 0")
        return 2
    low, high = args.indices
    status = 0
    by_index = []
    for channel, stores in enumerate(logs):
        cycles = {}
        for cycle, index, *_ in stores:
            if not low <= index <= high:
                continue
            if index in cycles:
                print(f"stores: channel {channel} stores index {index:#x} in cycles {cycles[index]} and {cycle}")
                status = max(status, 1)
            cycles[index] = cycle
        by_index.append(cycles)

    # Offsets against channel 0
    common = set(by_index[0])
    for cycles in by_index[1:]:
        common &= set(cycles)
    bad = 0
    for index in sorted(common):
        first = by_index[0][index]
        seen = [by_index[channel][index] - first for channel in range(CHANNELS)]
        if seen != delays:
            bad += 1
            if bad <= 20:
                print(f"stores: index {index:#x} stored at offsets {seen} from cycle {first}, expected {delays}")
    print(f"stores: {len(common)} indices stored by all channels in {low:#x} to {high:#x}, {bad} off their offsets")
    if bad:
        status = max(status, 1)
    if len(common) < args.least:
        print(f"stores: expected at least {args.least} indices stored by all channels")
        status = max(status, 1)
    return status


def main():
    parser = argparse.ArgumentParser(description="Run the top-level model, then check the store order of channels that share banks.")
    parser.add_argument("--stores", required=True, help="prefix of the testbench's buffer write logs")
    parser.add_argument("--delays",
                        help="cycles after channel 0's store at which channels 0 to 3 store the same index, for example 0,1,2,3")
    parser.add_argument("--indices", type=parse_range, default=(0, (1 << 48) - 1), help="LOW,HIGH index range to check")
    parser.add_argument("--least", type=int, default=1, help="indices that all four channels must have stored in the range")
    parser.add_argument("--waits", help="LOW,HIGH channels of one bank that are ready in the same cycles")
    parser.add_argument("--commits", help="commit log, for the trigger samples of the jobs")
    parser.add_argument("--elf", help="linked program, for the job entry")
    parser.add_argument("--entry", default="job", help="symbol of the job entry")
    parser.add_argument("--least-waits", type=int, default=1, help="trigger samples that must have waited")
    parser.add_argument("model", nargs=argparse.REMAINDER, help="-- then the run_top.py options, run first")
    args = parser.parse_args()

    if args.delays is None and args.waits is None:
        parser.error("nothing to check: give --delays or --waits")
    if args.waits is not None and (args.commits is None or args.elf is None):
        parser.error("--waits needs --commits and --elf")
    status = run_model(model_options(args.model))
    try:
        logs = [read_stores(args.stores, channel) for channel in range(CHANNELS)]
    except (OSError, ValueError) as error:
        print(f"check_top_fe4_stores: {error}", file=sys.stderr)
        return max(status, 2)

    if args.waits is not None:
        try:
            pair = [int(value) for value in args.waits.split(",")]
            samples = job_samples(args.commits, symbol(args.elf, args.entry))
        except (OSError, ValueError) as error:
            print(f"check_top_fe4_stores: {error}", file=sys.stderr)
            return max(status, 2)
        waited = waited_samples(logs, pair, samples)
        print(f"stores: {len(samples)} jobs at {args.entry}, {waited} of their trigger samples waited behind channel {pair[0]}")
        if waited < args.least_waits:
            print(f"stores: expected at least {args.least_waits} trigger samples that waited")
            status = max(status, 1)
    if args.delays is not None:
        status = max(status, check_delays(logs, args))
    return status


if __name__ == "__main__":
    sys.exit(main())
