# ============================================================================
# test_bfly4.py  Radix-4 butterfly, paired streams and BFLY4 timing
# ============================================================================

import math
import os
import random
import re
import subprocess
import sys
import tempfile
import unittest
from fractions import Fraction

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
CMAC_RTL = os.path.join(HERE, "..", "..", "..", "rtl", "cmac")
sys.path.insert(0, os.path.dirname(HERE))

from mbp_model import calu, cmac, xbar  # noqa: E402
from mbp_model.iss import VCLASS_CFG, VCLASS_OP, VectorPush  # noqa: E402
from mbp_model.vmac import MacCluster  # noqa: E402

PAIRED = 3


def word(in_phase, quadrature):
    return calu.pack((in_phase, quadrature))


def parts(value):
    return calu.unpack(value)


def nearest_even(value):
    """Round a Fraction half to even, written independently of the model."""
    floor = math.floor(value)
    rest = value - floor
    if rest > Fraction(1, 2) or rest == Fraction(1, 2) and floor % 2:
        return floor + 1
    return floor


def clip16(value):
    return max(-32768, min(32767, value))


def rom(k, conj=False):
    """W(k) by the rule of the specification, written here again."""
    w = (clip16(round(32768 * math.cos(2 * math.pi * k / 1024))), clip16(round(-32768 * math.sin(2 * math.pi * k / 1024))))
    return (w[0], -w[1]) if conj else w


def read_rom_table(path):
    """Case arms of a generated twiddle table as {index: word}; each index once."""
    table = {}
    with open(path, encoding="ascii") as source:
        for line in source:
            arm = re.match(r"\s*\w+'\((\d+)\): twiddle_o = 32'h([0-9a-f]{8});$", line)
            if arm:
                index = int(arm.group(1))
                if index in table:
                    raise ValueError(f"{path}: index {index} twice")
                table[index] = int(arm.group(2), 16)
    return table


def reference_butterfly4(x, k, conj=False):
    """X_j = sum over q of x_q W(qk) (-i)^(jq), or (+i)^(jq) with CONJ, exact, then rnd(X / 2^17)."""
    terms = [(x[0][0] * 32768, x[0][1] * 32768)]
    for q in (1, 2, 3):
        w = rom(q * k, conj)
        terms.append((x[q][0] * w[0] - x[q][1] * w[1], x[q][0] * w[1] + x[q][1] * w[0]))
    rotation = 1j if conj else -1j
    results = []
    for j in (0, 2, 1, 3):
        real, imag = 0, 0
        for q in range(4):
            # Rotation by one of 1, -1, i and -i, applied on integers
            factor = rotation ** ((j * q) % 4)
            c, d = round(factor.real), round(factor.imag)
            real += c * terms[q][0] - d * terms[q][1]
            imag += c * terms[q][1] + d * terms[q][0]
        results.append(word(clip16(nearest_even(Fraction(real, 1 << 17))), clip16(nearest_even(Fraction(imag, 1 << 17)))))
    return results


def desc0(offset, bank, mode=xbar.LINEAR, stride=1):
    return (offset & 0xFFF) | (bank << 12) | (mode << 16) | ((stride & 0xFFF) << 18)


def sqnr(measured_words, reference):
    in_phase, quadrature = cmac.split_words(measured_words)
    measured = in_phase + 1j * quadrature
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(measured - reference) ** 2))


def white(generator, points):
    samples = np.clip(np.round(generator.standard_normal((2, points)) * 11585.2), -32768, 32767).astype(np.int64)
    return list(cmac.join_words(samples[0], samples[1])), samples[0] + 1j * samples[1]


# ============================================================================
# Arithmetic
# ============================================================================


