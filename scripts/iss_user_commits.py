#!/usr/bin/env python3
# ============================================================================
# iss_user_commits.py  Commit log of a program on QEMU in user mode
# ============================================================================
"""Write the commit log of a program run on QEMU in user mode.

This reference is kept for programs whose data depends on the PC, such as
the random programs' AUIPC results, because the ISA reference proper runs a
second link at another address. QEMU runs the first link unchanged. It has
no machine mode, so such programs must avoid CSRs and traps. QEMU dumps the
register file before every instruction, so each register write is read off
the next dump. The register page is not mapped there, so the program's
store to the mailbox faults and ends the run. That store is written as the
last commit.
"""

import argparse
import os
import re
import subprocess
import sys
import time

MAILBOX_ADDR = 0x00028010
SELF_LOOP = 0x0000006F

# ============================================================================
# Decode
# ============================================================================

OPCODE_LOAD = 0x03
OPCODE_OP_IMM = 0x13
OPCODE_AUIPC = 0x17
OPCODE_STORE = 0x23
OPCODE_OP = 0x33
OPCODE_LUI = 0x37
OPCODE_JALR = 0x67
OPCODE_JAL = 0x6F
OPCODE_SYSTEM = 0x73

WRITES_RD = {
    OPCODE_LOAD,
    OPCODE_OP_IMM,
    OPCODE_AUIPC,
    OPCODE_OP,
    OPCODE_LUI,
    OPCODE_JALR,
    OPCODE_JAL,
}

STORE_MASK = {0: 0xFF, 1: 0xFFFF, 2: 0xFFFFFFFF}


def writes_rd(insn):
    opcode = insn & 0x7F
    if opcode == OPCODE_SYSTEM:
        return (insn >> 12) & 0x7 != 0
    return opcode in WRITES_RD


def store_access(insn, regs):
    rs1 = (insn >> 15) & 0x1F
    rs2 = (insn >> 20) & 0x1F
    offset = ((insn >> 25) << 5) | ((insn >> 7) & 0x1F)
    if offset & 0x800:
        offset -= 0x1000
    address = (regs[rs1] + offset) & 0xFFFFFFFF
    data = regs[rs2] & STORE_MASK.get((insn >> 12) & 0x7, 0xFFFFFFFF)
    return address, data


def commit_line(pc, insn, rd, value, store=None):
    line = f"{pc:08x} {insn:08x} {rd:02x} {value:08x}"
    if store is not None:
        line += f" {store[0]:08x} {store[1]:08x}"
    return line


# ============================================================================
# Simulator log
# ============================================================================

INSN_LINE = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]{8})\s")
PC_LINE = re.compile(r"^\s*pc\s+([0-9a-f]+)\s*$")
REG_FIELD = re.compile(r"x(\d+)/\w+\s+([0-9a-f]+)")


def states(stream):
    """Yield (pc, regs) before each instruction, and the words seen so far."""
    words = {}
    pc = None
    regs = {}
    for raw in stream:
        line = raw.rstrip("\n")
        match = INSN_LINE.match(line)
        if match:
            words[int(match.group(1), 16)] = int(match.group(2), 16)
            continue
        match = PC_LINE.match(line)
        if match:
            pc = int(match.group(1), 16)
            regs = {}
            continue
        if pc is None:
            continue
        for number, value in REG_FIELD.findall(line):
            regs[int(number)] = int(value, 16)
        if len(regs) == 32:
            yield pc, regs, words
            pc = None


def simulator_command(elf):
    return [
        "qemu-riscv32",
        "-cpu",
        "rv32i,m=true,zicsr=true",
        "-B",
        "0x100000000",
        "-one-insn-per-tb",
        "-d",
        "in_asm,cpu,nochain",
        elf,
    ]


def run(elf, out, max_insns, timeout):
    command = simulator_command(elf)
    process = subprocess.Popen(
        command,
        stdout=subprocess.DEVNULL,
        stderr=subprocess.PIPE,
        text=True,
    )
    start = time.monotonic()
    previous = None
    count = 0
    end = None

    for pc, regs, words in states(process.stderr):
        if previous is not None:
            prev_pc, prev_regs, prev_insn = previous
            rd = (prev_insn >> 7) & 0x1F
            store = None
            if (prev_insn & 0x7F) == OPCODE_STORE:
                store = store_access(prev_insn, prev_regs)
            if writes_rd(prev_insn) and rd != 0:
                out.write(commit_line(prev_pc, prev_insn, rd, regs[rd], store) + "\n")
            else:
                out.write(commit_line(prev_pc, prev_insn, 0, 0, store) + "\n")
            count += 1
        if pc not in words:
            end = f"no instruction word logged at pc {pc:08x}"
            break
        insn = words[pc]
        if insn == SELF_LOOP:
            end = "self loop"
            break
        previous = (pc, dict(regs), insn)
        if count >= max_insns:
            end = f"more than {max_insns} instructions"
            break
        if time.monotonic() - start > timeout:
            end = f"more than {timeout} s"
            break

    if process.poll() is None:
        process.kill()
    process.wait()

    # The last instruction logged did not retire on the simulator
    if end is None and previous is not None:
        last_pc, last_regs, last_insn = previous
        if (last_insn & 0x7F) == OPCODE_STORE:
            address, data = store_access(last_insn, last_regs)
            if address == MAILBOX_ADDR:
                out.write(commit_line(last_pc, last_insn, 0, 0, (address, data)) + "\n")
                return count + 1, data, None
        end = f"stopped at pc {last_pc:08x} (insn {last_insn:08x}) without a mailbox store"
    if end is None:
        end = "the simulator logged no instruction"
    return count, None, end


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("elf", help="linked program")
    parser.add_argument("log", help="commit log to write")
    parser.add_argument("--max-insns", type=int, default=1_000_000)
    parser.add_argument("--timeout", type=float, default=120.0)
    args = parser.parse_args()

    if not os.path.isfile(args.elf):
        print(f"iss_user_commits: no such program: {args.elf}", file=sys.stderr)
        return 2

    with open(args.log, "w", encoding="ascii") as out:
        try:
            count, mailbox, problem = run(args.elf, out, args.max_insns, args.timeout)
        except FileNotFoundError as error:
            print(f"iss_user_commits: cannot start the ISA simulator: {error}", file=sys.stderr)
            return 2

    if problem is not None:
        print(f"iss_user_commits: {args.elf}: {problem} after {count} commits", file=sys.stderr)
        return 1
    print(f"iss_user_commits: {count} commits, mailbox {mailbox:08x}, log {args.log}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
