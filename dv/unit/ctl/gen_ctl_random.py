#!/usr/bin/env python3
# ============================================================================
# gen_ctl_random.py  Random RV32IM test programs for the controller
# ============================================================================

import argparse
import os
import random
import sys

# s0 holds the DTCM buffer, s1 loop counts, s2 the return address and tp
# the link base
POOL = [5, 6, 7, 10, 11, 12, 13, 14, 15, 16, 17, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31]
BUFFER = 0x0001_0800
BUFFER_BYTES = 256

R_OPS = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and"]
M_OPS = ["mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"]
I_OPS = ["addi", "slti", "sltiu", "xori", "ori", "andi"]
SHIFT_OPS = ["slli", "srli", "srai"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4)]
SPECIAL = [0, 1, -1, 0x7FFF_FFFF, -0x8000_0000, 2, -2]


class Program:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.label = 0
        self.functions = 0

    def reg(self, allow_zero=True):
        if allow_zero and self.rng.random() < 0.05:
            return "x0"
        return f"x{self.rng.choice(POOL)}"

    def emit(self, text):
        self.lines.append("        " + text)

    def new_label(self):
        self.label += 1
        return f".Lr{self.label}"

    # ========================================================================
    # Instruction groups
    # ========================================================================
    def arithmetic(self):
        kind = self.rng.random()
        rd, rs1, rs2 = self.reg(), self.reg(), self.reg()
        if kind < 0.35:
            self.emit(f"{self.rng.choice(R_OPS):<7} {rd}, {rs1}, {rs2}")
        elif kind < 0.55:
            self.emit(f"{self.rng.choice(M_OPS):<7} {rd}, {rs1}, {rs2}")
        elif kind < 0.8:
            self.emit(f"{self.rng.choice(I_OPS):<7} {rd}, {rs1}, {self.rng.randint(-2048, 2047)}")
        elif kind < 0.9:
            self.emit(f"{self.rng.choice(SHIFT_OPS):<7} {rd}, {rs1}, {self.rng.randint(0, 31)}")
        elif kind < 0.95:
            self.emit(f"lui     {rd}, {self.rng.randint(0, 0xFFFFF)}")
        else:
            # Take the link base off at once, so the ISA reference can run
            # the program at another link address with the same data.
            self.emit(f"auipc   {rd}, {self.rng.randint(0, 0xFFFFF)}")
            self.emit(f"sub     {rd}, {rd}, tp")

    def memory(self):
        if self.rng.random() < 0.5:
            name, size = self.rng.choice(LOADS)
            offset = self.rng.randrange(0, BUFFER_BYTES, size)
            self.emit(f"{name:<7} {self.reg()}, {offset}(s0)")
        else:
            name, size = self.rng.choice(STORES)
            offset = self.rng.randrange(0, BUFFER_BYTES, size)
            self.emit(f"{name:<7} {self.reg()}, {offset}(s0)")

    def straight(self, count):
        for _ in range(count):
            if self.rng.random() < 0.7:
                self.arithmetic()
            else:
                self.memory()

    def branch(self):
        target = self.new_label()
        self.emit(f"{self.rng.choice(BRANCHES):<7} {self.reg()}, {self.reg()}, {target}")
        self.straight(self.rng.randint(0, 3))
        self.lines.append(f"{target}:")

    def loop(self):
        top = self.new_label()
        self.emit(f"li      s1, {self.rng.randint(1, 5)}")
        self.lines.append(f"{top}:")
        self.straight(self.rng.randint(1, 6))
        self.emit("addi    s1, s1, -1")
        self.emit(f"bnez    s1, {top}")

    def call(self):
        self.functions += 1
        self.emit(f"jal     ra, random_leaf_{self.rng.randint(1, 4)}")

    def body(self, groups):
        for _ in range(groups):
            choice = self.rng.random()
            if choice < 0.5:
                self.straight(self.rng.randint(1, 8))
            elif choice < 0.75:
                self.branch()
            elif choice < 0.9:
                self.loop()
            else:
                self.call()


def generate(name, seed, groups):
    rng = random.Random(seed)
    program = Program(rng)
    out = [
        "# " + "=" * 76,
        f"# {name}  Random RV32IM program from seed {seed}, made by gen_ctl_random.py",
        "# " + "=" * 76,
        "",
        "        .text",
        "        .globl  main",
        "main:",
    ]
    program.emit("mv      s2, ra")

    # Link base, kept whole because relaxation could shorten the pair in one link only
    program.emit(".option push")
    program.emit(".option norelax")
    program.emit("la      tp, _start")
    program.emit(".option pop")

    program.emit(f"li      s0, 0x{BUFFER:08x}")
    for number in POOL:
        value = rng.choice(SPECIAL) if rng.random() < 0.3 else rng.getrandbits(32)
        program.emit(f"li      x{number}, 0x{value & 0xFFFF_FFFF:08x}")
    for offset in range(0, BUFFER_BYTES, 4):
        program.emit(f"sw      x{rng.choice(POOL)}, {offset}(s0)")
    program.body(groups)
    program.emit("mv      ra, s2")
    program.emit("li      a0, 1")
    program.emit("ret")
    out.extend(program.lines)

    # Leaf functions clobber only pool registers and return through ra
    for index in range(1, 5):
        leaf = Program(rng)
        leaf.label = 1000 * index
        leaf.straight(rng.randint(1, 6))
        out.append(f"random_leaf_{index}:")
        out.extend(leaf.lines)
        out.append("        ret")
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Write a random RV32IM test program.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--groups", type=int, default=300, help="instruction groups in the body")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    with open(args.out, "w", encoding="ascii") as out:
        out.write(generate(os.path.basename(args.out), args.seed, args.groups))
    return 0


if __name__ == "__main__":
    sys.exit(main())
