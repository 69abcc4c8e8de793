#!/usr/bin/env python3
# ============================================================================
# mbp_vseq_cases.py  Cluster test cases and their expected results
# ============================================================================

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "calu"))
from mbp_alu_ref import (ADD, BCAST, BITREV, CIRC, CORR, DESCR, LINEAR, MAX, MIN, ONE, OPND,  # noqa: E402
                         SUB, THR, TWO, Cluster, cfg, desc_words, op, pack)

DESC_A0, DESC_A1, DESC_B0, DESC_B1, DESC_S0, DESC_S1, POST, CODE, CTXBASE = range(9)
EXTREMES = [-32768, -32767, -1, 0, 1, 32766, 32767]


# ============================================================================
# Program helpers
# ============================================================================
class Program:
    def __init__(self):
        self.items = []
        self.pc = 0x100

    def add(self, ins, earliest=0):
        self.items.append((earliest, ins))

    def next_pc(self):
        self.pc += 4
        return self.pc

    def cfg(self, index, data, earliest=0):
        self.add(cfg(self.next_pc(), index, data), earliest)

    def stream(self, name, bank, offset, stride=1, mode=LINEAR, cbase=0, clen=0, span=0):
        word0, word1 = desc_words(bank, offset, stride, mode, cbase, clen, span)
        base = {"a": DESC_A0, "b": DESC_B0, "s": DESC_S0}[name]
        self.cfg(base, word0)
        self.cfg(base + 1, word1)

    def post(self, period, shift=0):
        self.cfg(POST, period | (shift << 16))

    def codes(self, codes):
        self.cfg(CODE, sum(code << (3 * j) for j, code in enumerate(codes)))

    def op(self, func, length, mode=ONE, clr=0, operand=0, earliest=0):
        self.add(op(self.next_pc(), func, length, mode, clr, operand), earliest)


def random_sample(rng):
    if rng.random() < 0.2:
        return pack(rng.choice(EXTREMES), rng.choice(EXTREMES))
    return pack(rng.randint(-32768, 32767), rng.randint(-32768, 32767))


def random_memory(rng):
    return [[random_sample(rng) for _ in range(4096)] for _ in range(8)]


# ============================================================================
# Cases
# ============================================================================
def case_elem_ops(rng, prog, memory):
    prog.codes([1, 0, 0, 0, 0, 0, 0, 0])
    plans = [(1, 1, 1), (2, 2, 6), (4, 1, 4), (3, 5, -1), (-2, 1, 2)]
    length_list = [2, 7, 13, 64, 5]
    s_bank = 2
    for index, (func, operand) in enumerate([(ADD, 0), (ADD, 1), (ADD, 2), (ADD, 3), (SUB, 0),
                                              (SUB, 1), (SUB, 2), (SUB, 3), (MAX, 0), (MIN, 0),
                                              (THR, 0), (THR, 40000), (THR, 65536), (DESCR, 0)]):
        stride_a, stride_b, stride_s = plans[index % len(plans)]
        length = length_list[index % len(length_list)]
        mode = OPND if func in (ADD, SUB, MAX, MIN) else ONE
        prog.stream("a", 0, rng.randrange(4096), stride_a)
        prog.stream("b", 1, rng.randrange(4096), stride_b)
        prog.stream("s", s_bank, 64 * index, stride_s)
        if func == DESCR:
            for code in range(8):
                prog.codes([code] + [0] * 7)
                prog.stream("s", s_bank, 1024 + 16 * code, 1)
                prog.op(DESCR, 9, ONE)
        else:
            prog.op(func, length, mode, operand=operand)
        s_bank = 5 - s_bank


def case_corr_dumps(rng, prog, memory):
    codes = [0, 1, 2, 3, 4, 5, 6, 7]
    for mode in (ONE, TWO):
        for period in (4, 8, 16):
            for stride_s in (1, 2, 4):
                prog.codes(rng.sample(codes, 8))
                prog.stream("a", 0, rng.randrange(4096), 1)
                prog.stream("b", 1, rng.randrange(4096), 1)
                prog.stream("s", 3, rng.randrange(4096), stride_s)
                prog.post(period, rng.choice([0, 1, 2, 3, 7]))
                prog.op(CORR, 4 * period + rng.choice([0, 1, 3]), mode, clr=1)


def case_despread_p4(rng, prog, memory):
    prog.codes([0, 1, 2, 3, 4, 0, 2, 1])
    prog.stream("a", 4, 0, 1)
    prog.stream("s", 6, 0, 4)
    prog.post(4, 2)
    prog.op(CORR, 512, ONE, clr=1)


