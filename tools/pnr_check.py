#!/usr/bin/env python3
# ============================================================================
# pnr_check.py  Release checks on a finished layout run
# ============================================================================

import argparse
import json
import re
import sys
from pathlib import Path


def load_metrics(folder, step):
    files = list(folder.glob(f"logs/*/*/*/{step}.json"))
    if len(files) != 1:
        raise FileNotFoundError(f"{step}.json not found once under {folder}/logs")
    return json.loads(files[0].read_text())


def corner_slacks(folder):
    files = list(folder.glob("reports/*/*/*/6_finish.rpt"))
    if len(files) != 1:
        raise FileNotFoundError(f"6_finish.rpt not found once under {folder}/reports")
    text = files[0].read_text()
    slacks = {}
    for block in re.split(r"^Startpoint: ", text, flags=re.MULTILINE)[1:]:
        kind = re.search(r"^Path Type: (min|max)$", block, re.MULTILINE)
        corner = re.search(r"^Corner: (\S+)$", block, re.MULTILINE)
        slack = re.search(r"^\s+(-?[0-9.]+)\s+slack", block, re.MULTILINE)
        if kind and corner and slack:
            key = (corner.group(1), "hold" if kind.group(1) == "min" else "setup")
            slacks[key] = min(slacks.get(key, float(slack.group(1))), float(slack.group(1)))
    return slacks


def unrouted_nets(folder):
    files = list(folder.glob("results/*/*/*/6_final.def"))
    if len(files) != 1:
        raise FileNotFoundError(f"6_final.def not found once under {folder}/results")
    text = files[0].read_text()
    start = text.index("\nNETS ")
    body = text[start:text.index("\nEND NETS", start)]

    # Nets of one pin, such as unread outputs, have nothing to route
    count = 0
    for net in re.split(r";\s*\n\s*- ", body)[1:]:
        pins = re.findall(r"\(\s*\S+\s+\S+\s*\)", net.split("+", 1)[0])
        if len(pins) >= 2 and "ROUTED" not in net:
            count += 1
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, type=Path)
    args = parser.parse_args()

    try:
        route = load_metrics(args.dir, "5_2_route")
        final = load_metrics(args.dir, "6_report")
        corners = corner_slacks(args.dir)
        unrouted = unrouted_nets(args.dir)
    except (FileNotFoundError, ValueError) as problem:
        print(f"pnr check: {problem}", file=sys.stderr)
        return 1

    # A limit count that the report lacks leaves the sum missing
    limits = [final.get(f"finish__timing__drv__{kind}") for kind in ("max_slew", "max_cap", "max_fanout")]
    limit_violations = None if None in limits else sum(limits)

    checks = [
        ("nets of two or more pins left unrouted", unrouted, lambda value: value == 0),
        ("router DRC violations", route.get("detailedroute__route__drc_errors"), lambda value: value == 0),
        ("antenna violating nets", route.get("detailedroute__antenna__violating__nets"), lambda value: value == 0),
        ("setup worst slack (ps)", final.get("finish__timing__setup__ws"), lambda value: value >= 0),
        ("hold worst slack (ps)", final.get("finish__timing__hold__ws"), lambda value: value >= 0),
        ("setup total negative slack (ps)", final.get("finish__timing__setup__tns"), None),
        ("hold total negative slack (ps)", final.get("finish__timing__hold__tns"), None),
        ("max slew, cap, fanout violations", limit_violations, lambda value: value == 0),
        ("instances", final.get("finish__design__instance__count__stdcell"), None),
        ("macros", final.get("finish__design__instance__count__macros"), None),
        ("core area (um2)", final.get("finish__design__core__area"), None),
        ("utilization", final.get("finish__design__instance__utilization"), None),
    ]
    for (corner, kind), slack in sorted(corners.items()):
        checks.append((f"{kind} slack at {corner}, worst reported path (ps)", slack, None))

    failed = 0
    for name, value, rule in checks:
        if value is None:
            status = "MISSING"
            failed += 1
        elif rule is None:
            status = ""
        elif rule(value):
            status = "pass"
        else:
            status = "FAIL"
            failed += 1
        shown = f"{value:.2f}" if isinstance(value, float) else str(value)
        print(f"  {name:<48} {shown:>14}  {status}")

    print(f"pnr check: {'failed' if failed else 'passed'} ({failed} of the checks failed or missing)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
