#!/usr/bin/env python3
# ============================================================================
# build_program.py  Assemble a test program into TCM images
# ============================================================================

import argparse
import os
import shlex
import struct
import subprocess
import sys
from pathlib import Path

ITCM_BASE = 0x0000_0000
ITCM_BYTES = 64 * 1024
DTCM_BASE = 0x0001_0000
DTCM_BYTES = 8 * 1024

# Second link for the ISA reference, which keeps its own devices at the
# bottom of the address space. It also writes tohost at the program's end.
REFERENCE_OFFSET = 0x8000_0000
REFERENCE_DEFINE = "MBP_HOST_EXIT"

SHT_PROGBITS = 1
SHF_ALLOC = 0x2


def environment(name, default):
    return os.environ.get(name) or default


def run(command):
    print(" ".join(shlex.quote(word) for word in command))
    subprocess.run(command, check=True)


# ============================================================================
# ELF sections
# ============================================================================


def loadable_sections(elf_path):
    data = Path(elf_path).read_bytes()
    if data[:4] != b"\x7fELF" or data[4] != 1 or data[5] != 1:
        raise ValueError(f"{elf_path}: not a 32-bit little-endian ELF file")
    shoff, = struct.unpack_from("<I", data, 0x20)
    shentsize, shnum, shstrndx = struct.unpack_from("<HHH", data, 0x2E)

    headers = []
    for index in range(shnum):
        fields = struct.unpack_from("<IIIIIIIIII", data, shoff + index * shentsize)
        headers.append(fields)
    names_offset = headers[shstrndx][4]

    sections = []
    for name, kind, flags, address, offset, size, *_ in headers:
        if kind != SHT_PROGBITS or not flags & SHF_ALLOC or size == 0:
            continue
        end = data.index(b"\0", names_offset + name)
        label = data[names_offset + name : end].decode()
        sections.append((label, address, data[offset : offset + size]))
    return sections


def place(sections):
    images = {"itcm": bytearray(), "dtcm": bytearray()}
    windows = {"itcm": (ITCM_BASE, ITCM_BYTES), "dtcm": (DTCM_BASE, DTCM_BYTES)}
    for label, address, contents in sections:
        for memory, (base, length) in windows.items():
            if base <= address and address + len(contents) <= base + length:
                image = images[memory]
                start = address - base
                if len(image) < start + len(contents):
                    image.extend(bytes(start + len(contents) - len(image)))
                image[start : start + len(contents)] = contents
                break
        else:
            raise ValueError(f"section {label} at {address:#010x} lies outside ITCM and DTCM")
    return images


def write_hex(path, image):
    if len(image) % 4:
        image.extend(bytes(4 - len(image) % 4))
    if not image:
        image.extend(bytes(4))
    with open(path, "w", encoding="ascii") as out:
        for word, in struct.iter_unpack("<I", image):
            out.write(f"{word:08x}\n")


def main():
    parser = argparse.ArgumentParser(description="Assemble and link a test program, write ITCM and DTCM images.")
    parser.add_argument("source", help="assembly or C source of the test")
    parser.add_argument("outdir", help="folder for the ELF file and the images")
    parser.add_argument("--root", default=Path(__file__).resolve().parent.parent, type=Path)
    args = parser.parse_args()

    root = args.root.resolve()
    source = Path(args.source).resolve()
    outdir = Path(args.outdir).resolve()
    outdir.mkdir(parents=True, exist_ok=True)
    name = source.stem

    prefix = environment("RISCV_PREFIX", "riscv64-unknown-elf-")
    flags = shlex.split(environment("PROGRAM_FLAGS", "-march=rv32im_zicsr -mabi=ilp32 -O2 -nostdlib -nostartfiles -static"))

    elf = outdir / f"{name}.elf"
    reference = outdir / f"{name}.ref.elf"
    compile_command = (
        [prefix + "gcc"]
        + flags
        + ["-I", str(root / "sw" / "include"), "-I", str(source.parent)]
        + ["-T", str(root / "sw" / "link.ld")]
        + [str(root / "sw" / "crt0.S"), str(source)]
    )
    try:
        run(compile_command + ["-o", str(elf)])
        run(
            compile_command
            + [f"-D{REFERENCE_DEFINE}", f"-Wl,--defsym=LINK_OFFSET={REFERENCE_OFFSET:#x}", "-Wl,--no-warn-rwx-segments"]
            + ["-o", str(reference)]
        )
        with open(outdir / f"{name}.dis", "w", encoding="ascii") as listing:
            subprocess.run([prefix + "objdump", "-d", str(elf)], check=True, stdout=listing)
    except (OSError, subprocess.CalledProcessError) as error:
        print(f"build_program: {error}", file=sys.stderr)
        return 1

    try:
        images = place(loadable_sections(elf))
    except ValueError as error:
        print(f"build_program: {error}", file=sys.stderr)
        return 1
    if not images["itcm"]:
        print(f"build_program: {elf} holds no code", file=sys.stderr)
        return 1

    for memory, image in images.items():
        write_hex(outdir / f"{name}.{memory}.hex", image)
    print(f"build_program: {name}: {len(images['itcm'])} bytes of ITCM, {len(images['dtcm'])} bytes of DTCM")
    return 0


if __name__ == "__main__":
    sys.exit(main())