class Arithmetic(unittest.TestCase):
    def test_rom_up_to_767(self):
        self.assertEqual(len(cmac.TWIDDLES), 768)
        for k in range(768):
            self.assertEqual(cmac.twiddle(k), rom(k))
        self.assertEqual(cmac.twiddle(512), (-32768, 0))
        self.assertEqual(cmac.twiddle(768 - 1), rom(767))
        self.assertEqual(cmac.twiddle(640, conj=True), (-23170, -23170))

    def test_rtl_tables_follow_the_rule(self):
        direct = read_rom_table(os.path.join(CMAC_RTL, "mbp_cmac_twiddle.sv"))
        triple = read_rom_table(os.path.join(CMAC_RTL, "mbp_cmac_twiddle_triple.sv"))
        self.assertEqual(sorted(direct), list(range(512)))
        self.assertEqual(sorted(triple), list(range(256)))
        for k, value in direct.items():
            self.assertEqual(value, word(*rom(k)), f"W({k})")
        for k, value in triple.items():
            self.assertEqual(value, word(*rom(3 * k)), f"W(3 x {k})")

    def test_rtl_tables_are_generated(self):
        with tempfile.TemporaryDirectory() as folder:
            subprocess.run(
                [sys.executable, os.path.join(CMAC_RTL, "gen_twiddle_rom.py"), "--out-dir", folder], check=True
            )
            for name in ("mbp_cmac_twiddle.sv", "mbp_cmac_twiddle_triple.sv"):
                with open(os.path.join(folder, name), encoding="ascii") as fresh, open(
                    os.path.join(CMAC_RTL, name), encoding="ascii"
                ) as committed:
                    self.assertEqual(fresh.read(), committed.read(), name)

    def test_twiddle_index(self):
        self.assertEqual(cmac.twiddle_index4(0, 0, 7), 0)
        self.assertEqual(cmac.twiddle_index4(1, 0, 1), 128)
        self.assertEqual(cmac.twiddle_index4(2, 0, 1), 0b10 << 6)
        self.assertEqual(cmac.twiddle_index4(8, 128, 1), 0b10000001)
        self.assertEqual(cmac.twiddle_index4(3, 4, 3), 0b111 << 5)
        for stage in range(9):
            for n in range(512):
                self.assertLess(cmac.twiddle_index4(stage, 0, n), 256)

    def test_butterfly4_against_exact_dft(self):
        generator = random.Random(41)
        corners = [-32768, -32767, -1, 0, 1, 32767]
        for _ in range(3000):
            x = [
                tuple(generator.choice(corners + [generator.randint(-32768, 32767)] * 3) for _ in range(2))
                for _ in range(4)
            ]
            k = generator.randrange(256)
            conj = generator.random() < 0.5
            got = cmac.butterfly4([word(*value) for value in x], k, conj)
            self.assertEqual(got, reference_butterfly4(x, k, conj), (x, k, conj))

    def test_hand_values(self):
        # Four equal samples at k = 0 sum in X0 alone, and W(0) = 32767 costs less than half an LSB
        x = [word(4000, 0), word(4000, 0), word(4000, 0), word(4000, 0)]
        self.assertEqual([parts(value) for value in cmac.butterfly4(x, 0)], [(4000, 0), (0, 0), (0, 0), (0, 0)])
        # A lone x0 spreads equally: 2^15 x0 / 2^17 = x0 / 4, 6 / 4 = 1.5 rounds to 2, 10 / 4 = 2.5 to 2
        self.assertEqual([parts(value) for value in cmac.butterfly4([word(6, 10), 0, 0, 0], 77)], [(2, 2)] * 4)
        # x1 alone at k = 0 gives X0 = x1, X2 = -x1, X1 = -i x1, X3 = i x1 (times 32767 / 32768)
        results = [parts(value) for value in cmac.butterfly4([0, word(-32768, 0), 0, 0], 0)]
        self.assertEqual(results, [(-8192, 0), (8192, 0), (0, 8192), (0, -8192)])
        conj = [parts(value) for value in cmac.butterfly4([0, word(-32768, 0), 0, 0], 0, conj=True)]
        self.assertEqual(conj, [(-8192, 0), (8192, 0), (0, -8192), (0, 8192)])
        # Largest inputs in phase: 4 x 32767 x 2^15 needs no saturation after the quarter
        extreme = [parts(value) for value in cmac.butterfly4([word(-32768, -32768)] * 4, 0)]
        self.assertTrue(all(-32768 <= value <= 32767 for pair in extreme for value in pair))

    def test_stage_pair_matches_two_radix2_stages_in_placement(self):
        # With ideal arithmetic one BFLY4 stage s puts every sample where radix-2 stages s and s+1 do
        generator = np.random.default_rng(42)
        for points in (16, 64, 256):
            for stage in range(0, points.bit_length() - 2):
                data = generator.standard_normal(points) + 1j * generator.standard_normal(points)
                radix2 = data
                for step in (stage, stage + 1):
                    half = points // 2
                    output = np.empty(points, dtype=complex)
                    for n in range(half):
                        k = cmac.twiddle_index(step, 0, n)
                        t = radix2[n + half] * np.exp(-2j * np.pi * k / 1024)
                        output[2 * n], output[2 * n + 1] = radix2[n] + t, radix2[n] - t
                    radix2 = output
                quarter = points // 4
                radix4 = np.empty(points, dtype=complex)
                for n in range(quarter):
                    k = cmac.twiddle_index4(stage, 0, n)
                    t = [data[n + q * quarter] * np.exp(-2j * np.pi * q * k / 1024) for q in range(4)]
                    dft = [sum(t[q] * (-1j) ** (j * q) for q in range(4)) for j in range(4)]
                    radix4[4 * n : 4 * n + 4] = [dft[0], dft[2], dft[1], dft[3]]
                self.assertTrue(np.allclose(radix4, radix2), (points, stage))


