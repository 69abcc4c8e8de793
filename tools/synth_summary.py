#!/usr/bin/env python3
# ============================================================================
# synth_summary.py  Timing and area summary of a synthesis run
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

MACRO_PATTERN = re.compile(r"^fake")
REGISTER_PATTERN = re.compile(r"^(DFF|DHL|DLL|SDF|ASYNC_DFF)")


class MissingSection(Exception):
    pass


def read(path):
    if not path.is_file():
        raise MissingSection(f"{path.name} is missing")
    return path.read_text()


# ----------------------------------------------------------------------------
# Report readers
# ----------------------------------------------------------------------------


def read_results(folder):
    text = read(folder / "results.rpt")
    fields = {
        "cells": r"^cells (\d+)$",
        "registers": r"^registers (\d+)$",
        "area": r"^area ([0-9.]+)$",
        "wns": r"^worst slack (\S+)$",
        "tns": r"^total negative slack (\S+)$",
    }
    results = {}
    for name, pattern in fields.items():
        match = re.search(pattern, text, re.MULTILINE)
        if not match:
            raise MissingSection(f"results.rpt has no '{name}' line")
        results[name] = match.group(1)
    return results


def read_estimate(folder):
    text = read(folder / "synth.log")
    match = re.search(r"\[FLOW-040\] .*?clock of \d+ ps (is|was) (\w+)\D*(\d+) ps", text)
    if not match:
        raise MissingSection("synth.log has no FLOW-040 note with the estimated slack")
    slack = int(match.group(3))
    return slack if match.group(2) == "met" else -slack


def variant_instances(folder):
    """Instance names of the parameter variants (m__hash, m$1) that the netlist holds."""
    pattern = re.compile(r"^\s+(\S+(?:__\w+|\$\w+))\s+\\?(\S+)\s*\($")
    found = {}
    netlist = next(iter(sorted(folder.glob("*.v"))), None)
    if netlist is None:
        return found
    with open(netlist) as handle:
        for line in handle:
            match = pattern.match(line)
            if match:
                found.setdefault(match.group(1), []).append(match.group(2))
    return found


def section_of(unit, sections, variants):
    """cells.rpt section of a unit, also when synthesis wrote its module as a variant."""
    module, instance = unit
    if module in sections:
        return module
    local = instance.rsplit("/", 1)[-1]
    for name, instances in variants.items():
        if re.match(re.escape(module) + r"(__|\$)", name) and local in instances and name in sections:
            return name
    raise MissingSection(f"cells.rpt has no section for {module} ({instance})")


def read_cells(folder, units):
    text = read(folder / "cells.rpt")
    sections = {}
    for block in re.split(r"^=== ", text, flags=re.MULTILINE)[1:]:
        name, _, body = block.partition(" ===")
        sections[name.strip()] = body
    if "design hierarchy" not in sections:
        raise MissingSection("cells.rpt has no design hierarchy section")

    variants = variant_instances(folder)
    counts = {}
    for unit in units + [("design hierarchy", "")]:
        module = section_of(unit, sections, variants)
        body = sections[module]
        total = re.search(r"^\s+(\d+)\s+([0-9.]+) cells$", body, re.MULTILINE)
        if not total:
            raise MissingSection(f"cells.rpt has no cell total for {module}")
        registers = 0
        macros = 0
        macro_area = 0.0
        for count, area, cell in re.findall(r"^\s+(\d+)\s+([0-9.]+)\s+(\S+)$", body, re.MULTILINE):
            if REGISTER_PATTERN.match(cell):
                registers += int(count)
            if MACRO_PATTERN.match(cell):
                macros += int(count)
                macro_area += float(area)
        counts[unit] = {
            "cells": int(total.group(1)),
            "area": float(total.group(2)),
            "registers": registers,
            "macros": macros,
            "macro_area": macro_area,
        }
    return counts


def read_endpoints(folder):
    text = read(folder / "endpoints.rpt")
    endpoints = re.findall(r"^Endpoint (\S+), slack ([-0-9.e+]+)", text, re.MULTILINE)
    if not endpoints:
        raise MissingSection("endpoints.rpt lists no endpoint")
    return [(name, float(slack)) for name, slack in endpoints]


