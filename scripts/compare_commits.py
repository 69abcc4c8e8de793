#!/usr/bin/env python3
# ============================================================================
# compare_commits.py  Compare two commit logs line by line
# ============================================================================

import argparse
import sys

SELF_LOOP = 0x0000006F
OPCODE_LOAD = 0x03
OPCODE_OP_IMM = 0x13
OPCODE_AUIPC = 0x17
OPCODE_STORE = 0x23
OPCODE_OP = 0x33
OPCODE_JALR = 0x67
OPCODE_JAL = 0x6F
OPCODE_SYSTEM = 0x73
LOAD_BYTES = {0: 1, 1: 2, 2: 4, 4: 1, 5: 2}
MASK32 = 0xFFFFFFFF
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


class Moved:
    """Registers and bytes of memory whose reference value carries the link offset.

    A value of the reference may hold a code address of the moved link only
    where it comes from a link register, a CSR read, a load of moved data or
    an operand that is moved itself. A small result that differs by the
    offset anywhere else is a mismatch.
    """

    def __init__(self):
        self.registers = set()
        self.bytes = set()
        self.values = {}

    def may_move(self, insn, field):
        opcode = insn & 0x7F
        rs1, rs2 = (insn >> 15) & 0x1F, (insn >> 20) & 0x1F
        if field == "data":
            return rs2 in self.registers
        if opcode in (OPCODE_JAL, OPCODE_JALR, OPCODE_SYSTEM):
            return True
        if opcode == OPCODE_OP_IMM:
            return rs1 in self.registers
        if opcode == OPCODE_OP:
            return rs1 in self.registers or rs2 in self.registers
        if opcode == OPCODE_LOAD:
            size = LOAD_BYTES.get((insn >> 12) & 0x7, 4)
            address = self.address(insn, insn >> 20)
            if address is None or None in self.bytes:
                return bool(self.bytes)
            return any(address + k in self.bytes for k in range(size))
        return False

    def address(self, insn, offset):
        base = self.values.get((insn >> 15) & 0x1F)
        if base is None:
            return None
        offset &= 0xFFF
        if offset & 0x800:
            offset -= 0x1000
        return (base + offset) & MASK32

    def update(self, left, right):
        """Follow one commit of both logs, once it has matched."""
        insn, rd, value = right[1], right[2], right[3]

        # Stores carry the offset when their data register does
        if insn & 0x7F == OPCODE_STORE:
            size = {0: 1, 1: 2}.get((insn >> 12) & 0x7, 4)
            if len(left) == 6:
                address = left[4]
            else:
                address = self.address(insn, ((insn >> 20) & 0xFE0) | ((insn >> 7) & 0x1F))
            moved = (insn >> 20) & 0x1F in self.registers
            if address is None:
                # Unknown place, so any load may return a moved value
                if moved:
                    self.bytes.add(None)
            else:
                for k in range(size):
                    if moved:
                        self.bytes.add(address + k)
                    else:
                        self.bytes.discard(address + k)

        if rd:
            self.values[rd] = value
            if left[3] != value:
                self.registers.add(rd)
            else:
                self.registers.discard(rd)


def differs(left, right, offset=0, window=0, moved=None):
    """Names of the fields that differ; store fields count only where both logs have them.

    With a link offset, a value or store data of the reference may be a code
    address of the moved link, so it also matches the same address unmoved
    where moved allows it. An AUIPC that reaches data from the moved code
    differs by the offset in its upper immediate, and any other AUIPC by the
    offset in its result.
    """
    width = min(len(left), len(right))
    names = []
    for k in range(width):
        if offset and FIELDS[k] == "value" and right[1] & 0x7F == OPCODE_AUIPC and right[2]:
            # Equal results are right only where the reference's upper immediate was moved
            moved_by = 0 if left[1] != right[1] else offset
            if left[k] != (right[k] + moved_by) & MASK32:
                names.append(FIELDS[k])
            continue
        if left[k] == right[k]:
            continue
        if (
            offset
            and FIELDS[k] in ("value", "data")
            and right[k] < window
            and left[k] == right[k] + offset
            and (moved is None or moved.may_move(right[1], FIELDS[k]))
        ):
            continue
        if offset and FIELDS[k] == "insn" and moved_auipc(left[k], right[k], offset):
            continue
        names.append(FIELDS[k])
    return names


def moved_auipc(reference, actual, offset):
    if reference & 0xFFF != actual & 0xFFF or actual & 0x7F != OPCODE_AUIPC:
        return False
    return ((actual >> 12) - (reference >> 12)) & 0xFFFFF == (offset >> 12) & 0xFFFFF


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
    parser.add_argument("--link-offset", type=lambda text: int(text, 0), default=0,
                        help="offset of the reference's link; its values and store data may carry it")
    parser.add_argument("--link-window", type=lambda text: int(text, 0), default=0x1_0000,
                        help="bytes of the moved memory from address 0")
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

    moved = Moved()
    for index, (left, right) in enumerate(zip(expected, actual)):
        fields = differs(left[1], right[1], args.link_offset, args.link_window, moved)
        if fields:
            print(f"compare_commits: commit {index} differs in {', '.join(fields)}")
            show("expected", expected, index)
            show("actual  ", actual, index)
            return 1
        moved.update(left[1], right[1])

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
