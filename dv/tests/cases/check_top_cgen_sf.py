#!/usr/bin/env python3
# ============================================================================
# check_top_cgen_sf.py  OVSF chips of top_cgen_sf from their definition
# ============================================================================

import argparse
import os
import subprocess
import sys

ROW_BYTES = 16
SOURCE = 0x0002_0000
RESULT = 0x0004_0000
LENGTH = 512
COUNTER_MODULO = 512

# Code number, log2 SF field and chip counter of contexts 0 to 6 as the
# program writes them. Context 7 adds a Gold code and is left to the model.
CONTEXTS = [
    (0x1FF, 0, 17),
    (0x155, 1, 5),
    (0x1FF, 10, 0),
    (0x0AB, 11, 300),
    (0x1C3, 12, 511),
    (0x1FF, 13, 100),
    (0x17F, 14, 7),
]


def read_words(path):
    """Sample words of a $readmemh image of 128-bit rows, by byte address."""
    words = {}
    row = 0
    with open(path, encoding="ascii") as image:
        for raw in image:
            for token in raw.split("//", 1)[0].split():
                if token.startswith("@"):
                    row = int(token[1:], 16)
                    continue
                value = int(token, 16)
                for lane in range(4):
                    words[row * ROW_BYTES + 4 * lane] = (value >> (32 * lane)) & 0xFFFF_FFFF
                row += 1
    return words


def signed16(value):
    return value - 0x1_0000 if value & 0x8000 else value


def negate(part):
    return min(32767, -part)


def reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def ovsf_chip(code, log2_sf, counter):
    """+1 or -1: parity of the code AND the reversed counter modulo SF = 2^log2_sf."""
    spread = reverse(counter % (1 << log2_sf), log2_sf)
    return -1 if bin(code & spread).count("1") % 2 else 1


def check(source_path, result_path):
    source = read_words(source_path)
    result = read_words(result_path)
    failures = 0
    for context, (code, log2_sf, start) in enumerate(CONTEXTS):
        negated = 0
        bad = 0
        for n in range(LENGTH):
            word = source.get(SOURCE + 4 * n, 0)
            in_phase, quadrature = signed16(word >> 16), signed16(word & 0xFFFF)

            # Every DESCR advances all eight contexts by 512 chips, so each
            # context starts its own DESCR at its written counter
            if ovsf_chip(code, log2_sf, (start + n) % COUNTER_MODULO) < 0:
                in_phase, quadrature = negate(in_phase), negate(quadrature)
                negated += 1
            expected = ((in_phase & 0xFFFF) << 16) | (quadrature & 0xFFFF)
            got = result.get(RESULT + 4 * (LENGTH * context + n))
            if got != expected:
                if bad < 3:
                    print(f"context {context} element {n}: expected {expected:08x}, got {got}")
                bad += 1
        print(f"context {context}: log2 SF field {log2_sf}, {LENGTH} elements, {negated} negated, {bad} mismatches")
        failures += bad
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sysmem-in", required=True, help="system memory image the testbench loaded")
    parser.add_argument("--sysmem-out", required=True, help="system memory image at the end of the run")
    parser.add_argument("model", nargs=argparse.REMAINDER, help="-- then the arguments of run_top.py")
    args = parser.parse_args()

    status = 0
    model = [word for word in args.model if word != "--"]
    if model:
        here = os.path.dirname(os.path.abspath(__file__))
        script = os.path.join(here, "..", "..", "model", "run_top.py")
        status = subprocess.run([sys.executable, script] + model, check=False).returncode
    try:
        status = max(status, check(args.sysmem_in, args.sysmem_out))
    except OSError as error:
        print(f"check_top_cgen_sf: {error}")
        return 2
    return status


if __name__ == "__main__":
    sys.exit(main())
