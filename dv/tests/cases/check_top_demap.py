#!/usr/bin/env python3
# ============================================================================
# check_top_demap.py  Demapper LLRs and cycles against the brute-force reference
# ============================================================================

import argparse
import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import demap_brute  # noqa: E402
from mbp_model.dma import read_rows  # noqa: E402
from run_top import build_memory, number  # noqa: E402

BANK_WORDS = 4096
DEMAP_MASK = 0xFE00_707F
DEMAP_MATCH = (8 << 25) | 0x2B
FILL_DEPTH = 13
CONSTELLATION_MAX_RATE = {3: 2}


class CheckError(Exception):
    pass


# ============================================================================
# Memory
# ============================================================================


def word_at(rows, address):
    row = rows.get(address // 16)
    if row is None:
        raise CheckError(f"no data at system address {address:#x}")
    return (row >> (32 * ((address >> 2) & 3))) & 0xFFFF_FFFF


def bank_windows(setup, direction):
    """Bank and offset ranges of the setup's DMA descriptors of one direction."""
    windows = []
    for spec in setup["descriptors"]:
        if spec.get("direction", "load") == direction:
            offset = number(spec["offset"])
            windows.append((number(spec["bank"]), offset, offset + 4 * number(spec["rows"]), number(spec["system"])))
    return windows


def system_address(windows, bank, offset):
    for window_bank, first, end, system in windows:
        if window_bank == bank and first <= offset < end:
            return system + 4 * (offset - first)
    raise CheckError(f"bank {bank} offset {offset} is outside every DMA transfer")


def stream_offset(stream, element):
    stride = stream.get("stride", 1)
    if stream.get("mode", "LINEAR") == "CIRC":
        base, length = stream["circ"]
        return base + ((stream["offset"] - base + element * stride) % length)
    return (stream["offset"] + element * stride) % BANK_WORDS


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


# ============================================================================
# LLRs
# ============================================================================


def expected_op(op, inputs, loads, counts):
    """Expected S words of one operation, counting the cases it covers."""
    const = op["constellation"]
    amplitude, shift, length = op["amplitude"], op["shift"], op["length"]
    llr_bytes = []
    sign_errors = []
    for element in range(length):
        symbol = word_at(inputs, system_address(loads, op["a"]["bank"], stream_offset(op["a"], element)))
        in_phase, quadrature = signed16(symbol >> 16), signed16(symbol & 0xFFFF)
        if "weight" in op:
            weight = signed16(op["weight"] & 0xFFFF)
        else:
            weight_word = word_at(inputs, system_address(loads, op["b"]["bank"], stream_offset(op["b"], element)))
            weight = signed16(weight_word >> 16)
        values = demap_brute.values(const, amplitude, weight, in_phase, quadrature)
        llrs = demap_brute.llrs(const, amplitude, shift, weight, in_phase, quadrature)
        decision = demap_brute.nearest_bits(const, amplitude, in_phase, quadrature)
        for bit, (value, llr) in enumerate(zip(values, llrs)):
            if llr and (llr > 0) != (decision[bit] == 0):
                sign_errors.append(f"symbol {element} bit {bit}: LLR {llr} against nearest-point bit {decision[bit]}")
            count_cases(counts, shift, weight, value, llr)
        counts["weight_zero"] += weight == 0
        counts["weight_negative"] += weight < 0
        llr_bytes.extend(llrs)
    counts["padded"] += len(llr_bytes) % 4 != 0
    counts[f"shift_{shift}"] = counts.get(f"shift_{shift}", 0) + 1
    counts[f"amplitude_{amplitude}"] = counts.get(f"amplitude_{amplitude}", 0) + 1
    return demap_brute.pack(llr_bytes), sign_errors


def count_cases(counts, shift, weight, value, llr):
    counts["saturated_high"] += llr == 127 and value > 127 << shift
    counts["saturated_low"] += llr == -127 and value < -(127 << shift)
    counts["zero_llr"] += llr == 0 and weight > 0
    if shift and value % (1 << shift) == 1 << (shift - 1):
        quotient = value >> shift
        counts["tie_down" if quotient % 2 == 0 else "tie_up"] += 1


def check_values(setup, inputs, outputs):
    loads = bank_windows(setup, "load")
    saves = bank_windows(setup, "save")
    counts = {name: 0 for name in ("saturated_high", "saturated_low", "zero_llr", "tie_down", "tie_up",
                                   "weight_zero", "weight_negative", "padded")}
    failures = []
    written = {}
    for index, op in enumerate(setup["demap"]):
        words, sign_errors = expected_op(op, inputs, loads, counts)
        failures += [f"operation {index} ({op['name']}): {error}" for error in sign_errors[:4]]
        wrong = 0
        for element, expected in enumerate(words):
            offset = stream_offset(dict(op["s"], stride=1), element)
            written[(op["s"]["bank"], offset)] = expected
            seen = word_at(outputs, system_address(saves, op["s"]["bank"], offset))
            if seen != expected:
                if wrong < 4:
                    failures.append(f"operation {index} ({op['name']}): word {element} at bank {op['s']['bank']} "
                                    f"offset {offset} is {seen:08x}, expected {expected:08x}")
                wrong += 1
        if wrong:
            failures.append(f"operation {index} ({op['name']}): {wrong} of {len(words)} words differ")
        print(f"operation {index:3d} {op['name']}: {len(words)} words, {wrong} differ")

    # Every other word of a saved bank keeps what was loaded into it
    untouched = 0
    for bank, first, end, system in saves:
        for offset in range(first, end):
            if (bank, offset) in written:
                continue
            before = word_at(inputs, system_address(loads, bank, offset))
            seen = word_at(outputs, system + 4 * (offset - first))
            if seen != before:
                if untouched < 4:
                    failures.append(f"bank {bank} offset {offset} was overwritten: {seen:08x}, loaded {before:08x}")
                untouched += 1
    if untouched:
        failures.append(f"{untouched} words outside the LLR streams were overwritten")

    print("cases: " + ", ".join(f"{name} {value}" for name, value in sorted(counts.items())))
    for name in setup.get("require", []):
        if not counts.get(name):
            failures.append(f"the test holds no case of {name}")
    return failures


# ============================================================================
# Cycles
# ============================================================================


def stream_rate(stream):
    if stream.get("mode", "LINEAR") in ("BITREV", "PAIRED"):
        return {"BITREV": 1, "PAIRED": 2}[stream["mode"]]
    stride = stream.get("stride", 1)
    if stride % 2:
        return 4
    return 2 if stride % 4 == 2 else 1


def steps(op):
    rate = stream_rate(op["a"])
    if "weight" not in op:
        rate = min(rate, stream_rate(op["b"]))
    rate = min(rate, CONSTELLATION_MAX_RATE.get(op["constellation"], 4))
    return rate, -(-op["length"] // rate)


def demap_commits(path):
    cycles = []
    with open(path, encoding="ascii") as log:
        for line in log:
            fields = line.split()
            if len(fields) >= 5 and int(fields[1], 16) & DEMAP_MASK == DEMAP_MATCH:
                cycles.append((int(fields[0], 16), int(fields[4])))
    return cycles


def retires(path):
    table = {}
    with open(path, encoding="ascii") as log:
        for line in log:
            fields = line.split()
            if len(fields) >= 2:
                table.setdefault(int(fields[1], 16), []).append(int(fields[0]))
    return table


def check_cycles(setup, commit_log, retire_log):
    """Start to retire of every timed DEMAP by the pipeline table; start is the cycle after execute."""
    ops = setup["demap"]
    commits = demap_commits(commit_log)
    retired = retires(retire_log)
    if len(commits) != len(ops):
        return [f"{len(commits)} DEMAP commits, expected {len(ops)}"]
    failures = []
    previous = None
    for index, (op, (pc, commit)) in enumerate(zip(ops, commits)):
        rate, count = steps(op)
        cycles = retired.get(pc, [])
        if len(cycles) != 1:
            failures.append(f"operation {index} ({op['name']}) at {pc:#x}: {len(cycles)} retires")
            previous = None
            continue
        earliest = commit - 1
        start = earliest
        if op.get("timed") == "follows" and previous is not None:
            start = previous[0] + 1 + previous[1]
            if earliest >= start:
                failures.append(f"operation {index} ({op['name']}): pushed too late to wait for the one before it")
        previous = (start, count)
        if "timed" not in op:
            continue
        expected = start + FILL_DEPTH + count - 1
        verdict = "ok" if cycles[0] == expected else "WRONG"
        print(f"operation {index:3d} {op['name']}: rate {rate}, {count} steps, start {start}, "
              f"retire {cycles[0]}, expected {expected} ({FILL_DEPTH} + {count - 1} after the start) {verdict}")
        if cycles[0] != expected:
            failures.append(f"operation {index} ({op['name']}): retire in cycle {cycles[0]} ({cycles[0] - start} "
                            f"after the start {start}), expected {expected} ({expected - start} after it)")
    return failures


def main():
    parser = argparse.ArgumentParser(description="LLR words and cycles of the demapper tests.")
    parser.add_argument("--setup", required=True, help="setup file of the test, with its demap list")
    parser.add_argument("--sysmem", required=True, help="final system memory image")
    parser.add_argument("--commit-log", help="commit log of the run, for the timed operations")
    parser.add_argument("--retire-mac", help="MAC retire log of the run, for the timed operations")
    args = parser.parse_args()

    try:
        with open(args.setup, encoding="utf-8") as handle:
            setup = json.load(handle)
        inputs = build_memory(setup, None).rows
        outputs = read_rows(args.sysmem)
        failures = check_values(setup, inputs, outputs)
        if any("timed" in op for op in setup["demap"]):
            if not (args.commit_log and args.retire_mac):
                failures.append("timed operations need --commit-log and --retire-mac")
            else:
                failures += check_cycles(setup, args.commit_log, args.retire_mac)
    except (OSError, ValueError, KeyError, CheckError) as error:
        print(f"check_top_demap: {error}", file=sys.stderr)
        return 2

    for failure in failures:
        print(f"check_top_demap: {failure}", file=sys.stderr)
    print(f"check_top_demap: {'FAILED' if failures else 'passed'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
