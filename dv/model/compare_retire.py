#!/usr/bin/env python3
# ============================================================================
# compare_retire.py  Compare a measured retire log with the prediction
# ============================================================================

import argparse
import sys


class LogError(Exception):
    pass


def read_log(path):
    lines = []
    try:
        with open(path, encoding="ascii") as log:
            for number, raw in enumerate(log, start=1):
                fields = raw.split()
                if not fields:
                    continue
                if len(fields) != 2:
                    raise LogError(f"{path}:{number}: expected CYCLE PC, found '{raw.strip()}'")
                try:
                    lines.append((int(fields[0], 10), int(fields[1], 16)))
                except ValueError:
                    raise LogError(f"{path}:{number}: cannot read '{raw.strip()}'") from None
    except (OSError, UnicodeDecodeError) as error:
        raise LogError(f"{path}: {error}") from None
    if not lines:
        raise LogError(f"{path}: no retire lines")
    return lines


def main():
    parser = argparse.ArgumentParser(description="Compare retire lines (CYCLE PC) of one cluster with the prediction.")
    parser.add_argument("expected", help="retire lines predicted by the model")
    parser.add_argument("measured", help="retire lines written by the bound monitor")
    parser.add_argument("--label", default="retire", help="name printed with every mismatch")
    args = parser.parse_args()

    try:
        expected = read_log(args.expected)
        measured = read_log(args.measured)
    except LogError as error:
        print(f"compare_retire: {error}", file=sys.stderr)
        return 2

    # Two operations can retire in one cycle, in either order in the log
    expected.sort()
    measured.sort()

    mismatches = []
    for index in range(max(len(expected), len(measured))):
        want = expected[index] if index < len(expected) else None
        got = measured[index] if index < len(measured) else None
        if want == got:
            continue
        if want is None:
            mismatches.append(f"#{index}: extra retire at cycle {got[0]} pc {got[1]:08x}")
        elif got is None:
            mismatches.append(f"#{index}: missing retire, expected cycle {want[0]} pc {want[1]:08x}")
        else:
            mismatches.append(
                f"#{index}: expected cycle {want[0]} pc {want[1]:08x}, got cycle {got[0]} pc {got[1]:08x}"
                f" ({got[0] - want[0]:+d} cycles)"
            )

    for line in mismatches:
        print(f"{args.label} {line}")
    print(f"compare_retire: {len(expected)} expected, {len(measured)} measured, {len(mismatches)} mismatches")
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
