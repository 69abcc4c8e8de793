# ============================================================================
# test_cmac.py  MAC arithmetic and cluster timing against hand results
# ============================================================================

import math
import os
import random
import sys
import unittest
from fractions import Fraction

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

from mbp_model import calu, cmac, xbar  # noqa: E402
from mbp_model.iss import VCLASS_CFG, VCLASS_OP, VectorPush  # noqa: E402
from mbp_model.vmac import MacCluster  # noqa: E402


def word(in_phase, quadrature):
    return calu.pack((in_phase, quadrature))


def nearest_even(value):
    """Round a Fraction half to even, written independently of the model."""
    floor = math.floor(value)
    rest = value - floor
    if rest > Fraction(1, 2) or rest == Fraction(1, 2) and floor % 2:
        return floor + 1
    return floor


def clip16(value):
    return max(-32768, min(32767, value))


# ============================================================================
# Arithmetic
# ============================================================================


class Arithmetic(unittest.TestCase):
    def test_cmul_rounding_against_fractions(self):
        generator = random.Random(5)
        corners = [-32768, -32767, -1, 0, 1, 32767]
        for _ in range(2000):
            a = [generator.choice(corners + [generator.randint(-32768, 32767)]) for _ in range(2)]
            b = [generator.choice(corners + [generator.randint(-32768, 32767)]) for _ in range(2)]
            conj = generator.random() < 0.5
            bq = -b[1] if conj else b[1]
            real = Fraction(a[0] * b[0] - a[1] * bq, 1 << 15)
            imag = Fraction(a[0] * bq + a[1] * b[0], 1 << 15)
            expected = word(clip16(nearest_even(real)), clip16(nearest_even(imag)))
            self.assertEqual(cmac.cmul(word(*a), word(*b), conj), expected)

    def test_hand_values(self):
        # (-32768, -32768) x conj(-32768, -32768) = (2^31, 0), saturates to 32767
        self.assertEqual(cmac.cmul(word(-32768, -32768), word(-32768, -32768), True), word(32767, 0))
        # 3 x 16384 / 32768 = 1.5 rounds to 2, 1 x 16384 / 32768 = 0.5 rounds to 0
        self.assertEqual(cmac.cmul(word(3, 1), word(16384, 0)), word(2, 0))
        self.assertEqual(cmac.cmul(word(3, 0), word(0, 16384)), word(0, 2))
        self.assertEqual(cmac.magnitude((-32768, -32768)), 1 << 31)
        self.assertEqual(cmac.cmac_term((-1, 0), (1, 0), False, 1), (-1, 0))

    def test_twiddles(self):
        self.assertEqual(cmac.twiddle(0), (32767, 0))
        self.assertEqual(cmac.twiddle(256), (0, -32768))
        self.assertEqual(cmac.twiddle(256, conj=True), (0, 32768))
        self.assertEqual(cmac.twiddle(128), (23170, -23170))
        self.assertEqual(cmac.twiddle_index(0, 0, 5), 0)
        self.assertEqual(cmac.twiddle_index(1, 0, 1), 256)
        self.assertEqual(cmac.twiddle_index(9, 256, 1), 0b100000001)
        self.assertEqual(cmac.twiddle_index(3, 4, 1), 0b101 << 6)

    def test_butterfly_against_fractions(self):
        generator = random.Random(6)
        for _ in range(500):
            a = [generator.randint(-32768, 32767) for _ in range(2)]
            b = [generator.randint(-32768, 32767) for _ in range(2)]
            k = generator.randrange(512)
            conj = generator.random() < 0.5
            w = [clip16(round(32768 * math.cos(2 * math.pi * k / 1024))), clip16(round(-32768 * math.sin(2 * math.pi * k / 1024)))]
            if conj:
                w[1] = -w[1]
            t = (b[0] * w[0] - b[1] * w[1], b[0] * w[1] + b[1] * w[0])
            upper = word(*[clip16(nearest_even(Fraction((a[i] << 15) + t[i], 1 << 16))) for i in range(2)])
            lower = word(*[clip16(nearest_even(Fraction((a[i] << 15) - t[i], 1 << 16))) for i in range(2)])
            self.assertEqual(cmac.butterfly(word(*a), word(*b), k, conj), (upper, lower))

    def test_fft_stages_against_numpy(self):
        generator = np.random.default_rng(7)
        samples = np.clip(np.round(generator.standard_normal((2, 1024)) * 11585), -32768, 32767).astype(np.int64)
        output = cmac.fft_stages(cmac.join_words(samples[0], samples[1]))
        in_phase, quadrature = cmac.split_words(output)
        reference = np.fft.fft(samples[0] + 1j * samples[1]) / 1024
        noise = np.sum(np.abs(in_phase + 1j * quadrature - reference) ** 2)
        self.assertGreater(10 * np.log10(np.sum(np.abs(reference) ** 2) / noise), 55)

    def test_accumulator_saturation_and_lanes(self):
        accumulators = cmac.Accumulators()
        words = [word(16384, 16384)] * 4096
        dumps = cmac.accumulate(accumulators, cmac.OP_CMAC, words, words, conj=True, shift=0, per_step=4, period=4096, dump_shift=28)
        self.assertEqual(accumulators.overflow, 0xF)
        self.assertEqual(dumps, [word(8192, 0)])
        accumulators = cmac.Accumulators()
        cmac.accumulate(accumulators, cmac.OP_MAG2, words, shift=2, per_step=1)
        self.assertEqual(accumulators.overflow, 1)
        self.assertEqual(accumulators.values[0], (cmac.S40_MAX, 0))

    def test_search_and_fifo(self):
        self.assertEqual(cmac.search([0, 0]), (0, 0))
        self.assertEqual(cmac.search([word(3, 4), word(-5, 0), word(0, 5)]), (25, 0))
        fifo = cmac.ResultFifo()
        for index in range(8):
            self.assertTrue(fifo.push(index, index))
        self.assertFalse(fifo.push(9, 9))
        self.assertTrue(fifo.overflow)
        self.assertEqual(fifo.pop(), (0, 0))
        self.assertEqual(fifo.level(), 7)


