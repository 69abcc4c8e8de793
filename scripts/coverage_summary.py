#!/usr/bin/env python3
# ============================================================================
# coverage_summary.py  Merge coverage data and sum it per unit
# ============================================================================

import argparse
import json
import re
import shlex
import subprocess
import sys
from pathlib import Path

MERGE_TIMEOUT = 900
HOLE_GAP = 3
HOLES_PRINTED = 10


class CoverageError(Exception):
    pass


# ============================================================================
# Inputs
# ============================================================================


def data_files(results_path):
    """Data files of the passing seeds. A passing seed without one is an error."""
    if not results_path.is_file():
        raise CoverageError(f"no test results {results_path}, so no test ran")
    try:
        results = json.loads(results_path.read_text(encoding="utf-8"))
    except ValueError as error:
        raise CoverageError(f"cannot read {results_path}: {error}") from None

    files = []
    missing = []
    for result in results:
        if result.get("status") != "pass":
            continue
        if not result.get("log"):
            raise CoverageError(f"{result['test']} seed {result['seed']} passed without a log")
        path = Path(result["log"]).parent / "coverage.dat"
        if path.is_file() and path.stat().st_size > 0:
            files.append(path)
        else:
            missing.append(f"{result['test']} seed {result['seed']}")
    if missing:
        raise CoverageError("passing seeds wrote no coverage data: " + ", ".join(missing))
    if not files:
        raise CoverageError("no seed passed, so there is no coverage data")
    failed = len([result for result in results if result.get("status") != "pass"])
    return files, failed


def listed_files(list_path, root):
    """Source files of a file list, nested lists included."""
    names = []
    for raw in list_path.read_text(encoding="utf-8").splitlines():
        line = raw.split("//", 1)[0].strip()
        if not line or line.startswith("+") or line.startswith("--"):
            continue
        words = line.split()
        if words[0] == "-f":
            names.extend(listed_files(root / words[1], root))
        elif not line.startswith("-"):
            names.append(line)
    return names


def read_exclusions(path, root):
    """Exclusions as {file: {line: reason}}; every entry must find exactly one line."""
    excluded = {}
    entries = []
    for number, raw in enumerate(path.read_text(encoding="utf-8").splitlines(), start=1):
        origin = f"{path}:{number}"
        try:
            words = shlex.split(raw, comments=True)
        except ValueError as error:
            raise CoverageError(f"{origin}: {error}") from None
        if not words:
            continue
        if len(words) < 4 or not words[1].isdigit() or int(words[1]) < 1:
            raise CoverageError(f"{origin}: need a file, a line count, the text of the first line and a reason")
        name, count, anchor, reason = words[0], int(words[1]), words[2], " ".join(words[3:])

        source = root / name
        if not source.is_file():
            raise CoverageError(f"{origin}: no file {name}")
        lines = source.read_text(encoding="utf-8").splitlines()
        found = [index for index, text in enumerate(lines, start=1) if anchor in text]
        if len(found) != 1:
            raise CoverageError(f"{origin}: '{anchor}' is on {len(found)} lines of {name}, not one")
        first = found[0]
        for line in range(first, first + count):
            excluded.setdefault(name, {})[line] = reason
        entries.append((name, first, first + count - 1, reason))
    return excluded, entries


def declared_points(list_path, root):
    """Labelled cover properties of the sources of a file list as {(file, label): line}."""
    pattern = re.compile(r"\b(\w+)\s*:\s*(cover)\s+property\b")
    points = {}
    for name in listed_files(list_path, root):
        path = root / name
        if not path.is_file():
            raise CoverageError(f"{list_path} names a missing file {name}")
        text = path.read_text(encoding="utf-8", errors="replace")
        for match in pattern.finditer(text):
            points[(name, match.group(1))] = text.count("\n", 0, match.start(2)) + 1
    return points


# ============================================================================
# Merge and parse
# ============================================================================


def merge(template, inputs, merged, info):
    argv = []
    for word in shlex.split(template):
        if word == "{inputs}":
            argv.extend(str(path) for path in inputs)
        else:
            argv.append(word.format(merged=merged, info=info))
    try:
        process = subprocess.run(argv, capture_output=True, text=True, timeout=MERGE_TIMEOUT)
    except (OSError, subprocess.TimeoutExpired) as error:
        raise CoverageError(f"the merge did not run: {error}") from None
    if process.returncode != 0:
        raise CoverageError(f"the merge exited {process.returncode}: {process.stderr.strip()[-400:]}")
    for path in (merged, info):
        if not path.is_file() or path.stat().st_size == 0:
            raise CoverageError(f"the merge wrote no {path.name}")


