#!/usr/bin/env python3
# ============================================================================
# compare_commits.py  Compare two commit logs line by line
# ============================================================================

import argparse
import sys

SELF_LOOP = 0x0000006F
CONTEXT = 4
FIELDS = ("pc", "insn", "rd", "value", "addr", "data")


def read_log(path):
    commits = []
    with open(path, encoding="ascii") as log:
        for number, raw in enumerate(log, start=1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) not in (4, 6):
                raise ValueError(f"{path}:{number}: expected 4 or 6 fields, found {len(words)}")
            try:
                values = tuple(int(word, 16) for word in words)
            except ValueError:
                raise ValueError(f"{path}:{number}: not a hex number in '{line}'") from None
            commits.append((number, values))

    # The testbench may log a few turns of the final self loop
    while commits and commits[-1][1][1] == SELF_LOOP:
        commits.pop()
    return commits


def differs(left, right):
    """Names of the fields that differ; store fields count only where both logs have them."""
    width = min(len(left), len(right))
    return [FIELDS[k] for k in range(width) if left[k] != right[k]]


def show(label, commits, index):
    for k in range(max(0, index - CONTEXT), min(len(commits), index + 2)):
        number, values = commits[k]
        mark = ">" if k == index else " "
        text = " ".join(f"{value:02x}" if field == 2 else f"{value:08x}" for field, value in enumerate(values))
        print(f"  {mark} {label}:{number:<7d} {text}")


def main():
    parser = argparse.ArgumentParser(description="Compare two commit logs (PC INSN RD VALUE [ADDR DATA]).")
    parser.add_argument("expected", help="reference log, such as the ISA simulator's")
    parser.add_argument("actual", help="log under test, such as the controller's commit trace")
    args = parser.parse_args()

    try:
        expected = read_log(args.expected)
        actual = read_log(args.actual)
    except (OSError, ValueError) as error:
        print(f"compare_commits: {error}", file=sys.stderr)
        return 2

    for label, commits in (("expected", expected), ("actual", actual)):
        if not commits:
            print(f"compare_commits: the {label} log holds no commit", file=sys.stderr)
            return 1

    for index, (left, right) in enumerate(zip(expected, actual)):
        fields = differs(left[1], right[1])
        if fields:
            print(f"compare_commits: commit {index} differs in {', '.join(fields)}")
            show("expected", expected, index)
            show("actual  ", actual, index)
            return 1

    if len(expected) != len(actual):
        index = min(len(expected), len(actual))
        longer = "expected" if len(expected) > len(actual) else "actual"
        print(f"compare_commits: the {longer} log goes on after commit {index - 1}")
        show("expected", expected, index)
        show("actual  ", actual, index)
        return 1

    print(f"compare_commits: {len(expected)} commits match")
    return 0


if __name__ == "__main__":
    sys.exit(main())
