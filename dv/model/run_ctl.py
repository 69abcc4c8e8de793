#!/usr/bin/env python3
# ============================================================================
# run_ctl.py  Predicted commit trace of a controller program
# ============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mbp_model import iss  # noqa: E402
from mbp_model.ctl_timing import Controller, ModelError  # noqa: E402
from mbp_model.scenario import load_scenario  # noqa: E402


def load_program(args):
    if args.elf:
        return iss.read_elf(args.elf)
    words = iss.read_hex_words(args.itcm)
    data = iss.words_to_bytes(iss.read_hex_words(args.dtcm)) if args.dtcm else b""
    if len(words) * 4 > iss.ITCM_BYTES or len(data) > iss.DTCM_BYTES:
        raise ValueError("an image is larger than its TCM")
    return words, data


def main():
    parser = argparse.ArgumentParser(description="Write the commit trace (PC INSN RD VALUE CYCLE) the model predicts.")
    program = parser.add_mutually_exclusive_group(required=True)
    program.add_argument("--elf", help="linked program")
    program.add_argument("--itcm", help="ITCM image, $readmemh words")
    parser.add_argument("--dtcm", help="DTCM image, $readmemh words")
    parser.add_argument("--scenario", help="JSON file of job starts, interrupts, register reads and queue timing")
    parser.add_argument("--out", required=True, help="commit trace to write")
    parser.add_argument("--events", help="file for traps, interrupts and job starts")
    parser.add_argument("--pushes", help="file for vector queue pushes")
    parser.add_argument("--stimulus", help="file for the scenario in the testbench's line format")
    args = parser.parse_args()

    try:
        words, data = load_program(args)
        scenario = load_scenario(args.scenario)
    except (OSError, ValueError, KeyError) as error:
        print(f"run_ctl: {error}", file=sys.stderr)
        return 2

    if args.stimulus:
        scenario.write_stimulus(args.stimulus)

    controller = Controller(words, data, scenario)
    status = 0
    try:
        controller.run()
    except (ModelError, iss.ProgramError) as error:
        print(f"run_ctl: {error}", file=sys.stderr)
        status = 1

    with open(args.out, "w", encoding="ascii") as trace:
        for commit in controller.commits:
            trace.write(commit.line() + "\n")
    if args.events:
        with open(args.events, "w", encoding="ascii") as events:
            for event in controller.events:
                events.write(event.line() + "\n")
    if args.pushes:
        with open(args.pushes, "w", encoding="ascii") as pushes:
            for push in controller.pushes:
                start = "-" if push.start is None else str(push.start)
                pushes.write(
                    f"{push.cycle} {push.cluster} {push.vclass} {push.func} {push.mods} "
                    f"{push.rs1_value:08x} {push.rs2_value:08x} {push.pc:08x} {start}\n"
                )

    if status == 0:
        print(
            f"run_ctl: {len(controller.commits)} instructions, end value {controller.end_value:#x} "
            f"in cycle {controller.end_cycle}"
        )
    return status


if __name__ == "__main__":
    sys.exit(main())