# ============================================================================
# Transforms
# ============================================================================


class Transforms(unittest.TestCase):
    def test_stage_plans_of_the_specification(self):
        plans = {
            16: [(4, 0), (4, 2)],
            32: [(2, 0), (4, 1), (4, 3)],
            64: [(4, 0), (4, 2), (4, 4)],
            128: [(2, 0), (4, 1), (4, 3), (4, 5)],
            256: [(4, 0), (4, 2), (4, 4), (4, 6)],
            512: [(2, 0), (4, 1), (4, 3), (4, 5), (4, 7)],
            1024: [(4, 0), (4, 2), (4, 4), (4, 6), (4, 8)],
        }
        for points, plan in plans.items():
            self.assertEqual(cmac.stage_plan(points), plan)

    def test_every_size_against_numpy(self):
        generator = np.random.default_rng(43)
        for points in (16, 32, 64, 128, 256, 512, 1024):
            words, samples = white(generator, points)
            reference = np.fft.fft(samples) / points
            radix4 = sqnr(cmac.fft4_stages(words), reference)
            radix2 = sqnr(cmac.fft_stages(words), reference)
            self.assertGreater(radix4, 55, points)
            # Fewer roundings: never more than a fraction of a dB below radix-2
            self.assertGreater(radix4, radix2 - 0.5, points)

    def test_1024_target_over_inputs(self):
        generator = np.random.default_rng(44)
        for _ in range(4):
            words, samples = white(generator, 1024)
            self.assertGreater(sqnr(cmac.fft4_stages(words), np.fft.fft(samples) / 1024), 55)

    def test_inverse_of_forward(self):
        generator = np.random.default_rng(45)
        for points in (16, 32, 256, 1024):
            words, samples = white(generator, points)
            back = cmac.fft4_stages(cmac.fft4_stages(words), conj=True)
            in_phase, quadrature = cmac.split_words(back)
            error = in_phase + 1j * quadrature - samples / points
            # Both passes scale by 1/N; the error stays near the rounding of the last stages
            self.assertLess(np.max(np.abs(error.real)), 2, points)
            self.assertLess(np.max(np.abs(error.imag)), 2, points)

    def test_mixed_stage_matches_fft_stages(self):
        # A BFLY stage 0 of a mixed transform is the radix-2 scheme's stage 0, bit for bit
        generator = np.random.default_rng(46)
        words, _ = white(generator, 32)
        half, quarter = 16, 8
        low, high = words[:half], words[half:]
        stage0 = cmac.bfly(low[:quarter], high[:quarter], 0, 0) + cmac.bfly(low[quarter:], high[quarter:], 0, quarter)
        expected = list(cmac.bfly_array(low, high, 0, 0))
        self.assertEqual(stage0, expected)