def edited_since(stamp, root, names):
    """Sources newer than the stamp."""
    if not stamp.is_file():
        raise CoverageError(f"no start stamp {stamp}")
    start = stamp.stat().st_mtime
    return sorted(name for name in names if (root / name).is_file() and (root / name).stat().st_mtime > start)


def relative(name, root):
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(root))
        except ValueError:
            return str(path)
    return str(path)


def read_info(path, root):
    """lcov records as {file: (lines {line: hits}, branches {(line, block, name): hits})}."""
    files = {}
    current = None
    ignored = {"TN", "LF", "LH", "BRF", "BRH", "FN", "FNDA", "FNF", "FNH"}
    for number, raw in enumerate(path.read_text(encoding="utf-8", errors="replace").splitlines(), start=1):
        line = raw.strip()
        if not line:
            continue
        if line == "end_of_record":
            current = None
            continue
        key, colon, value = line.partition(":")
        try:
            if not colon:
                raise ValueError("no record type")
            if key == "SF":
                current = files.setdefault(relative(value, root), ({}, {}))
            elif key in ignored:
                pass
            elif current is None:
                raise ValueError("record outside a source file")
            elif key == "DA":
                fields = value.split(",")
                line_number, hits = int(fields[0]), int(fields[1])
                current[0][line_number] = max(hits, current[0].get(line_number, 0))
            elif key == "BRDA":
                line_number, block, name, taken = value.split(",", 3)
                hits = 0 if taken == "-" else int(taken)
                branch = (int(line_number), block, name)
                current[1][branch] = max(hits, current[1].get(branch, 0))
            else:
                raise ValueError(f"unknown record {key}")
        except ValueError as error:
            raise CoverageError(f"{path}:{number}: cannot read '{line}': {error}") from None
    if not files:
        raise CoverageError(f"{path} holds no source file")
    return files


def read_user_points(path, root):
    """Cover points of the data file as a list of (file, line, hierarchy, comment, hits)."""
    points = []
    lines = path.read_text(encoding="utf-8", errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path} is not a coverage data file")
    for number, raw in enumerate(lines[1:], start=2):
        if not raw.strip():
            continue
        try:
            if not raw.startswith("C '"):
                raise ValueError("not a point")
            body, _, count = raw[3:].rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in body.split("\x01") if item)
            hits = int(count)
        except ValueError as error:
            raise CoverageError(f"{path}:{number}: cannot read a point: {error}") from None
        if fields.get("t") == "user":
            name = relative(fields.get("f", ""), root)
            points.append((name, int(fields.get("l", 0)), fields.get("h", ""), fields.get("o", ""), hits))
    return points


# ============================================================================
# Figures
# ============================================================================


