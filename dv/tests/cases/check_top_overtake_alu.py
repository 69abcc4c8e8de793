#!/usr/bin/env python3
# ============================================================================
# check_top_overtake_alu.py  ALU copies against the MAC results they read
# ============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from mbp_model.dma import ROW_BYTES, read_rows  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description="Compare the saved copy bank with the saved store bank, row by row.")
    parser.add_argument("--sysmem", required=True, help="final system memory image of the testbench")
    parser.add_argument("--store", type=lambda text: int(text, 0), required=True, help="system address of the saved store bank")
    parser.add_argument("--copy", type=lambda text: int(text, 0), required=True, help="system address of the saved copy bank")
    parser.add_argument("--rows", type=int, required=True, help="rows written by the cases")
    args = parser.parse_args()
    try:
        rows = read_rows(args.sysmem)
    except (OSError, ValueError) as error:
        print(f"check_top_overtake_alu: {error}", file=sys.stderr)
        return 2

    # A row missing on either side is a mismatch
    bad = 0
    for row in range(args.rows):
        store = rows.get(args.store // ROW_BYTES + row)
        copy = rows.get(args.copy // ROW_BYTES + row)
        if store is None or copy is None or store != copy:
            bad += 1
            left = "no row" if store is None else f"{store:032x}"
            right = "no row" if copy is None else f"{copy:032x}"
            print(f"row {row}: stored {left}, copied {right}")
    print(f"check_top_overtake_alu: {args.rows} rows compared, {bad} differ")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