def case_round_ties(rng, prog, memory):
    # A lane sum of exactly (2q+1) 2^(shift-1) is a rounding tie
    prog.codes([0, 2, 1, 3, 4, 6, 5, 0])
    banks = [0, 1, 3, 4, 7]
    bank, offset = 0, 0
    for shift in range(0, 27):
        for parity in (0, 1):
            if shift == 0:
                target = rng.randint(-9, 9)
            else:
                half_units = 2 * (rng.randrange(8 if shift < 16 else 1) * 2 + parity) + 1
                target = half_units << (shift - 1)
            count = max(4, -(-abs(target) // 32767))
            if count > 1024:
                continue
            if offset + count > 4096:
                bank, offset = bank + 1, 0
            values = [target // count] * count
            values[0] += target - sum(values)
            sign = rng.choice([1, -1])
            for n, value in enumerate(values):
                memory[banks[bank]][offset + n] = pack(sign * value, -sign * value // 2)
            prog.stream("a", banks[bank], offset, 1)
            prog.stream("s", 2, (8 * len(prog.items)) % 4096, 1)
            prog.post(count, shift)
            prog.op(CORR, count, ONE, clr=1)
            offset += count

    # Large shifts accumulate -2^15 samples over several operations first
    for n in range(4096):
        memory[5][n] = pack(-32768, 16384)
    for shift in range(27, 32):
        for half_units in ((1, 3) if shift < 30 else (1,)):
            elements = half_units << (shift - 16)
            lengths = [4096] * (elements // 4096) + ([elements % 4096] if elements % 4096 else [])
            prog.stream("a", 5, 0, 1)
            prog.stream("s", 6, 16 * shift + 8 * half_units, 1)
            prog.post(0, shift)
            for index, length in enumerate(lengths):
                if index == len(lengths) - 1:
                    prog.post(length, shift)
                prog.op(CORR, length, ONE, clr=int(index == 0))


def case_bcast(rng, prog, memory):
    prog.codes([0, 1, 2, 3, 0, 2, 4, 1])
    prog.stream("a", 1, 100, 1)
    prog.stream("s", 2, 0, 1)
    prog.post(64, 3)
    prog.op(CORR, 300, BCAST, clr=1)
    prog.stream("a", 3, 7, 2)
    prog.stream("s", 4, 512, 4)
    prog.post(72, 0)
    prog.op(CORR, 250, BCAST, clr=1)


def case_acc_sat(rng, prog, memory):
    for n in range(4096):
        memory[0][n] = pack(32767, -32768)
    prog.codes([0, 2, 1, 3, 4, 0, 0, 0])
    prog.stream("a", 0, 0, 4)
    prog.stream("s", 1, 0, 1)
    prog.post(0, 0)
    for index in range(17):
        prog.op(CORR, 4096, ONE, clr=1 if index == 0 else 0)
    prog.post(4, 16)
    prog.op(CORR, 4, ONE)


def case_start_rule(rng, prog, memory):
    # Same banks back to back, the second reading what the first stores
    prog.stream("a", 0, 0, 1)
    prog.stream("b", 1, 0, 1)
    prog.stream("s", 2, 0, 1)
    prog.op(ADD, 16, OPND)
    prog.stream("a", 2, 0, 1)
    prog.stream("b", 3, 0, 1)
    prog.stream("s", 4, 0, 1)
    prog.op(SUB, 16, OPND)
    # The second reads through B what the first stores
    prog.stream("a", 5, 0, 1)
    prog.stream("b", 4, 0, 1)
    prog.stream("s", 3, 0, 1)
    prog.op(MAX, 12, OPND)
    # Different banks back to back
    prog.stream("a", 5, 0, 1)
    prog.stream("b", 6, 0, 1)
    prog.stream("s", 7, 0, 1)
    prog.op(MAX, 8, OPND)
    prog.stream("a", 0, 100, 1)
    prog.stream("b", 1, 100, 1)
    prog.stream("s", 3, 100, 1)
    prog.op(MIN, 8, OPND)
    # A 2-element dump followed at once by a store operation on one S bank
    prog.codes([0, 1, 2, 3, 4, 5, 6, 7])
    prog.stream("a", 5, 200, 1)
    prog.stream("s", 6, 200, 1)
    prog.post(2, 0)
    prog.op(CORR, 2, ONE, clr=1)
    prog.stream("s", 6, 208, 1)
    prog.op(THR, 4, ONE, operand=100)
    prog.stream("s", 7, 300, 4)
    prog.post(2, 1)
    prog.op(CORR, 2, TWO, clr=1)
    prog.stream("s", 7, 400, 1)
    prog.op(ADD, 4, OPND)
    # A long dump on one S bank and a store operation on another share the S port
    prog.stream("a", 3, 600, 1)
    prog.stream("b", 4, 600, 1)
    prog.stream("s", 5, 600, 4)
    prog.post(2, 0)
    prog.op(CORR, 2, TWO, clr=1)
    prog.stream("a", 0, 700, 1)
    prog.stream("b", 1, 700, 1)
    prog.stream("s", 2, 700, 1)
    prog.op(ADD, 4, OPND)
    # Full queue of short operations pushed at once
    prog.stream("a", 0, 500, 1)
    prog.stream("b", 1, 500, 1)
    prog.stream("s", 2, 500, 1)
    for index in range(8):
        prog.op([ADD, SUB, MAX, MIN][index % 4], 2 + index, OPND)


def case_circ_wrap(rng, prog, memory):
    prog.stream("a", 0, 78, 1, CIRC, 64, 20)
    prog.stream("b", 1, 10, 3, CIRC, 0, 12)
    prog.stream("s", 2, 130, 1, CIRC, 128, 8)
    prog.op(ADD, 37, OPND)
    prog.stream("a", 3, 4000, -1, CIRC, 3968, 128)
    prog.stream("s", 4, 0, 2, CIRC, 0, 16)
    prog.op(THR, 29, ONE, operand=20000)
    prog.stream("a", 5, 16, 1, BITREV, span=4)
    prog.stream("s", 6, 0, 1)
    prog.op(THR, 40, ONE, operand=0)


def case_lengths(rng, prog, memory):
    prog.codes([0, 1, 2, 3, 4, 5, 6, 7])
    prog.stream("a", 0, 0, 1)
    prog.stream("b", 1, 0, 1)
    prog.stream("s", 2, 0, 1)
    prog.op(ADD, 2, OPND)
    prog.op(SUB, 4096, OPND, operand=1)
    prog.stream("s", 3, 0, 1)
    prog.post(4096, 12)
    prog.op(CORR, 4096, ONE, clr=1)
    prog.post(2, 0)
    prog.op(CORR, 2, TWO, clr=1)


def case_refused_read(rng, prog, memory):
    prog.stream("a", 0, 0, 1)
    prog.stream("b", 1, 0, 1)
    prog.stream("s", 2, 0, 1)
    for index in range(6):
        prog.op(ADD, 64, OPND)
    return {"revoke": {1: 40}}


def case_refused_store(rng, prog, memory):
    prog.codes([0, 1, 2, 3, 4, 5, 6, 7])
    prog.stream("a", 0, 0, 1)
    prog.stream("s", 3, 0, 1)
    prog.post(8, 0)
    prog.op(CORR, 64, ONE, clr=1)
    prog.op(CORR, 64, ONE)
    prog.op(CORR, 64, ONE)
    return {"owned": 0xF7}


def case_refused_late(rng, prog, memory):
    # The revoke cycle is searched so that the CORR retires, by its last
    # update, in the cycle after the fault of the ADD behind it
    prog.codes([0, 1, 2, 3, 4, 5, 6, 7])
    prog.stream("a", 0, 0, 1)
    prog.stream("b", 4, 0, 1)
    prog.stream("s", 5, 0, 1)
    prog.post(0, 0)
    prog.op(CORR, 4, ONE, clr=1)
    prog.op(ADD, 64, OPND)
    return {"search": 4}


def case_refused_after_dump(rng, prog, memory):
    # As above, with the CORR retiring by the last result of its dump
    prog.codes([0, 1, 2, 3, 4, 5, 6, 7])
    prog.stream("a", 0, 0, 1)
    prog.stream("b", 4, 0, 1)
    prog.stream("s", 5, 0, 1)
    prog.post(4, 1)
    prog.op(CORR, 4, ONE, clr=1)
    prog.op(ADD, 64, OPND)
    return {"search": 4}


def make_cfg_error(kind):
    def case(rng, prog, memory):
        prog.stream("a", 0, 0, 1)
        prog.stream("b", 1, 0, 1)
        prog.stream("s", 2, 0, 1)
        prog.op(ADD, 8, OPND)
        if kind == "reserved":
            prog.stream("b", 1, 0, 1, 3)
            prog.op(SUB, 8, OPND)
        elif kind == "circ":
            prog.stream("a", 0, 10, 1, CIRC, 8, 18)
            prog.op(THR, 8, ONE)
        elif kind == "circ_stride":
            prog.stream("s", 2, 8, 5, CIRC, 8, 16)
            prog.op(THR, 8, ONE)
        elif kind == "bitrev":
            prog.stream("a", 0, 0, 1, BITREV, span=13)
            prog.op(DESCR, 8, ONE)
        elif kind == "same_bank":
            prog.stream("b", 0, 0, 1)
            prog.op(MAX, 8, OPND)
        elif kind == "bcast_period":
            prog.post(56, 0)
            prog.op(CORR, 100, BCAST)
        prog.stream("s", 3, 0, 1)
        prog.op(ADD, 8, OPND)
    return case


CASES = [
    ("elem_ops", case_elem_ops),
    ("corr_dumps", case_corr_dumps),
    ("despread_p4", case_despread_p4),
    ("round_ties", case_round_ties),
    ("bcast", case_bcast),
    ("acc_sat", case_acc_sat),
    ("start_rule", case_start_rule),
    ("circ_wrap", case_circ_wrap),
    ("lengths", case_lengths),
    ("refused_read", case_refused_read),
    ("refused_store", case_refused_store),
    ("refused_late", case_refused_late),
    ("refused_after_dump", case_refused_after_dump),
] + [("cfg_" + kind, make_cfg_error(kind))
     for kind in ("reserved", "circ", "circ_stride", "bitrev", "same_bank", "bcast_period")]


# ============================================================================
# Output
# ============================================================================
def write_image(path, image):
    with open(path, "w") as handle:
        for bank in image:
            for word in bank:
                handle.write("%08x\n" % word)


def check_log(log_path, case_dir):
    """Compares a retire log with the retire lines of every case, in case order."""
    expected = []
    with open(os.path.join(case_dir, "cases.txt")) as listing:
        for name in listing.read().split():
            with open(os.path.join(case_dir, name + ".ops")) as handle:
                lines = [line.split()[1:] for line in handle if line.startswith("retire ")]
            expected.append(sorted((int(c), int(pc, 16)) for c, pc in lines))
    with open(log_path) as handle:
        seen = [(int(c), int(pc, 16)) for c, pc in (line.split() for line in handle if line.strip())]
    position = 0
    for number, block in enumerate(expected):
        got = sorted(seen[position:position + len(block)])
        position += len(block)
        if got != block:
            print("retire log: case %d differs, first expected %s, seen %s" %
                  (number, block[:3], got[:3]))
            return 1
    if position != len(seen):
        print("retire log: %d lines, expected %d" % (len(seen), position))
        return 1
    print("retire log: %d lines match" % len(seen))
    return 0


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "--check":
        sys.exit(check_log(sys.argv[2], sys.argv[3]))
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    os.makedirs(out_dir, exist_ok=True)
    names = []
    for number, (name, build) in enumerate(CASES):
        rng = random.Random(seed * 1000 + number)
        memory = random_memory(rng)
        prog = Program()
        options = build(rng, prog, memory) or {}
        if "search" in options:
            for cycle in range(1, 200):
                trial = Cluster(memory, 0xFF, {options["search"]: cycle})
                trial.run(prog.items)
                if any(c == trial.fault_cycle + 1 for c, pc in trial.retires):
                    options["revoke"] = {options["search"]: cycle}
                    break
            else:
                raise RuntimeError("%s: no revoke cycle retires an operation after the fault" % name)
        model = Cluster(memory, options.get("owned", 0xFF), options.get("revoke"))
        end = model.run(prog.items)
        write_image(os.path.join(out_dir, name + ".mem"), memory)
        write_image(os.path.join(out_dir, name + ".exp"), model.final_memory())
        retires = model.final_retires()
        faulted = model.fault_cycle < (1 << 40)
        with open(os.path.join(out_dir, name + ".ops"), "w") as handle:
            handle.write("owned %x\n" % options.get("owned", 0xFF))
            for bank, cycle in sorted(options.get("revoke", {}).items()):
                handle.write("revoke %d %d\n" % (bank, cycle))
            for earliest, ins in prog.items:
                handle.write("push %d %s\n" % (earliest, ins.line()))
            for cycle, pc in retires:
                handle.write("retire %d %x\n" % (cycle, pc))
            handle.write("status %d %d %x %d %x %d\n" % (int(faulted), model.fault_cause,
                                                        model.fault_pc, len(retires),
                                                        model.final_ovf(),
                                                        model.fault_cycle + 1 if faulted else 0))
            handle.write("end %d\n" % end)
        names.append(name)
        print("%-16s ops %4d retires %4d end %6d fault %s" %
              (name, len(prog.items), len(retires), end,
               "cycle %d pc %x" % (model.fault_cycle, model.fault_pc) if faulted else "none"))
    with open(os.path.join(out_dir, "cases.txt"), "w") as handle:
        for name in names:
            handle.write(name + "\n")


if __name__ == "__main__":
    main()
