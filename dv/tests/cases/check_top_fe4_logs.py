# ============================================================================
# check_top_fe4_logs.py  Logs, symbols and model run of the four-channel checks
# ============================================================================

import glob
import os
import struct
import subprocess
import sys

RUN_TOP = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model", "run_top.py")


def model_options(words):
    """The run_top.py options that follow -- on a check's command line."""
    return words[1:] if words[:1] == ["--"] else words


def run_model(options):
    """Exit status of run_top.py with the options, 0 when there are none."""
    if not options:
        return 0
    return subprocess.run([sys.executable, RUN_TOP] + options, check=False).returncode


def read_stores(prefix, channel):
    """Buffer writes of one channel as (cycle, index, bank, offset, word)."""
    paths = sorted(glob.glob(f"{prefix}.*chan{channel}*"))
    if len(paths) != 1:
        raise ValueError(f"channel {channel} has {len(paths)} store logs with prefix {prefix}")
    stores = []
    with open(paths[0], encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 5:
                stores.append((int(fields[0]), int(fields[1], 16), int(fields[2]), int(fields[3]), int(fields[4], 16)))
    return stores


def elf_symbols(path):
    """Symbol values and the loadable sections (address, bytes) of a 32-bit ELF file."""
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:4] != b"\x7fELF" or data[4] != 1 or data[5] != 1:
        raise ValueError(f"{path}: not a 32-bit little-endian ELF file")
    shoff, = struct.unpack_from("<I", data, 0x20)
    shentsize, shnum = struct.unpack_from("<HH", data, 0x2E)
    headers = [struct.unpack_from("<IIIIIIIIII", data, shoff + index * shentsize) for index in range(shnum)]

    symbols = {}
    sections = []
    for _, kind, flags, address, offset, size, link, _, _, entsize in headers:
        if kind == 1 and flags & 2 and size:
            sections.append((address, data[offset:offset + size]))
        if kind != 2:
            continue
        names = headers[link][4]
        for position in range(offset, offset + size, entsize):
            name, value = struct.unpack_from("<II", data, position)
            end = data.index(b"\0", names + name)
            symbols[data[names + name:end].decode()] = value
    return symbols, sections