# ============================================================================
# Paired streams
# ============================================================================


class Paired(unittest.TestCase):
    def test_offsets(self):
        stream = xbar.Stream(desc0(100, 0, PAIRED, 5), 3 << 16)
        self.assertEqual([stream.offset(n) for n in range(8)], [100, 101, 108, 109, 102, 103, 110, 111])
        self.assertEqual(stream.rate(), 2)
        wrap = xbar.Stream(desc0(4094, 0, PAIRED, 0), 2 << 16)
        self.assertEqual([wrap.offset(n) for n in range(8)], [4094, 4095, 2, 3, 0, 1, 4, 5])

    def test_checks(self):
        for log2_j, good in ((1, False), (2, True), (11, True), (12, False)):
            stream = xbar.Stream(desc0(0, 0, PAIRED), log2_j << 16)
            if good:
                stream.check(paired=True)
            else:
                with self.assertRaises(xbar.DescriptorError):
                    stream.check(paired=True)
        with self.assertRaises(xbar.DescriptorError):
            xbar.Stream(desc0(0, 0, PAIRED), 2 << 16).check()


# ============================================================================
# Cluster
# ============================================================================


class Cluster(unittest.TestCase):
    def setUp(self):
        ownership = xbar.Ownership()
        for bank in range(8):
            ownership.set_owner(bank, 0, xbar.MAC)
        self.banks = xbar.Banks()
        self.cluster = MacCluster(ownership, self.banks)
        self.cycle = 0

    def config(self, index, value):
        self.cluster.push(VectorPush(self.cycle, "mac", VCLASS_CFG, index, 0, value, 0, 0x1000 + 4 * self.cycle))
        self.cycle += 1

    def op(self, func, length, operand=0, mods=0):
        entry = VectorPush(self.cycle, "mac", VCLASS_OP, func, mods, length, operand, 0x1000 + 4 * self.cycle)
        self.cluster.push(entry)
        self.cycle += 1
        return self.cluster.operations[-1]

    def bfly4_streams(self, log2_j=2, s_stride=1, b_log2_j=None):
        self.config(0, desc0(0, 0, PAIRED))
        self.config(1, log2_j << 16)
        self.config(2, desc0(0, 1, PAIRED))
        self.config(3, (log2_j if b_log2_j is None else b_log2_j) << 16)
        self.config(4, desc0(0, 2, xbar.LINEAR, s_stride))

    def finish(self):
        self.cluster.resolve(1 << 40)
        self.cluster.finish(1 << 40, final=True)

    def test_pipeline_table(self):
        self.bfly4_streams()
        operation = self.op(cmac.OP_BFLY4, 6, cmac.butterfly_operand(2, 0))
        start = operation.start
        self.assertEqual([access.cycle - start for access in operation.reads if access.port == "A"], list(range(1, 7)))
        self.assertTrue(all(len(access.elements) == 2 for access in operation.reads))
        self.assertEqual([access.cycle - start for access in operation.stores], list(range(11, 17)))
        self.assertEqual([access.elements for access in operation.stores][1], [4, 5, 6, 7])
        self.assertEqual(operation.retire - start, 6 + 11)

    def test_start_after_bfly4(self):
        self.bfly4_streams()
        bfly4 = self.op(cmac.OP_BFLY4, 2, cmac.butterfly_operand(2, 0))
        self.config(0, desc0(0, 3))
        copy = self.op(cmac.OP_COPY, 2)
        self.config(0, desc0(8, 0, PAIRED))
        self.config(4, desc0(64, 4))
        second = self.op(cmac.OP_BFLY4, 2, cmac.butterfly_operand(2, 0))
        # Rule 1 counts the last group in s + L + 1, so the COPY starts in s + L + 2
        # and retires one cycle after the BFLY4
        self.assertEqual(copy.start, bfly4.start + 2 + 2)
        self.assertEqual(copy.retire, bfly4.retire + 1)
        # A BFLY4 behind a BFLY4 starts in the cycle after its last read step
        self.bfly4_streams()
        third = self.op(cmac.OP_BFLY4, 4, cmac.butterfly_operand(2, 0))
        self.config(0, desc0(16, 0, PAIRED))
        self.config(2, desc0(16, 1, PAIRED))
        self.config(4, desc0(0, 5))
        fourth = self.op(cmac.OP_BFLY4, 4, cmac.butterfly_operand(2, 2))
        self.assertEqual(fourth.start, third.start + 4 + 1)
        self.assertGreater(second.start, copy.start)

    def test_search_held_by_rule_5(self):
        self.bfly4_streams()
        bfly4 = self.op(cmac.OP_BFLY4, 8, cmac.butterfly_operand(0, 0))
        self.config(0, desc0(0, 3))
        search = self.op(cmac.OP_SEARCH, 2)
        # SEARCH retires in s + 8 + (G - 1): held until that is at or after s + L + 11 of the BFLY4
        self.assertEqual(search.retire, bfly4.retire)
        self.assertEqual(search.start, bfly4.start + 8 + 11 - 8)
        self.config(0, desc0(0, 4))
        self.config(2, desc0(0, 5))
        cmac_operation = self.op(cmac.OP_CMAC, 8)
        # The two configuration writes start one a cycle behind the held SEARCH,
        # and rule 5 no longer binds the CMAC
        self.assertEqual(cmac_operation.start, search.start + 3)
        self.assertGreater(cmac_operation.retire, bfly4.retire)

    def test_configuration_errors(self):
        cases = [
            ("linear A", dict(), lambda: self.config(0, desc0(0, 0)), 4, 0),
            ("unequal J", dict(b_log2_j=3), None, 4, 0),
            ("J too small", dict(log2_j=1), None, 4, 0),
            ("S rate 2", dict(s_stride=2), None, 4, 0),
            ("odd L", dict(), None, 3, 0),
            ("stage 9", dict(), None, 4, 9),
            ("paired S", dict(), lambda: self.config(4, desc0(0, 2, PAIRED)), 4, 0),
        ]
        for name, streams, extra, length, stage in cases:
            with self.subTest(name):
                self.setUp()
                self.bfly4_streams(**streams)
                if extra:
                    extra()
                operation = self.op(cmac.OP_BFLY4, length, cmac.butterfly_operand(stage, 0))
                self.assertIsNotNone(operation.config_error)
        self.setUp()
        self.bfly4_streams()
        self.assertIsNone(self.op(cmac.OP_BFLY4, 4, cmac.butterfly_operand(8, 0)).config_error)
        for func in (cmac.OP_CMUL, cmac.OP_COPY, cmac.OP_BFLY, cmac.OP_SEARCH, cmac.OP_CMAC):
            with self.subTest(cmac.OP_NAMES[func]):
                self.setUp()
                self.bfly4_streams()
                self.assertIsNotNone(self.op(func, 4).config_error)

    def test_data_of_a_16_point_stage(self):
        generator = random.Random(47)
        first = [word(generator.randint(-30000, 30000), generator.randint(-30000, 30000)) for _ in range(8)]
        second = [word(generator.randint(-30000, 30000), generator.randint(-30000, 30000)) for _ in range(8)]
        for offset in range(8):
            self.banks.write(0, offset, first[offset])
            self.banks.write(1, offset, second[offset])
        self.bfly4_streams()
        self.op(cmac.OP_BFLY4, 2, cmac.butterfly_operand(0, 0), mods=cmac.MOD_CONJ)
        self.config(0, desc0(2, 0, PAIRED))
        self.config(2, desc0(2, 1, PAIRED))
        self.config(4, desc0(0, 3))
        self.op(cmac.OP_BFLY4, 2, cmac.butterfly_operand(0, 2), mods=cmac.MOD_CONJ)
        self.finish()
        data = first + second
        expected = []
        for n in range(4):
            quad = [parts(data[n + 4 * q]) for q in range(4)]
            expected += reference_butterfly4(quad, 0, conj=True)
        got = [self.banks.read(2, offset) for offset in range(8)] + [self.banks.read(3, offset) for offset in range(8)]
        self.assertEqual(got, expected)


if __name__ == "__main__":
    unittest.main()
