#!/usr/bin/env python3
# ============================================================================
# mutant_run.py  Apply mutant rows to a copy and run their tests
# ============================================================================

import argparse
import csv
import json
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
WAIVED = "waived:"
PROVED = "proved:"
MAX_WAIVED = 2
SKIPPED_IN_COPY = {".git", "build"}


def read_table(path):
    with open(path, encoding="utf-8", newline="") as table:
        reader = csv.reader(table, delimiter="\t", quoting=csv.QUOTE_NONE)
        header = next(reader, None)
        if header != COLUMNS:
            raise ValueError(f"{path}: the header must be {' '.join(COLUMNS)}")
        rows = []
        for number, fields in enumerate(reader, start=2):
            if not any(fields):
                continue
            if len(fields) != len(COLUMNS):
                raise ValueError(f"{path}:{number}: expected {len(COLUMNS)} tab-separated fields, found {len(fields)}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_names(path):
    names = []
    for raw in Path(path).read_text(encoding="utf-8").splitlines():
        line = raw.split("#", 1)[0].strip()
        if line:
            names.append(line)
    return names


def copy_tree(root, target, skipped):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(root, target, ignore=lambda folder, names: [n for n in names if n in skipped and Path(folder) == root])


def apply(row, tree):
    """Write the mutant into the copy; return a note, or raise LookupError if its line is gone."""
    path = tree / row["file"]
    if not path.is_file():
        raise LookupError(f"{row['file']} is gone")
    lines = path.read_text(encoding="utf-8").split("\n")
    number = int(row["line"])
    note = ""
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [k + 1 for k, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            raise LookupError(f"line {number} of {row['file']} no longer reads '{row['old']}'")
        note = f"line moved from {number} to {matches[0]}"
        number = matches[0]
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines), encoding="utf-8")
    return note


def run_test(root, test, test_list, build_dir):
    """Run one test through the test runner; return the set of statuses of its seeds."""
    results = build_dir / "results.json"
    if results.exists():
        results.unlink()
    command = [
        sys.executable,
        str(root / "scripts" / "run_tests.py"),
        "--root",
        str(root),
        "--list",
        str(root / test_list),
        "--only",
        test,
        "--jobs",
        "1",
        "--build-dir",
        str(build_dir),
        "--results",
        str(results),
        "--prune-builds",
    ]
    with open(build_dir.parent / f"{build_dir.name}.log", "w", encoding="utf-8") as log:
        subprocess.run(command, cwd=root, stdout=log, stderr=subprocess.STDOUT, check=False)
    if not results.exists():
        return {"error"}
    return {result["status"] for result in json.loads(results.read_text(encoding="utf-8"))}


def verdict(statuses):
    if "fail" in statuses:
        return "killed"
    if statuses == {"pass"}:
        return "survived"
    if "build-error" in statuses:
        return "not built"
    if "timeout" in statuses:
        return "timed out"
    return "could not run"


def check_mutant(root, row, tree, folder, test_list, note):
    """Run the mutated copy's test, or its equivalence proof; return outcome and note."""
    if row["test"].startswith(PROVED):
        command = row["test"][len(PROVED) :].strip()
        with open(folder / "proof.log", "w", encoding="utf-8") as log:
            result = subprocess.run(
                f"{command} {tree} {folder / 'proof'}", shell=True, cwd=root, stdout=log, stderr=subprocess.STDOUT
            )
        return ("proved" if result.returncode == 0 else "not proved", command)
    statuses = run_test(tree, row["test"], test_list, folder / "test")
    return (verdict(statuses), note or f"test {row['test']}")


def main():
    parser = argparse.ArgumentParser(description="Run the mutant rows of the joined units.")
    parser.add_argument("--table", required=True, type=Path)
    parser.add_argument("--joined", required=True, type=Path)
    parser.add_argument("--list", required=True, type=Path, help="test list, from the repository root")
    parser.add_argument("--build-dir", required=True, type=Path)
    parser.add_argument("--root", type=Path, default=Path.cwd())
    parser.add_argument("--ids", default="", help="comma-separated rows to run, joined or not")
    parser.add_argument("--jobs", type=int, default=1, help="rows and baseline tests run at a time")
    args = parser.parse_args()
    root = args.root.resolve()
    build_dir = args.build_dir.resolve()
    skipped = set(SKIPPED_IN_COPY)
    if build_dir.is_relative_to(root):
        skipped.add(build_dir.relative_to(root).parts[0])

    try:
        rows = read_table(args.table)
        joined = read_names(args.joined)
    except (OSError, ValueError) as error:
        print(f"mutant_run: {error}", file=sys.stderr)
        return 2

    if args.ids:
        wanted = set(args.ids.replace(",", " ").split())
        selected = [row for row in rows if row["id"] in wanted]
    else:
        selected = [row for row in rows if row["unit"] in joined]
    waived = [row for row in rows if row["test"].startswith(WAIVED)]
    if len(waived) > MAX_WAIVED:
        print(f"mutant_run: {len(waived)} rows are waived, at most {MAX_WAIVED} may be", file=sys.stderr)
        return 1
    if not selected:
        print("mutant_run: no row to run (no joined unit has rows), so nothing was checked", file=sys.stderr)
        return 1

    outcomes = []

    # Each test must pass on the design as it is, or a kill means nothing
    def run_baseline(test):
        folder = build_dir / "baseline" / test
        folder.mkdir(parents=True, exist_ok=True)
        return run_test(root, test, args.list, folder) == {"pass"}

    tests = sorted({row["test"] for row in selected if row["test"] and not row["test"].startswith((WAIVED, PROVED))})
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        baseline = dict(zip(tests, pool.map(run_baseline, tests)))
    for test in tests:
        print(f"baseline  {test:<32} {'pass' if baseline[test] else 'FAILS'}", flush=True)

    def run_row(row):
        if row["test"].startswith(WAIVED):
            return (row, "waived", row["test"][len(WAIVED) :].strip())
        if not row["test"]:
            return (row, "no test", "the row names no test that catches it")
        if not row["test"].startswith(PROVED) and not baseline[row["test"]]:
            return (row, "baseline fails", f"{row['test']} fails without the mutant")
        folder = build_dir / row["id"]
        tree = folder / "tree"
        copy_tree(root, tree, skipped)
        try:
            note = apply(row, tree)
        except LookupError as error:
            return (row, "line gone", str(error))
        outcome = check_mutant(root, row, tree, folder, args.list, note)
        shutil.rmtree(tree)
        return (row, *outcome)

    # Rows run side by side, each in its own copy, and print in table order
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for outcome in pool.map(run_row, selected):
            row = outcome[0]
            label = f"{row['id']}  {row['unit']:<6} {row['kind']:<8} {row['file']}:{row['line']}"
            outcomes.append(outcome)
            print(f"{label}  {outcome[1]}: {outcome[2]}", flush=True)

    counts = {}
    for _, outcome, _ in outcomes:
        counts[outcome] = counts.get(outcome, 0) + 1
    print()
    print("mutants: " + ", ".join(f"{number} {outcome}" for outcome, number in sorted(counts.items())))
    accepted = counts.get("killed", 0) + counts.get("waived", 0) + counts.get("proved", 0)
    print(f"mutants: {accepted} passed, {len(outcomes) - accepted} failed")
    return 0 if accepted == len(outcomes) else 1


if __name__ == "__main__":
    sys.exit(main())
