# ============================================================================
# uc_signals.py  Scrambling codes and test signals of the use-case tests
# ============================================================================

import json

import numpy as np

# 3GPP downlink scrambling code generators, x^18 + x^7 + 1 and x^18 + x^10 + x^7 + x^5 + 1
DEGREE = 18
PERIOD = (1 << DEGREE) - 1
Q_SHIFT = 131072
POLY_X = (1 << 17) | (1 << 6)
POLY_Y = (1 << 17) | (1 << 9) | (1 << 6) | (1 << 4)
MASK_Q_X = (1 << 4) | (1 << 6) | (1 << 15)
MASK_Q_Y = sum(1 << tap for tap in (5, 6, 8, 9, 10, 11, 12, 13, 14, 15))


def sequence_x(length):
    x = np.zeros(length, dtype=np.uint8)
    x[0] = 1
    for index in range(DEGREE, length):
        x[index] = x[index - 18] ^ x[index - 11]
    return x


def sequence_y(length):
    y = np.zeros(length, dtype=np.uint8)
    y[:DEGREE] = 1
    for index in range(DEGREE, length):
        y[index] = y[index - 18] ^ y[index - 13] ^ y[index - 11] ^ y[index - 8]
    return y


class Scrambling:
    """Complex scrambling chips (1 - 2 zI) + i (1 - 2 zQ) of code numbers n from chip 0."""

    def __init__(self):
        self.x = sequence_x(PERIOD)
        self.y = sequence_y(PERIOD)

    def chips(self, code, first, count):
        span = np.arange(first, first + count) % PERIOD
        in_phase = self.x[(span + code) % PERIOD] ^ self.y[span]
        quadrature = self.x[(span + code + Q_SHIFT) % PERIOD] ^ self.y[(span + Q_SHIFT) % PERIOD]
        return (1.0 - 2.0 * in_phase) + 1j * (1.0 - 2.0 * quadrature)

    def window(self, sequence, start):
        """Fibonacci state: bit i is chip start + i of the sequence."""
        bits = sequence[[(start + index) % PERIOD for index in range(DEGREE)]]
        return int(sum(int(bit) << index for index, bit in enumerate(bits)))

    def state_x(self, code, position):
        return self.window(self.x, code + position)

    def state_y(self, position):
        return self.window(self.y, position)


def ovsf_row(code, spread):
    row = np.ones(1)
    for level in range(int(np.log2(spread)) - 1, -1, -1):
        row = np.concatenate([row, -row if code >> level & 1 else row])
    return row


def rotation_of(chips):
    """Code rotation r with chip = (1 + i) i^r."""
    table = {(1, 1): 0, (-1, 1): 1, (-1, -1): 2, (1, -1): 3}
    return np.array([table[(int(chip.real), int(chip.imag))] for chip in chips])


def pack_words(samples):
    in_phase = np.asarray(np.real(samples), dtype=np.int64) & 0xFFFF
    quadrature = np.asarray(np.imag(samples), dtype=np.int64) & 0xFFFF
    return [int(word) for word in (in_phase << 16) | quadrature]


def unpack_words(words):
    words = np.asarray(words, dtype=np.int64)
    in_phase = ((words >> 16) & 0xFFFF).astype(np.int64)
    quadrature = (words & 0xFFFF).astype(np.int64)
    in_phase = np.where(in_phase >= 0x8000, in_phase - 0x10000, in_phase)
    quadrature = np.where(quadrature >= 0x8000, quadrature - 0x10000, quadrature)
    return in_phase + 1j * quadrature


def read_sysmem(path, address, count):
    """Sample words of a $readmemh image of 128-bit rows, as the testbench writes it."""
    rows = {}
    row = 0
    with open(path, encoding="ascii") as image:
        for line in image:
            for token in line.split("//")[0].split():
                if token.startswith("@"):
                    row = int(token[1:], 16)
                    continue
                rows[row] = int(token, 16)
                row += 1
    words = []
    for index in range(count):
        byte = address + 4 * index
        value = rows.get(byte // 16)
        words.append(None if value is None else (value >> (32 * ((byte >> 2) & 3))) & 0xFFFF_FFFF)
    return words


def setup_words(setup_path, address, count):
    with open(setup_path, encoding="utf-8") as handle:
        setup = json.load(handle)
    for block in setup["words"]:
        base = int(str(block["address"]), 0)
        if base <= address and address + 4 * count <= base + 4 * len(block["values"]):
            first = (address - base) // 4
            return [int(str(value), 0) for value in block["values"][first:first + count]]
    raise ValueError(f"no words block holds {count} samples at {address:#x}")
