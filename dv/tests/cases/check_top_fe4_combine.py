#!/usr/bin/env python3
# ============================================================================
# check_top_fe4_combine.py  Antenna sums and correlations from the store logs
# ============================================================================

import argparse
import sys

from check_top_fe4_logs import model_options, read_stores, run_model

CHANNELS = 4
ROW_BYTES = 16


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def split(word):
    return signed16(word >> 16), signed16(word)


def join(in_phase, quadrature):
    return ((in_phase & 0xFFFF) << 16) | (quadrature & 0xFFFF)


def sat16(value):
    return max(-32768, min(32767, value))


def round_even(value, shift):
    """value / 2^shift, rounded half to even."""
    if shift == 0:
        return value
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def read_image(path):
    """Words of a $readmemh image of 128-bit rows, by byte address."""
    words = {}
    row = 0
    with open(path, encoding="ascii") as image:
        for line in image:
            for token in line.split("//", 1)[0].split():
                if token.startswith("@"):
                    row = int(token[1:], 16)
                    continue
                value = int(token.replace("_", ""), 16)
                for lane in range(4):
                    words[row * ROW_BYTES + 4 * lane] = (value >> (32 * lane)) & 0xFFFF_FFFF
                row += 1
    return words


def number(text):
    return int(text, 0)


def main():
    parser = argparse.ArgumentParser(description="Recompute the four-antenna sums and correlations of the combining jobs.")
    parser.add_argument("--stores", required=True, help="prefix of the testbench's buffer write logs")
    parser.add_argument("--sysmem-in", required=True, help="system memory image loaded at the start")
    parser.add_argument("--sysmem-out", required=True, help="system memory image at the end")
    parser.add_argument("--first-index", type=number, required=True, help="index of the first sample of segment 0")
    parser.add_argument("--segments", type=int, required=True)
    parser.add_argument("--length", type=int, required=True, help="samples in a segment")
    parser.add_argument("--reference", type=number, required=True, help="system address of the reference samples")
    parser.add_argument("--sums", type=number, required=True, help="system address of the saved sums")
    parser.add_argument("--correlations", type=number, required=True, help="system address of the saved correlations")
    parser.add_argument("--shift", type=int, required=True, help="POST shift of the correlation dump")
    parser.add_argument("model", nargs=argparse.REMAINDER, help="-- then the run_top.py options, run first")
    args = parser.parse_args()
    status = run_model(model_options(args.model))

    try:
        stores = [{index: word for _, index, _, _, word in read_stores(args.stores, channel)} for channel in range(CHANNELS)]
        start = read_image(args.sysmem_in)
        final = read_image(args.sysmem_out)
    except (OSError, ValueError) as error:
        print(f"check_top_fe4_combine: {error}", file=sys.stderr)
        return max(status, 2)

    bad = checked = 0
    reference = [split(start.get(args.reference + 4 * offset, 0)) for offset in range(args.length)]
    for segment in range(args.segments):
        total_i = total_q = 0
        for offset in range(args.length):
            index = args.first_index + segment * args.length + offset
            if any(index not in samples for samples in stores):
                print(f"combine: index {index:#x} is missing from a store log")
                return max(status, 1)
            x = [split(samples[index]) for samples in stores]

            # Sum tree of the three ADDs
            low = [sat16(x[0][part] + x[1][part]) for part in (0, 1)]
            high = [sat16(x[2][part] + x[3][part]) for part in (0, 1)]
            expected = join(*(sat16(low[part] + high[part]) for part in (0, 1)))
            address = args.sums + 4 * (segment * args.length + offset)
            seen = final.get(address)
            checked += 1
            if seen != expected:
                bad += 1
                if bad <= 20:
                    print(f"combine: sum of index {index:#x} at {address:#x} expected {expected:08x}, got {seen}")

            # Products with the conjugated reference
            ref_i, ref_q = reference[offset]
            for sample_i, sample_q in x:
                total_i += sample_i * ref_i + sample_q * ref_q
                total_q += sample_q * ref_i - sample_i * ref_q

        expected = join(sat16(round_even(total_i, args.shift)), sat16(round_even(total_q, args.shift)))
        address = args.correlations + 4 * segment
        seen = final.get(address)
        checked += 1
        if seen != expected:
            bad += 1
            print(f"combine: correlation of segment {segment} at {address:#x} expected {expected:08x}, got {seen}")

    print(f"combine: {checked} words recomputed from the store logs, {bad} differ")
    return max(status, 1 if bad or not checked else 0)


if __name__ == "__main__":
    sys.exit(main())