def unit_of(name):
    parts = Path(name).parts
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def holes_of(lines, excluded):
    """Uncovered line ranges, neighbours closer than HOLE_GAP joined."""
    missed = sorted(line for line, hits in lines.items() if hits == 0 and line not in excluded)
    ranges = []
    for line in missed:
        if ranges and line - ranges[-1][1] <= HOLE_GAP:
            ranges[-1][1] = line
            ranges[-1][2] += 1
        else:
            ranges.append([line, line, 1])
    return ranges


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage data of a test run and sum it per RTL unit.")
    parser.add_argument("--results", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--merge", required=True, help="merge command with {merged}, {info} and {inputs}")
    parser.add_argument("--files", required=True, type=Path, help="file list of the design")
    parser.add_argument("--exclusions", required=True, type=Path)
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--gate", type=int, default=0,
                        help="1 fails the run below the target or with a cover point never hit")
    parser.add_argument("--points", type=Path, default=None,
                        help="file list whose labelled cover properties must all appear in the data")
    parser.add_argument("--started", type=Path, default=None, help="file touched when the run started")
    parser.add_argument("--root", type=Path, default=Path.cwd())
    args = parser.parse_args()
    root = args.root.resolve()

    try:
        inputs, failed = data_files(args.results)
        excluded, entries = read_exclusions(args.exclusions, root)
        design = [name for name in listed_files(args.files, root) if unit_of(name)]
        merged = args.out / "merged.dat"
        info = args.out / "merged.info"
        merge(args.merge, inputs, merged, info)
        records = read_info(info, root)
        user_points = read_user_points(merged, root)
        declared = declared_points(args.points, root) if args.points else {}
        if args.started:
            edited = edited_since(args.started, root, set(design) | set(records))
            if edited:
                raise CoverageError("edited during the run, so the data mixes versions: " + ", ".join(edited))
    except (OSError, CoverageError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 2

    # Per file and per unit
    empty = ({}, {})
    names = sorted(set(design) | {name for name in records if unit_of(name)})
    units = {}
    holes = []
    untaken = []
    unused = []
    for name in names:
        lines, branches = records.get(name, empty)
        skip = excluded.get(name, {})
        unit = units.setdefault(unit_of(name), {"lines": [0, 0], "branches": [0, 0], "excluded": 0})
        if name not in records:
            unused.append(name)
        for line, hits in lines.items():
            if line in skip:
                unit["excluded"] += 1
                continue
            unit["lines"][1] += 1
            unit["lines"][0] += hits > 0
        for (line, _, _), hits in branches.items():
            if line in skip:
                unit["excluded"] += 1
                continue
            unit["branches"][1] += 1
            unit["branches"][0] += hits > 0
        source = (root / name).read_text(encoding="utf-8", errors="replace").splitlines()
        for first, last, count in holes_of(lines, skip):
            text = source[first - 1].strip() if first <= len(source) else ""
            holes.append((count, name, first, last, text))
        for (line, _, label), hits in sorted(branches.items()):
            if hits == 0 and line not in skip and lines.get(line, 0) > 0:
                text = source[line - 1].strip() if line <= len(source) else ""
                untaken.append(f"      {name}:{line}  {label}  {text}")

    total_lines = [sum(unit["lines"][index] for unit in units.values()) for index in (0, 1)]
    total_branches = [sum(unit["branches"][index] for unit in units.values()) for index in (0, 1)]
    line_figure = percent(*total_lines)
    branch_figure = percent(*total_branches)
    met = line_figure >= args.target and branch_figure >= args.target
    # A cover point counts once however many instances carry it
    covers = {}
    for name, line, _, comment, hits in user_points:
        covers[(name, line, comment)] = covers.get((name, line, comment), 0) + hits
    # A declared point that no passing seed elaborated counts as never hit
    seen = {(name, comment) for name, _, comment in covers}
    for (name, label), line in declared.items():
        if (name, label) not in seen:
            covers[(name, line, label)] = 0
    user_hit = len([hits for hits in covers.values() if hits > 0])
    never_hit = sorted(point for point, hits in covers.items() if hits == 0)
    points_met = bool(covers) and not never_hit

    # Summary
    report = [f"Coverage of rtl/ over {len(inputs)} passing seeds ({failed} seeds failed and are not counted)", ""]
    report.append(f"{'unit':<10}{'lines':>16}{'':>9}{'branches':>16}{'':>9}{'excluded':>10}")
    for unit, figures in sorted(units.items()):
        line_hit, line_total = figures["lines"]
        if not line_total and not figures["branches"][1]:
            continue
        branch_hit, branch_total = figures["branches"]
        report.append(
            f"{unit:<10}{line_hit:>8} / {line_total:<5}{percent(line_hit, line_total):>8.1f}%"
            f"{branch_hit:>8} / {branch_total:<5}{percent(branch_hit, branch_total):>8.1f}%{figures['excluded']:>10}"
        )
    report.append(
        f"{'total':<10}{total_lines[0]:>8} / {total_lines[1]:<5}{line_figure:>8.1f}%"
        f"{total_branches[0]:>8} / {total_branches[1]:<5}{branch_figure:>8.1f}%"
        f"{sum(unit['excluded'] for unit in units.values()):>10}"
    )
    report.append("")
    if covers:
        report.append(f"cover points: {user_hit} of {len(covers)} hit")
    else:
        report.append("cover points: the testbenches hold none")
    for name, line, comment in never_hit:
        report.append(f"never hit {comment}  {name}:{line}")
    for name in unused:
        report.append(f"no coverage point in {name}")
    for name, first, last, reason in entries:
        report.append(f"excluded {name}:{first}-{last}  {reason}")
    state = "on" if args.gate else "off"
    verdict = "met" if met else "missed"
    report.append(f"gate ({state}): {args.target:g}% of lines and branches {verdict}, "
                  f"lines {line_figure:.1f}%, branches {branch_figure:.1f}%, "
                  f"cover points {'all hit' if points_met else 'missed'}")
    text = "\n".join(report) + "\n"
    (args.out / "summary.txt").write_text(text, encoding="utf-8")
    print(text, end="")

    # Holes, largest first, and the cover points never hit
    holes.sort(key=lambda hole: (-hole[0], hole[1], hole[2]))
    listing = [f"{count:>4}  {name}:{first}-{last}  {text}" for count, name, first, last, text in holes]
    listing += ["", "branches not taken on lines that ran:"] + untaken
    listing += ["", "cover points never hit:"]
    listing += [f"      {name}:{line}  {comment}" for name, line, comment in never_hit]
    (args.out / "holes.txt").write_text("\n".join(listing) + "\n", encoding="utf-8")
    print(f"largest holes ({args.out / 'holes.txt'}):")
    for line in listing[:min(len(holes), HOLES_PRINTED)]:
        print(line)

    # The gate also needs every cover point hit, and a run without any fails
    if args.gate and not (met and points_met):
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
