#!/usr/bin/env python3
# ============================================================================
# compare_trace.py  Compare an RTL commit trace with the model
# ============================================================================

import argparse
import sys

SELF_LOOP = 0x0000_006F
FIELDS = ("pc", "insn", "rd", "value", "cycle")


class TraceError(Exception):
    pass


def unknown_or_hex(word):
    """A value with X or Z bits stays text, so it differs from every number."""
    if set(word.lower()) - set("0123456789abcdefxz"):
        raise ValueError(word)
    return int(word, 16) if set(word.lower()) <= set("0123456789abcdef") else word.lower()


def read_trace(path):
    commits = []
    with open(path, encoding="ascii", errors="replace") as trace:
        for number, raw in enumerate(trace, start=1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) != 5:
                raise TraceError(f"{path}:{number}: expected PC INSN RD VALUE CYCLE, found '{line}'")
            try:
                values = (int(words[0], 16), int(words[1], 16), int(words[2], 10), unknown_or_hex(words[3]), int(words[4], 10))
            except ValueError:
                raise TraceError(f"{path}:{number}: cannot read '{line}'") from None
            commits.append((number, values))

    # Turns of the final self loop depend on when the testbench stops
    while commits and commits[-1][1][1] == SELF_LOOP:
        commits.pop()
    if not commits:
        raise TraceError(f"{path}: no commits")
    return commits


def show(values):
    pc, insn, rd, value, cycle = values
    value = value if isinstance(value, str) else f"{value:08x}"
    return f"{pc:08x} {insn:08x} {rd:2d} {value} {cycle}"


def main():
    parser = argparse.ArgumentParser(description="Compare a commit trace with the model's prediction.")
    parser.add_argument("expected", help="trace written by run_ctl.py")
    parser.add_argument("actual", help="trace written by the controller's monitor")
    args = parser.parse_args()

    try:
        expected = read_trace(args.expected)
        actual = read_trace(args.actual)
    except (OSError, TraceError) as error:
        print(f"compare_trace: {error}", file=sys.stderr)
        return 2

    mismatches = []
    for index, ((_, want), (_, got)) in enumerate(zip(expected, actual)):
        fields = [FIELDS[k] for k in range(len(FIELDS)) if want[k] != got[k]]
        if fields:
            mismatches.append((index, fields, want, got))

    for index, fields, want, got in mismatches:
        delta = got[4] - want[4]
        print(f"commit {index + 1}: {', '.join(fields)} differ (cycle {delta:+d})")
        print(f"  expected {show(want)}")
        print(f"  actual   {show(got)}")
    if len(expected) != len(actual):
        print(f"length: expected {len(expected)} commits, actual {len(actual)}")
        longer = expected if len(expected) > len(actual) else actual
        label = "missing" if longer is expected else "extra"
        print(f"  first {label}: {show(longer[min(len(expected), len(actual))][1])}")

    failed = bool(mismatches) or len(expected) != len(actual)
    print(f"compare_trace: {min(len(expected), len(actual))} commits compared, {len(mismatches)} mismatches"
          + ("" if len(expected) == len(actual) else ", lengths differ"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
