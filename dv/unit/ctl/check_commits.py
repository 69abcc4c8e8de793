#!/usr/bin/env python3
# ============================================================================
# check_commits.py  Controller commit trace against the ISA simulator and model
# ============================================================================

import argparse
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
PUSH_FIELDS = 8
LINK_OFFSET = 0x8000_0000


def run(command, log):
    with open(log, "w", encoding="ascii") as out:
        out.write("$ " + " ".join(str(word) for word in command) + "\n")
        out.flush()
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, check=False).returncode


def last_line(path):
    lines = Path(path).read_text(encoding="ascii", errors="replace").splitlines()
    return lines[-1] if lines else f"{path} is empty"


def short_form(trace, out):
    """PC INSN RD VALUE CYCLE, RD in decimal, to PC INSN RD VALUE in hex."""
    count = 0
    with open(trace, encoding="ascii") as lines, open(out, "w", encoding="ascii") as short:
        for number, line in enumerate(lines, start=1):
            words = line.split()
            if len(words) != 5:
                raise ValueError(f"{trace}:{number}: expected PC INSN RD VALUE CYCLE")
            short.write(f"{words[0]} {words[1]} {int(words[2]):02x} {words[3]}\n")
            count += 1
    return count


def read_pushes(path):
    with open(path, encoding="ascii") as lines:
        return [line.split()[:PUSH_FIELDS] for line in lines if line.strip()]


# ============================================================================
# Checks
# ============================================================================


def check_iss(elf, trace, folder):
    if short_form(trace, folder / "commit.short") == 0:
        print(f"check_commits: {trace} holds no commit")
        return False
    iss_log = folder / "commit.iss"
    reference = Path(elf).with_suffix(".ref.elf")
    command = [sys.executable, ROOT / "scripts" / "iss_commits.py", reference, iss_log]
    if run(command, folder / "iss.log") != 0:
        print(f"check_commits: the ISA simulator failed, see {folder / 'iss.log'}")
        return False
    compare = [sys.executable, ROOT / "scripts" / "compare_commits.py", "--link-offset", hex(LINK_OFFSET)]
    log = folder / "compare_iss.log"
    code = run(compare + [iss_log, folder / "commit.short"], log)
    print(last_line(log))
    return code == 0


def check_model(elf, trace, folder, expected):
    if expected is None:
        expected = folder / "commit.model"
        if run([sys.executable, ROOT / "dv" / "model" / "run_ctl.py", "--elf", elf, "--out", expected], folder / "model.log") != 0:
            print(f"check_commits: the model failed, see {folder / 'model.log'}")
            return False
    log = folder / "compare_model.log"
    code = run([sys.executable, ROOT / "dv" / "model" / "compare_trace.py", expected, trace], log)
    print(last_line(log))
    return code == 0


def check_pushes(expected, actual):
    want = read_pushes(expected)
    got = read_pushes(actual)
    for index, (left, right) in enumerate(zip(want, got)):
        if left != right:
            print(f"check_commits: push {index} differs\n  expected {' '.join(left)}\n  actual   {' '.join(right)}")
            return False
    if len(want) != len(got):
        print(f"check_commits: {len(want)} pushes expected, {len(got)} made")
        return False
    print(f"check_commits: {len(want)} pushes match")
    return True


def main():
    parser = argparse.ArgumentParser(description="Compare a controller commit trace with the ISA simulator and the model.")
    parser.add_argument("elf", help="linked program")
    parser.add_argument("trace", help="commit trace of the controller")
    parser.add_argument("--iss", action="store_true", help="compare with the ISA reference")
    parser.add_argument("--model", action="store_true", help="compare every cycle with the model, run without a scenario")
    parser.add_argument("--model-trace", help="compare every cycle with this trace of the model")
    parser.add_argument("--model-pushes", help="vector queue pushes of the model")
    parser.add_argument("--pushes", help="vector queue pushes of the testbench")
    args = parser.parse_args()

    trace = Path(args.trace)
    folder = trace.parent
    if not (args.iss or args.model or args.model_trace):
        print("check_commits: nothing to compare")
        return 2
    if bool(args.model_pushes) != bool(args.pushes):
        print("check_commits: --model-pushes and --pushes go together")
        return 2

    try:
        passed = True
        if args.iss:
            passed &= check_iss(args.elf, trace, folder)
        if args.model or args.model_trace:
            passed &= check_model(args.elf, trace, folder, args.model_trace)
        if args.pushes:
            passed &= check_pushes(args.model_pushes, args.pushes)
    except (OSError, ValueError) as error:
        print(f"check_commits: {error}")
        return 1
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