# ============================================================================
# Cluster timing
# ============================================================================


class Timing(unittest.TestCase):
    def cluster(self):
        ownership = xbar.Ownership()
        for bank in range(8):
            ownership.set_owner(bank, 0, xbar.MAC)
        return MacCluster(ownership, xbar.Banks())

    @staticmethod
    def push(cluster, cycle, vclass, func, rs1, rs2=0, mods=0):
        entry = VectorPush(cycle, "mac", vclass, func, mods, rs1, rs2, 0x100 + 4 * cycle)
        cluster.push(entry)
        return entry

    def test_pipeline_offsets(self):
        cluster = self.cluster()
        self.push(cluster, 0, VCLASS_CFG, 0, 0 | (1 << 18))
        self.push(cluster, 1, VCLASS_CFG, 2, (1 << 12) | (1 << 18))
        self.push(cluster, 2, VCLASS_CFG, 4, (2 << 12) | (1 << 18))
        entry = self.push(cluster, 3, VCLASS_OP, cmac.OP_CMUL, 8)
        operation = cluster.operations[-1]
        # Start in 4, two steps at rate 4, results presented at s+9+g, retire when the last enters
        self.assertEqual(entry.start, 4)
        self.assertEqual([access.cycle for access in operation.stores], [13, 14])
        self.assertEqual(operation.retire, 15)
        search = self.push(cluster, 4, VCLASS_OP, cmac.OP_SEARCH, 8)
        # After the CMUL's last read in 6; SEARCH retires at s+8+(G-1)
        self.assertEqual(search.start, 7)
        self.assertEqual(cluster.operations[-1].retire, 16)

    def test_dump_pacing(self):
        cluster = self.cluster()
        self.push(cluster, 0, VCLASS_CFG, 0, 1 << 18)
        self.push(cluster, 1, VCLASS_CFG, 2, (1 << 12) | (1 << 18))
        self.push(cluster, 2, VCLASS_CFG, 4, (2 << 12) | (4 << 18))
        self.push(cluster, 3, VCLASS_CFG, 6, 2)
        self.push(cluster, 4, VCLASS_OP, cmac.OP_CMAC, 8)
        operation = cluster.operations[-1]
        # Period 2 and a stride-4 dump stream give rate 2, one dump a cycle at s+11+g
        self.assertEqual(operation.rate, 2)
        self.assertEqual([access.cycle for access in operation.stores], [16, 17, 18, 19])


if __name__ == "__main__":
    unittest.main()
