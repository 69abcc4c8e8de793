#!/usr/bin/env python3
# ============================================================================
# check_top_irq_trap.py  Interrupt arrival offsets around the swept instructions
# ============================================================================

import argparse
import os
import struct
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
RUN_TOP = os.path.join(HERE, "..", "..", "model", "run_top.py")
PREFIX = "irq_trap_"
DIVIDE_CYCLES = 34
EXECUTE_TO_WRITEBACK = 2
NEAR = 8

# Source named by the first word of a label, as the cause of its interrupt
SOURCES = {"ext": 0x8000_000B, "alu": 0x8000_0010, "mac": 0x8000_0011}


def symbols(path):
    """Labels of the swept instructions as {(source_kind, gap): address}."""
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:4] != b"\x7fELF" or data[4] != 1 or data[5] != 1:
        raise ValueError(f"{path}: not a 32-bit little-endian ELF file")
    shoff, = struct.unpack_from("<I", data, 0x20)
    shentsize, shnum = struct.unpack_from("<HH", data, 0x2E)
    headers = [struct.unpack_from("<IIIIIIIIII", data, shoff + index * shentsize) for index in range(shnum)]
    found = {}
    for _, kind, _, _, offset, size, link, _, _, entsize in headers:
        if kind != 2:
            continue
        names = headers[link][4]
        for position in range(offset, offset + size, entsize):
            name_offset, value = struct.unpack_from("<II", data, position)
            end = data.index(b"\0", names + name_offset)
            name = data[names + name_offset : end].decode()
            if not name.startswith(PREFIX):
                continue
            kind_name, _, gap = name[len(PREFIX):].rpartition("_")
            found[(kind_name, int(gap))] = value
    return found


def read_events(path):
    events = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) >= 3 and fields[1] in ("exception", "interrupt"):
                events.append((int(fields[0]), fields[1], int(fields[2], 16)))
    return events


def read_commits(path):
    commits = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 5:
                commits.append((int(fields[0], 16), int(fields[1], 16), int(fields[4])))
    return commits


def is_divide(insn):
    return insn & 0x7F == 0x33 and insn >> 25 == 0x01 and (insn >> 12) & 7 >= 4


def first_execute(address, events, commits, after):
    """First cycle from after on in which the instruction at address is in execute."""
    cycles = [cycle for cycle, _, pc in events if pc == address and cycle >= after]
    for pc, insn, writeback in commits:
        if pc != address:
            continue
        cycle = writeback - EXECUTE_TO_WRITEBACK - (DIVIDE_CYCLES - 1 if is_divide(insn) else 0)
        if cycle >= after:
            cycles.append(cycle)
    return min(cycles) if cycles else None


def offsets(labels, events, commits, rises_by_cause):
    """Offset of each interrupt arrival from the execute cycle of its swept instruction.

    An arrival before that cycle is taken on an older instruction, so its
    offset is counted in instructions, one a cycle, from the interrupted one.
    """
    taken = {cycle: pc for cycle, kind, pc in events if kind == "interrupt"}
    divides = {pc for pc, insn, _ in commits if is_divide(insn)}
    found = {}
    previous = 0
    for (kind, gap), address in sorted(labels.items(), key=lambda item: item[1]):
        execute = first_execute(address, events, commits, previous)
        if execute is None:
            raise ValueError(f"{kind} gap {gap}: the instruction at {address:#x} never reaches execute")
        source = kind.split("_", 1)[0]
        if source not in SOURCES:
            raise ValueError(f"{kind} gap {gap}: the label names no source ({', '.join(SOURCES)})")
        rises = rises_by_cause.get(SOURCES[source], [])
        horizon = execute + NEAR + (DIVIDE_CYCLES if address in divides else 0)
        near = [cycle for cycle in rises if previous <= cycle <= horizon]
        if not near:
            raise ValueError(f"{kind} gap {gap}: no interrupt arrives near cycle {execute}")
        arrival = near[-1]
        if arrival < execute:
            if arrival not in taken:
                raise ValueError(f"{kind} gap {gap}: the interrupt of cycle {arrival} is not taken in that cycle")
            offset = (taken[arrival] - address) // 4
        else:
            offset = arrival - execute
        found[(kind, gap)] = offset
        previous = arrival + 1
    return found


def main():
    parser = argparse.ArgumentParser(description="Run the top-level model and check the interrupt offsets of the sweep.")
    parser.add_argument("--elf", required=True, help="linked program")
    parser.add_argument("--work", required=True, help="folder for the model's event and interrupt files")
    parser.add_argument("--window", action="append", required=True,
                        help="SOURCE=FIRST,LAST or KIND=FIRST,LAST offsets that every kind of that source, or that kind, must cover")
    parser.add_argument("model", nargs=argparse.REMAINDER, help="-- then the run_top.py options")
    args = parser.parse_args()
    extra = args.model[1:] if args.model[:1] == ["--"] else args.model
    windows = {}
    for window in args.window:
        name, _, bounds = window.partition("=")
        if name.split("_", 1)[0] not in SOURCES:
            parser.error(f"--window {window}: unknown source in {name}")
        first, last = (int(value) for value in bounds.split(","))
        windows[name] = set(range(first, last + 1))

    events_path = os.path.join(args.work, "irq_trap.events")
    rises_path = os.path.join(args.work, "irq_trap.rises")
    commits_path = os.path.join(args.work, "irq_trap.commits")
    command = [sys.executable, RUN_TOP, "--elf", args.elf, "--events", events_path, "--irq-rises", rises_path]
    if "--out" not in extra:
        command += ["--out", commits_path]
    else:
        commits_path = extra[extra.index("--out") + 1]
    status = subprocess.run(command + extra, check=False).returncode

    try:
        labels = symbols(args.elf)
        if not labels:
            raise ValueError(f"{args.elf}: no {PREFIX} labels")
        rises = {}
        with open(rises_path, encoding="ascii") as handle:
            for line in handle:
                if line.strip():
                    cycle, cause = line.split()
                    rises.setdefault(int(cause, 16), []).append(int(cycle))
        found = offsets(labels, read_events(events_path), read_commits(commits_path), rises)
    except (OSError, ValueError) as error:
        print(f"check_top_irq_trap: {error}", file=sys.stderr)
        return 2

    kinds = {}
    for (kind, _), offset in found.items():
        kinds.setdefault(kind, set()).add(offset)
    pairs = 0
    for kind in sorted(kinds):
        wanted = windows.get(kind, windows.get(kind.split("_", 1)[0]))
        if wanted is None:
            print(f"check_top_irq_trap: no window for {kind}", file=sys.stderr)
            status = max(status, 2)
            continue
        missing = sorted(wanted - kinds[kind])
        pairs += len(kinds[kind] & wanted)
        line = f"irq_trap: {kind:24s} offsets {','.join(f'{value:+d}' for value in sorted(kinds[kind]))}"
        if missing:
            line += f"  missing {','.join(f'{value:+d}' for value in missing)}"
            status = max(status, 1)
        print(line)
    print(f"irq_trap: {len(kinds)} kinds, {pairs} pairs of kind and offset inside their windows")
    return status


if __name__ == "__main__":
    sys.exit(main())
