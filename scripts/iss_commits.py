#!/usr/bin/env python3
# ============================================================================
# iss_commits.py  Commit log of a program on Spike
# ============================================================================
"""Write the commit log of a program run on Spike.

The program is the second link of build_program.py, whose code is moved up
by the link offset because Spike keeps its debug module and boot ROM where
the ITCM lies. Data stays in the DTCM at its own address. The offset is
taken off every PC and store address, so the log reads as if the program
ran at its own addresses. Register values and store data keep it, because
a code address there cannot be told from a number; compare_commits.py
--link-offset accepts either. The run ends after the program's store to
the mailbox.
"""

import argparse
import os
import re
import subprocess
import sys

LINK_OFFSET = 0x8000_0000
LINK_WINDOW = 0x1_0000
DTCM_BASE = 0x0001_0000
DTCM_BYTES = 0x2000
REGISTER_BASE = 0x0002_0000
REGISTER_BYTES = 0x1_0000
MAILBOX_ADDR = 0x0002_8010

OPCODE_STORE = 0x23
STORE_MASK = {0: 0xFF, 1: 0xFFFF, 2: 0xFFFFFFFF}

COMMIT_LINE = re.compile(r"^core\s+\d+:\s+\d\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")
REG_WRITE = re.compile(r"\bx(\d+)\s+0x([0-9a-f]+)")
MEM_ACCESS = re.compile(r"\bmem\s+0x([0-9a-f]+)(?:\s+0x([0-9a-f]+))?")


def simulator_command(elf):
    memories = ",".join(
        f"{base:#x}:{size:#x}"
        for base, size in ((DTCM_BASE, DTCM_BYTES), (REGISTER_BASE, REGISTER_BYTES), (LINK_OFFSET, LINK_WINDOW))
    )
    return ["spike", "--isa=rv32im", "--priv=m", f"-m{memories}", "--log-commits", elf]


def local(address):
    """An address inside the moved memories, at its place in the block."""
    if LINK_OFFSET <= address < LINK_OFFSET + LINK_WINDOW:
        return address - LINK_OFFSET
    return address


def commit_line(pc, insn, rd, value, store=None):
    line = f"{pc:08x} {insn:08x} {rd:02x} {value:08x}"
    if store is not None:
        line += f" {store[0]:08x} {store[1]:08x}"
    return line


def commits(stream):
    """Yield (pc, insn, rd, value, store) for each commit of the program."""
    for raw in stream:
        match = COMMIT_LINE.match(raw.strip())
        if not match:
            continue
        pc = int(match.group(1), 16)
        insn = int(match.group(2), 16)
        rest = match.group(3)

        # The boot ROM runs first and jumps to the entry point
        if pc < LINK_OFFSET:
            continue

        rd, value = 0, 0
        write = REG_WRITE.search(rest)
        if write and int(write.group(1)) != 0:
            rd, value = int(write.group(1)), int(write.group(2), 16)

        store = None
        access = MEM_ACCESS.search(rest)
        if (insn & 0x7F) == OPCODE_STORE and access and access.group(2):
            mask = STORE_MASK.get((insn >> 12) & 0x7, 0xFFFFFFFF)
            store = (local(int(access.group(1), 16)), int(access.group(2), 16) & mask)
        yield local(pc), insn, rd, value, store


def run(elf, out, max_insns, timeout):
    command = simulator_command(elf)
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=timeout, check=False)
    except subprocess.TimeoutExpired:
        return 0, None, f"no end after {timeout} s"

    count = 0
    for pc, insn, rd, value, store in commits(result.stderr.splitlines()):
        out.write(commit_line(pc, insn, rd, value, store) + "\n")
        count += 1
        if store is not None and store[0] == MAILBOX_ADDR:
            return count, store[1], None
        if count >= max_insns:
            return count, None, f"more than {max_insns} instructions"

    tail = "; ".join(result.stderr.strip().splitlines()[-3:])
    return count, None, f"no mailbox store, exit {result.returncode}: {tail}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("elf", help="second link of the program, from build_program.py")
    parser.add_argument("log", help="commit log to write")
    parser.add_argument("--max-insns", type=int, default=1_000_000)
    parser.add_argument("--timeout", type=float, default=120.0)
    args = parser.parse_args()

    if not os.path.isfile(args.elf):
        print(f"iss_commits: no such program: {args.elf}", file=sys.stderr)
        return 2

    with open(args.log, "w", encoding="ascii") as out:
        try:
            count, mailbox, problem = run(args.elf, out, args.max_insns, args.timeout)
        except FileNotFoundError as error:
            print(f"iss_commits: cannot start Spike: {error}", file=sys.stderr)
            return 2

    if problem is not None:
        print(f"iss_commits: {args.elf}: {problem} after {count} commits", file=sys.stderr)
        return 1
    print(f"iss_commits: {count} commits, mailbox {mailbox:08x}, log {args.log}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