def read_paths(folder, expected):
    text = read(folder / "paths.rpt")
    paths = []
    for block in re.split(r"^(?=Endpoint )", text, flags=re.MULTILINE)[1:]:
        head = re.match(r"Endpoint (\S+), slack ([-0-9.e+]+)\S*\nStartpoint ([^\s,]+)", block)
        if not head:
            raise MissingSection("paths.rpt has a path without endpoint, slack or startpoint")
        stages = re.findall(r"^\s+\S+\s+\S+ [v^]\s+\d+\s+\S+\s+\S+\s+(\S+) -> (\S+) \((\S+)\)", block, re.MULTILINE)
        if not stages:
            raise MissingSection(f"paths.rpt has no cells on the path to {head.group(1)}")
        levels = sum(1 for pin, _, cell in stages if not (pin.endswith("/CLK") or MACRO_PATTERN.match(cell)))
        paths.append({
            "end": head.group(1),
            "slack": float(head.group(2)),
            "start": head.group(3),
            "levels": levels,
        })
    if len(paths) < expected:
        raise MissingSection(f"paths.rpt holds {len(paths)} paths, fewer than the {expected} asked for")
    return paths


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------


def unit_of(name, units):
    best = ("mbp_top", "")
    best_length = 0
    for module, instance in units:
        prefix = instance + "/"
        if name.startswith(prefix) and len(prefix) > best_length:
            best = (module, instance)
            best_length = len(prefix)
    return best


def label_of(unit, units):
    """Module name, with the first instance level where the module is listed twice."""
    module, instance = unit
    if sum(1 for other, _ in units if other == module) > 1:
        return module + ":" + re.split(r"[./]", instance)[0]
    return module


def register_name(pin):
    name = re.sub(r"\$_[A-Za-z0-9_]*_/\w+$", "", pin)
    return re.sub(r"/(CLK|D|QN?)$", "", name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--units", required=True)
    parser.add_argument("--paths", type=int, default=10)
    args = parser.parse_args()

    units = [tuple(word.split("=", 1)) for word in args.units.split()]
    top = ("mbp_top", "")

    try:
        results = read_results(args.dir)
        estimate = read_estimate(args.dir)
        cells = read_cells(args.dir, units + [top])
        endpoints = read_endpoints(args.dir)
        paths = read_paths(args.dir, args.paths)
    except MissingSection as problem:
        print(f"synth summary: {problem}", file=sys.stderr)
        return 1

    worst = {}
    failing = {}
    for name, slack in endpoints:
        unit = unit_of(name, units)
        worst[unit] = min(worst.get(unit, slack), slack)
        if slack < 0:
            failing[unit] = failing.get(unit, 0) + 1

    design = cells[("design hierarchy", "")]
    print("Top")
    print(f"  cells                  {results['cells']:>12}")
    print(f"  registers              {results['registers']:>12}")
    print(f"  macros                 {design['macros']:>12}")
    print(f"  area (um2)             {float(results['area']):>12.1f}")
    print(f"  macro area (um2)       {design['macro_area']:>12.1f}")
    print(f"  worst slack (ps)       {float(results['wns']):>12.1f}")
    print(f"  total neg. slack (ps)  {float(results['tns']):>12.1f}")
    print(f"  failing endpoints      {sum(failing.values()):>12}")
    print(f"  estimated slack (ps)   {estimate:>12}")
    print()

    print("Units")
    print(f"  {'unit':<18} {'cells':>8} {'registers':>10} {'macros':>7} {'area um2':>10} {'WNS ps':>9} {'failing':>8}")
    for unit in units + [top]:
        count = cells[unit]
        slack = worst.get(unit)
        slack_text = f"{slack:9.1f}" if slack is not None else f"{'none':>9}"
        print(f"  {label_of(unit, units):<18} {count['cells']:>8} {count['registers']:>10} {count['macros']:>7} "
              f"{count['area']:>10.1f} {slack_text} {failing.get(unit, 0):>8}")
    print()

    print("Worst paths, one for each register group")
    print(f"  {'slack ps':>9} {'levels':>6}  {'unit':<18} start -> end")
    for path in paths:
        unit = label_of(unit_of(path["end"], units), units)
        print(f"  {path['slack']:9.1f} {path['levels']:>6}  {unit:<18} "
              f"{register_name(path['start'])} -> {register_name(path['end'])}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
