#!/usr/bin/env python3
# ============================================================================
# check_top_fe4_guard.py  Handler length against the interrupt guard bound
# ============================================================================

import argparse
import os
import subprocess
import sys

from check_top_fe4_logs import RUN_TOP, model_options

EXECUTE_TO_WRITEBACK = 2
INSN_MRET = 0x30200073
INSN_WFI = 0x10500073


def read_interrupts(path):
    cycles = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) >= 3 and fields[1] == "interrupt":
                cycles.append(int(fields[0]))
    return cycles


def read_commits(path):
    commits = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 5:
                commits.append((int(fields[1], 16), int(fields[4]) - EXECUTE_TO_WRITEBACK))
    return commits


def handler_lengths(interrupts, commits):
    """Cycles from each interrupt to the WFI that its MRET returns to, for
    the handlers that return to a WFI."""
    lengths = []
    position = 0
    for taken in interrupts:
        while position < len(commits) and commits[position][1] <= taken:
            position += 1
        scan = position
        while scan < len(commits) and commits[scan][0] != INSN_MRET:
            scan += 1
        if scan + 1 < len(commits) and commits[scan + 1][0] == INSN_WFI:
            lengths.append(commits[scan + 1][1] - taken)
    return lengths


def main():
    parser = argparse.ArgumentParser(description="Run the top-level model and check the handler length of every interrupt.")
    parser.add_argument("--elf", required=True, help="linked program")
    parser.add_argument("--work", required=True, help="folder for the model's event file")
    parser.add_argument("--spacing", type=int, required=True, help="shortest spacing s of the ready cycles, in cycles")
    parser.add_argument("--guard", type=int, required=True, help="EVT_GUARD of the program")
    parser.add_argument("--least", type=int, default=1, help="handlers that must return to a WFI")
    parser.add_argument("model", nargs=argparse.REMAINDER, help="-- then the run_top.py options")
    args = parser.parse_args()
    extra = model_options(args.model)

    events_path = os.path.join(args.work, "guard.events")
    commits_path = os.path.join(args.work, "guard.commits")
    command = [sys.executable, RUN_TOP, "--elf", args.elf, "--events", events_path]
    if "--out" in extra:
        commits_path = extra[extra.index("--out") + 1]
    else:
        command += ["--out", commits_path]
    status = subprocess.run(command + extra, check=False).returncode

    try:
        lengths = handler_lengths(read_interrupts(events_path), read_commits(commits_path))
    except (OSError, ValueError) as error:
        print(f"check_top_fe4_guard: {error}", file=sys.stderr)
        return 2

    bound = args.spacing * args.guard - 10
    if len(lengths) < args.least:
        print(f"guard: {len(lengths)} handlers return to a WFI, expected at least {args.least}")
        return max(status, 1)
    longest = max(lengths)
    print(f"guard: {len(lengths)} handlers return to a WFI in {min(lengths)} to {longest} cycles, bound {bound}")
    if longest != bound:
        print(f"guard: the longest handler takes {longest} cycles, the sweep needs exactly the bound")
        status = max(status, 1)
    return status


if __name__ == "__main__":
    sys.exit(main())
