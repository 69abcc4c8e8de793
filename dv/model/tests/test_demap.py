# ============================================================================
# test_demap.py  Soft-bit demapper terms, packing, timing and faults
# ============================================================================

import itertools
import os
import random
import sys
import types
import unittest
from fractions import Fraction
from unittest import mock

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

import demap_brute as brute  # noqa: E402
import run_top  # noqa: E402
from mbp_model import calu, cmac, demap, iss, vmac, xbar  # noqa: E402
from mbp_model.iss import VCLASS_CFG, VCLASS_OP, VectorPush  # noqa: E402
from mbp_model.vmac import MacCluster  # noqa: E402
from mbp_model.vseq import CAUSE_CONFIG, CAUSE_REFUSED  # noqa: E402

CONSTELLATIONS = (demap.BPSK, demap.QPSK, demap.QAM16, demap.QAM64)
BITS = {demap.BPSK: 1, demap.QPSK: 2, demap.QAM16: 4, demap.QAM64: 6}
CFG_A0, CFG_A1, CFG_B0, CFG_B1, CFG_S0, CFG_S1, CFG_POST = range(7)
CFG_SCALE, CFG_WEIGHT = 9, 10
PAIRED = 3
S16 = (-32768, 32767)


def desc0(offset, bank, mode=xbar.LINEAR, stride=1):
    return (offset & 0xFFF) | (bank << 12) | (mode << 16) | ((stride & 0xFFF) << 18)


def scale(amp, shift):
    return (amp & 0x7FFF) | ((shift & 0x1F) << 16)


def word(in_phase, quadrature):
    return calu.pack((in_phase, quadrature))


def fits(value):
    return S16[0] <= value <= S16[1]


def part_grid(amp):
    """Parts on every level, every breakpoint and its neighbours, and full scale."""
    parts = {0, 1, -1, S16[0], S16[1], S16[0] + 1}
    for multiple in range(0, 9):
        for delta in (-1, 0, 1):
            parts.add(multiple * amp + delta)
            parts.add(-multiple * amp + delta)
    return sorted(value for value in parts if fits(value))


def constellation_points(const, amp):
    return [(i, q) for _, i, q in brute.points(const, amp) if fits(i) and fits(q)]


def step_words_reference(length, bits, per_step):
    """Words of each step from B(g), written again from the pipeline table."""
    steps = -(-length // per_step)
    total = -(-length * bits // 4)
    result = []
    for g in range(steps):
        before = bits * min(length, g * per_step)
        after = bits * min(length, (g + 1) * per_step)
        last = total if g == steps - 1 else after // 4
        result.append(list(range(before // 4, last)))
    return result


# ============================================================================
# Terms and LLRs against the brute force
# ============================================================================


class Terms(unittest.TestCase):
    AMPLITUDES = (1, 2, 3, 1000, 4681, 32767)

    def test_terms_at_points_and_breakpoints(self):
        for const in CONSTELLATIONS:
            for amp in self.AMPLITUDES:
                grid = part_grid(amp)
                symbols = set(itertools.product(grid, grid)) | set(constellation_points(const, amp))
                with self.subTest(const=const, amp=amp):
                    for in_phase, quadrature in sorted(symbols):
                        self.assertEqual(
                            demap.values(const, amp, 1, in_phase, quadrature),
                            brute.values(const, amp, 1, in_phase, quadrature),
                            (in_phase, quadrature),
                        )

    def test_every_point_of_every_constellation(self):
        # Every 64QAM point is in range at a = 1, and so are its neighbours
        for const in CONSTELLATIONS:
            for amp in (1, 5):
                for in_phase, quadrature in constellation_points(const, amp):
                    for d_i, d_q in itertools.product((-1, 0, 1), repeat=2):
                        symbol = (in_phase + d_i, quadrature + d_q)
                        self.assertEqual(demap.values(const, amp, 7, *symbol), brute.values(const, amp, 7, *symbol))

    def test_weights(self):
        weights = (S16[1], S16[0], -1, 0, 1, 12345)
        for const in CONSTELLATIONS:
            for amp in (1, 1000, 32767):
                grid = part_grid(amp)[::3]
                for weight in weights:
                    for in_phase, quadrature in itertools.product(grid, grid[::2]):
                        expected = brute.values(const, amp, weight, in_phase, quadrature)
                        self.assertEqual(demap.values(const, amp, weight, in_phase, quadrature), expected)
                        if weight <= 0:
                            self.assertEqual(expected, [0] * BITS[const])

    def test_value_range(self):
        # abs(T) reaches 196,602 and abs(V) stays below 2^33
        largest = 0
        for const in CONSTELLATIONS:
            for in_phase, quadrature in itertools.product(part_grid(32767), repeat=2):
                terms = demap.terms(const, 32767, in_phase, quadrature)
                largest = max(largest, max(abs(term) for term in terms))
        self.assertEqual(largest, 196602)
        self.assertLess(largest * 32767, 1 << 33)
        self.assertEqual(demap.values(demap.QAM64, 32767, S16[1], 0, 0)[2], 196602 * 32767)


class Llrs(unittest.TestCase):
    def test_every_shift(self):
        generator = random.Random(11)
        for shift in range(32):
            for const in CONSTELLATIONS:
                for amp in (1, 700, 32767):
                    symbols = [(S16[0], S16[1]), (S16[1], S16[0]), (0, 0), (2 * amp, -2 * amp) if fits(2 * amp) else (1, -1)]
                    symbols += [(generator.randint(*S16), generator.randint(*S16)) for _ in range(2)]
                    for weight in (S16[1], 1, 300):
                        for symbol in symbols:
                            self.assertEqual(
                                demap.llrs(const, amp, shift, weight, *symbol),
                                brute.llrs(const, amp, shift, weight, *symbol),
                                (shift, const, amp, weight, symbol),
                            )

    def test_rounding_and_saturation_edges(self):
        # QPSK with weight 1 gives V = I, so each value below is V itself
        cases = [
            (0, 127, 127), (0, 128, 127), (0, -127, -127), (0, -128, -127), (0, -32768, -127),
            (1, 253, 126), (1, 255, 127), (1, 254, 127), (1, -253, -126), (1, -255, -127), (1, -256, -127),
            (1, 3, 2), (1, 1, 0), (1, -1, 0), (1, -3, -2), (2, 6, 2), (2, 10, 2), (2, -10, -2), (2, 2, 0),
            (8, 32767, 127), (8, -32768, -127), (9, 32767, 64), (9, -32768, -64), (15, 16384, 0), (15, 16385, 1),
            (15, -16384, 0), (15, -16385, -1), (16, 32767, 0), (31, -32768, 0),
        ]
        for shift, value, expected in cases:
            with self.subTest(shift=shift, value=value):
                got = demap.llrs(demap.QPSK, 1, shift, 1, value, 0)[0]
                self.assertEqual(got, expected)
                self.assertEqual(got, brute.llrs(demap.QPSK, 1, shift, 1, value, 0)[0])

    def test_large_values_at_large_shifts(self):
        # h(0) x full-scale weight is 6,442,254,534, about 3 x 2^31
        top = demap.values(demap.QAM64, 32767, S16[1], 0, 0)[2]
        for shift in (25, 26, 27, 28, 29, 30, 31):
            got = demap.llrs(demap.QAM64, 32767, shift, S16[1], 0, 0)[2]
            self.assertEqual(got, brute.llrs(demap.QAM64, 32767, shift, S16[1], 0, 0)[2])
            self.assertEqual(got, min(127, round(Fraction(top, 1 << shift))))

    def test_whole_operation_form(self):
        generator = random.Random(21)
        for const in CONSTELLATIONS:
            for length in (2, 3, 4, 5, 31):
                words = random_symbols(generator, length)
                weights = [generator.randint(*S16) for _ in range(length)]
                amp, shift = generator.randint(1, 32767), generator.randint(0, 31)
                expected = brute.stream(const, amp, shift, weights, [calu.unpack(value) for value in words])
                self.assertEqual(demap.demap(const, scale(amp, shift), weights, words), expected)

    def test_never_minus_128(self):
        for const in CONSTELLATIONS:
            for in_phase, quadrature in itertools.product(part_grid(3)[::4], repeat=2):
                for value in demap.llrs(const, 3, 0, S16[1], in_phase, quadrature):
                    self.assertGreaterEqual(value, -127)


# ============================================================================
# Cluster
# ============================================================================


class Bench(unittest.TestCase):
    def setUp(self):
        self.ownership = xbar.Ownership()
        for bank in range(8):
            self.ownership.set_owner(bank, 0, xbar.MAC)
        self.banks = xbar.Banks()
        self.cluster = MacCluster(self.ownership, self.banks)
        self.cycle = 0

    def config(self, index, value):
        self.cluster.push(VectorPush(self.cycle, "mac", VCLASS_CFG, index, 0, value, 0, 0x1000 + 4 * self.cycle))
        self.cycle += 1

    def op(self, func, length, operand=0, mods=0):
        entry = VectorPush(self.cycle, "mac", VCLASS_OP, func, mods, length, operand, 0x1000 + 4 * self.cycle)
        self.cluster.push(entry)
        self.cycle += 1
        return self.cluster.operations[-1]

    def finish(self):
        self.cluster.resolve(1 << 40)
        self.cluster.finish(1 << 40, final=True)

    def fill(self, bank, words, offset=0):
        for place, value in enumerate(words):
            self.banks.write(bank, offset + place, value)

    def streams(self, a_stride=1, b_stride=1, s_offset=0, s_bank=2, amp=1000, shift=4, weight=0x0100):
        self.config(CFG_A0, desc0(0, 0, stride=a_stride))
        self.config(CFG_B0, desc0(0, 1, stride=b_stride))
        self.config(CFG_S0, desc0(s_offset, s_bank))
        self.config(CFG_SCALE, scale(amp, shift))
        self.config(CFG_WEIGHT, weight)


def random_symbols(generator, count):
    return [word(generator.randint(*S16), generator.randint(*S16)) for _ in range(count)]


class Packing(Bench):
    def run_case(self, const, length, from_b, a_stride=1, b_stride=1, amp=1000, shift=4, weight=0x0100, seed=0):
        self.setUp()
        generator = random.Random(seed)
        for n, value in enumerate(random_symbols(generator, length)):
            self.banks.write(0, n * a_stride, value)
        for n, value in enumerate(random_symbols(generator, length)):
            self.banks.write(1, n * b_stride, value)
        self.streams(a_stride, b_stride, amp=amp, shift=shift, weight=weight)
        operand = const | (0 if from_b else demap.WEIGHT_CONST)
        operation = self.op(cmac.OP_DEMAP, length, operand)
        self.finish()
        self.assertIsNone(operation.config_error)
        symbols = [calu.unpack(self.banks.words[0][n * a_stride % 4096]) for n in range(length)]
        if from_b:
            weights = [calu.unpack(self.banks.words[1][n * b_stride % 4096])[0] for n in range(length)]
        else:
            weights = [calu.s16(weight)] * length
        expected = brute.stream(const, amp, shift, weights, symbols)
        self.assertEqual(len(expected), -(-length * BITS[const] // 4))
        got = [self.banks.words[2][offset] for offset in range(min(4096, len(expected) + 1))]
        self.assertEqual(got[: len(expected)], expected)
        self.assertEqual(got[len(expected) :], [None] * (len(got) - len(expected)), "a word written past W")
        return operation

    def test_every_length_mod_4(self):
        for const in CONSTELLATIONS:
            for length in range(2, 15):
                for from_b in (True, False):
                    with self.subTest(const=const, length=length, from_b=from_b):
                        self.run_case(const, length, from_b, seed=length)

    def test_rates(self):
        for const in CONSTELLATIONS:
            for a_stride, b_stride in ((1, 1), (2, 1), (4, 1), (1, 2), (1, 4), (3, 8), (-1, 1)):
                for length in (5, 6, 7, 8):
                    with self.subTest(const=const, strides=(a_stride, b_stride), length=length):
                        self.run_case(const, length, True, a_stride, b_stride, seed=length + 17)
                        self.run_case(const, length, False, a_stride, b_stride, seed=length + 17)

    def test_scale_extremes(self):
        for const in CONSTELLATIONS:
            for amp, shift in ((1, 0), (1, 31), (32767, 0), (32767, 31), (32767, 17), (2, 9)):
                for weight in (0x7FFF, 0x8000, 0x0000, 0x0001, 0xFFFF):
                    with self.subTest(const=const, amp=amp, shift=shift, weight=weight):
                        self.run_case(const, 9, False, amp=amp, shift=shift, weight=weight, seed=amp + shift)
                self.run_case(const, 9, True, amp=amp, shift=shift)

    def test_full_length(self):
        for const in CONSTELLATIONS:
            with self.subTest(const=const):
                self.run_case(const, 4096 if const != demap.QAM64 else 2730, True, seed=const)

    def test_weight_from_i_part_only(self):
        self.fill(0, [word(3000, -2000)] * 4)
        self.fill(1, [word(2, -32768), word(2, 32767), word(-2, 5), word(0, 9)])
        self.streams(amp=1000, shift=0)
        self.op(cmac.OP_DEMAP, 4, demap.QPSK)
        self.finish()
        # V = (6000, -4000) for the two weights of 2, zero for -2 and 0
        self.assertEqual([self.banks.read(2, offset) for offset in range(2)], [0x817F817F, 0])

    def test_circular_s_stream(self):
        generator = random.Random(5)
        a_words = random_symbols(generator, 16)
        self.fill(0, a_words)
        self.streams()
        self.config(CFG_S0, desc0(6, 2, xbar.CIRC))
        self.config(CFG_S1, 4 | (8 << 16))
        self.op(cmac.OP_DEMAP, 16, demap.QPSK | demap.WEIGHT_CONST)
        self.finish()
        expected = brute.stream(demap.QPSK, 1000, 4, [0x100] * 16, [calu.unpack(value) for value in a_words])
        place = {4 + (2 + m) % 8: expected[m] for m in range(len(expected))}
        self.assertEqual({offset: self.banks.read(2, offset) for offset in place}, place)


# ============================================================================
# Timing and start rules
# ============================================================================


class Timing(Bench):
    def test_pipeline_tables(self):
        for const in CONSTELLATIONS:
            for stride, rate in ((1, 4), (2, 2), (4, 1)):
                for length in (2, 3, 5, 8, 13):
                    with self.subTest(const=const, rate=rate, length=length):
                        self.setUp()
                        self.streams(a_stride=stride)
                        operation = self.op(cmac.OP_DEMAP, length, const)
                        per_step = min(rate, 2) if const == demap.QAM64 else rate
                        steps = -(-length // per_step)
                        s = operation.start
                        self.assertEqual(operation.per_step, per_step)
                        for port in ("A", "B"):
                            reads = [access for access in operation.reads if access.port == port]
                            self.assertEqual([access.cycle - s for access in reads], [1 + g for g in range(steps)])
                        words = step_words_reference(length, BITS[const], per_step)
                        expected = [(12 + g, words[g]) for g in range(steps) if words[g]]
                        self.assertEqual([(access.cycle - s, access.elements) for access in operation.stores], expected)
                        self.assertTrue(all(len(access.elements) <= 4 for access in operation.stores))
                        self.assertEqual(operation.store_slots, [s + 12 + g for g in range(steps)])
                        self.assertEqual(operation.retire, s + 13 + steps - 1)
                        self.assertEqual(operation.first_store(), s + 12)

    def test_pipeline_tables_with_step_interval(self):
        # DEMAP streams allow 4, 2 or 1, so k > 1 only comes from a forced rate
        for const in CONSTELLATIONS:
            for interval in (2, 4, 16):
                with self.subTest(const=const, interval=interval):
                    self.setUp()
                    self.streams()
                    with mock.patch.object(vmac, "demap_rate", return_value=Fraction(1, interval)):
                        operation = self.op(cmac.OP_DEMAP, 7, const)
                    s = operation.start
                    self.assertEqual([access.cycle - s for access in operation.reads if access.port == "A"],
                                     [1 + g * interval for g in range(7)])
                    words = step_words_reference(7, BITS[const], 1)
                    expected = [(12 + g * interval, words[g]) for g in range(7) if words[g]]
                    self.assertEqual([(access.cycle - s, access.elements) for access in operation.stores], expected)
                    self.assertEqual(operation.store_slots, [s + 12 + g * interval for g in range(7)])
                    self.assertEqual(operation.retire, s + 13 + 6 * interval)

    def test_constant_weight_reads_no_b(self):
        self.streams()
        self.config(CFG_B0, desc0(0, 0, PAIRED))
        self.config(CFG_B1, 2 << 16)
        operation = self.op(cmac.OP_DEMAP, 8, demap.QAM16 | demap.WEIGHT_CONST)
        self.assertIsNone(operation.config_error)
        self.assertEqual({access.port for access in operation.reads}, {"A"})
        # B at stride 4 limits the rate only while it supplies the weight
        self.setUp()
        self.streams(b_stride=4)
        self.assertEqual(self.op(cmac.OP_DEMAP, 8, demap.QAM16 | demap.WEIGHT_CONST).per_step, 4)
        self.assertEqual(self.op(cmac.OP_DEMAP, 8, demap.QAM16).per_step, 1)

    def test_rule_1_behind_demap(self):
        self.streams()
        first = self.op(cmac.OP_DEMAP, 16, demap.QAM64)
        self.config(CFG_S0, desc0(0, 3))
        second = self.op(cmac.OP_DEMAP, 8, demap.BPSK)
        self.assertEqual(second.start, first.start + 1 + 7 + 1)
        self.assertIsNone(second.held_behind)

    def test_rule_2_reads_behind_demap_stores(self):
        self.streams()
        first = self.op(cmac.OP_DEMAP, 8, demap.QAM16)
        self.config(CFG_A0, desc0(0, 2))
        self.config(CFG_S0, desc0(0, 3))
        copy = self.op(cmac.OP_COPY, 8)
        # The COPY reads the DEMAP's S bank, whose last S step is in s + 12 + (G-1)
        self.assertEqual(copy.start, first.start + 12 + 1)

    def test_s_bank_in_use_in_every_step(self):
        # BPSK at one symbol a step completes a word only in every fourth step
        self.streams(a_stride=4)
        operation = self.op(cmac.OP_DEMAP, 6, demap.BPSK)
        s = operation.start
        self.assertEqual([access.cycle - s for access in operation.stores], [15, 17])
        self.assertEqual(operation.store_slots, [s + 12 + g for g in range(6)])
        self.assertEqual(operation.first_store(), s + 12)
        self.assertEqual(operation.last_access(2), s + 17)
        operation.cut = s + 14
        self.assertEqual(operation.last_access(2), s + 14)
        self.assertEqual(operation.last_store(), s + 14)

    def test_rule_5_behind_demap(self):
        self.streams()
        first = self.op(cmac.OP_DEMAP, 8, demap.QPSK)
        self.config(CFG_A0, desc0(0, 3))
        search = self.op(cmac.OP_SEARCH, 2)
        # The SEARCH retires in s' + 8 and is held until that reaches s + 14
        self.assertEqual(search.retire, first.retire)
        self.assertEqual(search.start, first.start + 14 - 8)
        self.assertEqual(search.held_behind, cmac.OP_DEMAP)

        self.setUp()
        self.streams()
        first = self.op(cmac.OP_DEMAP, 4, demap.QAM16)
        self.config(CFG_A0, desc0(0, 3))
        self.config(CFG_B0, desc0(0, 4))
        accumulate = self.op(cmac.OP_CMAC, 4)
        # Rule 1 allows s + 2, but the CMAC's update in s' + 7 must not come before s + 13
        self.assertEqual(accumulate.start, first.start + 6)
        self.assertEqual(accumulate.retire, first.retire)
        self.assertEqual(accumulate.held_behind, cmac.OP_DEMAP)

    def test_rule_4_behind_demap(self):
        # A storing operation behind a DEMAP waits for the S port, so rule 5 never holds it
        self.streams()
        first = self.op(cmac.OP_DEMAP, 4, demap.QAM16)
        self.config(CFG_A0, desc0(0, 3))
        self.config(CFG_S0, desc0(0, 4))
        copy = self.op(cmac.OP_COPY, 4)
        self.assertEqual(copy.start + 9, first.start + 12 + 1)
        self.assertEqual(copy.retire, first.retire + 1)
        self.assertIsNone(copy.held_behind)

    def test_no_hold_behind_bfly4_for_demap(self):
        self.config(CFG_A0, desc0(0, 0, PAIRED))
        self.config(CFG_A1, 2 << 16)
        self.config(CFG_B0, desc0(0, 1, PAIRED))
        self.config(CFG_B1, 2 << 16)
        self.config(CFG_S0, desc0(0, 2))
        bfly4 = self.op(cmac.OP_BFLY4, 4, cmac.butterfly_operand(0, 0))
        self.config(CFG_A0, desc0(0, 3))
        self.config(CFG_S0, desc0(0, 4))
        self.config(CFG_SCALE, scale(100, 0))
        operation = self.op(cmac.OP_DEMAP, 4, demap.QAM16 | demap.WEIGHT_CONST)
        # A paired B is ignored with a constant weight, and rule 1 counts the BFLY4's last group
        self.assertIsNone(operation.config_error)
        self.assertEqual(operation.start, bfly4.start + 4 + 2)
        self.assertIsNone(operation.held_behind)
        self.assertGreater(operation.retire, bfly4.retire)


# ============================================================================
# Faults, decode and reset
# ============================================================================


class Faults(Bench):
    def test_configuration_errors(self):
        cases = [
            ("amplitude 0", lambda: self.config(CFG_SCALE, scale(0, 3)), demap.QPSK),
            ("S stride 2", lambda: self.config(CFG_S0, desc0(0, 2, stride=2)), demap.QPSK),
            ("S stride -1", lambda: self.config(CFG_S0, desc0(8, 2, stride=-1)), demap.QPSK),
            ("S stride 3", lambda: self.config(CFG_S0, desc0(0, 2, stride=3)), demap.QPSK),
            ("S bit-reversed", lambda: (self.config(CFG_S0, desc0(0, 2, xbar.BITREV)), self.config(CFG_S1, 3 << 16)), demap.QPSK),
            ("S paired", lambda: (self.config(CFG_S0, desc0(0, 2, PAIRED)), self.config(CFG_S1, 2 << 16)), demap.QPSK),
            ("A paired", lambda: (self.config(CFG_A0, desc0(0, 0, PAIRED)), self.config(CFG_A1, 2 << 16)), demap.QPSK),
            ("B paired", lambda: (self.config(CFG_B0, desc0(0, 1, PAIRED)), self.config(CFG_B1, 2 << 16)), demap.QPSK),
            ("A and S one bank", lambda: self.config(CFG_S0, desc0(64, 0)), demap.QPSK | demap.WEIGHT_CONST),
            ("A and B one bank", lambda: self.config(CFG_B0, desc0(64, 0)), demap.QPSK),
            ("B and S one bank", lambda: self.config(CFG_B0, desc0(64, 2)), demap.QPSK),
            ("dump period", lambda: self.config(CFG_POST, 4097), demap.QPSK),
            ("circular rules", lambda: (self.config(CFG_S0, desc0(0, 2, xbar.CIRC)), self.config(CFG_S1, 2 | (8 << 16))), demap.QPSK),
        ]
        for name, change, operand in cases:
            with self.subTest(name):
                self.setUp()
                self.streams()
                change()
                operation = self.op(cmac.OP_DEMAP, 8, operand)
                self.assertIsNotNone(operation.config_error)
                self.finish()
                fault = self.cluster.faults[0]
                self.assertEqual((fault["cause"], fault["pc"], fault["cut"]), (CAUSE_CONFIG, operation.entry.pc, operation.start))
                self.assertEqual(operation.reads + operation.stores, [])
                self.assertEqual(self.cluster.retires, [])

        legal = [
            ("B paired, constant weight", lambda: (self.config(CFG_B0, desc0(0, 1, PAIRED)), self.config(CFG_B1, 1))),
            ("A and B one bank, constant weight", lambda: self.config(CFG_B0, desc0(0, 0))),
            ("B and S one bank, constant weight", lambda: self.config(CFG_B0, desc0(0, 2))),
            ("circular S", lambda: (self.config(CFG_S0, desc0(4, 2, xbar.CIRC)), self.config(CFG_S1, 4 | (8 << 16)))),
            ("dump period 4096", lambda: self.config(CFG_POST, 4096)),
        ]
        for name, change in legal:
            with self.subTest(name):
                self.setUp()
                self.streams()
                change()
                self.assertIsNone(self.op(cmac.OP_DEMAP, 8, demap.QAM64 | demap.WEIGHT_CONST | 0xF0).config_error)

    def test_reset_values(self):
        # A fresh cluster, as after a core reset, has DEMAP_SCALE 0
        self.config(CFG_A0, desc0(0, 0))
        self.config(CFG_S0, desc0(0, 2))
        operation = self.op(cmac.OP_DEMAP, 4, demap.QPSK | demap.WEIGHT_CONST)
        self.assertIsNotNone(operation.config_error)
        self.assertEqual(self.cluster.configuration()[CFG_SCALE], 0)
        self.assertEqual(self.cluster.configuration()[CFG_WEIGHT], 0)
        self.setUp()
        self.config(CFG_A0, desc0(0, 0))
        self.config(CFG_S0, desc0(0, 2))
        self.config(CFG_SCALE, scale(1, 0))
        self.fill(0, [word(1000, -1000)] * 4)
        self.op(cmac.OP_DEMAP, 4, demap.QPSK | demap.WEIGHT_CONST)
        self.finish()
        self.assertEqual([self.banks.read(2, offset) for offset in range(2)], [0, 0])

    def refuse(self, bank, cycle):
        """Lend a bank to the DMA so that the step presented in cycle is refused."""
        self.ownership.set_owner(bank, cycle + 1, xbar.DMA)
        self.ownership.set_owner(bank, cycle + 2, xbar.MAC)

    def test_refused_middle_store(self):
        generator = random.Random(3)
        a_words = random_symbols(generator, 20)
        self.fill(0, a_words)
        self.fill(1, [word(1 << 10, 0)] * 20)
        self.streams()
        operation = self.op(cmac.OP_DEMAP, 20, demap.QAM16)
        s = operation.start
        self.refuse(2, s + 13)
        self.finish()
        fault = self.cluster.faults[0]
        self.assertEqual((fault["cause"], fault["pc"], fault["cut"]), (CAUSE_REFUSED, operation.entry.pc, s + 15))
        expected = brute.stream(demap.QAM16, 1000, 4, [1 << 10] * 20, [calu.unpack(value) for value in a_words])
        words = [self.banks.words[2][offset] for offset in range(20)]
        # S steps 2 and 3 store in F and before it, and the refused step 1
        # leaves the generator behind by its four words; step 4 comes after F
        self.assertEqual(words[:4], expected[:4])
        self.assertEqual(words[4:12], expected[8:16])
        self.assertEqual(words[12:], [None] * 8)
        self.assertEqual(self.cluster.retires, [])

    def test_refused_read_cuts_partial_words(self):
        generator = random.Random(4)
        self.fill(0, random_symbols(generator, 16))
        self.fill(1, random_symbols(generator, 16))
        self.streams(a_stride=4)
        operation = self.op(cmac.OP_DEMAP, 9, demap.QAM64)
        s = operation.start
        # B step 3 refused: F = s + 6, so only S steps up to s + 6 would store, and none exists
        self.refuse(1, s + 4)
        self.finish()
        self.assertEqual(self.cluster.faults[0]["cut"], s + 6)
        self.assertEqual([self.banks.words[2][offset] for offset in range(14)], [None] * 14)
        self.assertEqual(self.cluster.retires, [])
        self.assertFalse(self.cluster.busy(s + 7))
        self.assertTrue(self.cluster.busy(s + 6))

    def test_refused_last_store_still_retires(self):
        generator = random.Random(6)
        a_words = random_symbols(generator, 16)
        self.fill(0, a_words)
        self.streams()
        operation = self.op(cmac.OP_DEMAP, 10, demap.QPSK | demap.WEIGHT_CONST)
        s = operation.start
        self.refuse(2, s + 14)
        self.finish()
        self.assertEqual(self.cluster.faults[0]["cut"], s + 16)
        self.assertEqual(self.cluster.retires, [(s + 15, operation.entry.pc)])
        expected = brute.stream(demap.QPSK, 1000, 4, [0x100] * 10, [calu.unpack(value) for value in a_words[:10]])
        self.assertEqual([self.banks.words[2][offset] for offset in range(5)], expected[:4] + [None])

    def test_cut_by_a_later_operation(self):
        # A COPY's refused read in s + 10 gives F = s + 12, in which the
        # DEMAP's only word is presented, and it retires in F+1. One cycle
        # earlier, the word is not stored and the DEMAP does not retire.
        for refused, retires in ((10, True), (9, False)):
            with self.subTest(refused=refused):
                self.setUp()
                self.fill(0, [word(5000, -5000)] * 2)
                self.streams(shift=0)
                operation = self.op(cmac.OP_DEMAP, 2, demap.QPSK | demap.WEIGHT_CONST)
                self.config(CFG_A0, desc0(0, 3))
                self.config(CFG_S0, desc0(0, 4))
                copy = self.op(cmac.OP_COPY, 32)
                s = operation.start
                self.assertEqual(copy.start, s + 4)
                self.refuse(3, s + refused)
                self.finish()
                self.assertEqual(self.cluster.faults[0]["cut"], s + refused + 2)
                self.assertEqual(operation.retire, s + 13)
                self.assertEqual([pc for _, pc in self.cluster.retires], [operation.entry.pc] if retires else [])
                self.assertEqual(self.banks.words[2][0], 0x817F817F if retires else None)

    def test_held_operation_is_emptied(self):
        self.streams()
        operation = self.op(cmac.OP_DEMAP, 8, demap.QPSK)
        self.config(CFG_A0, desc0(0, 3))
        search = self.op(cmac.OP_SEARCH, 2)
        self.assertEqual(search.held_behind, cmac.OP_DEMAP)
        # A refused second A step faults in s + 4, before the SEARCH's start
        self.refuse(0, operation.start + 2)
        self.finish()
        self.assertEqual(self.cluster.faults[0]["cut"], operation.start + 4)
        self.assertLess(self.cluster.faults[0]["cut"], search.start)
        self.assertIsNotNone(search.dropped_at)
        self.assertEqual(self.cluster.retires, [])

    def test_held_operation_due_in_fault_cycle(self):
        # A CMAC held until s + 21 by a DEMAP of 16 steps, and a refused S
        # step in s + 19 that faults in exactly that cycle. The CMAC must not
        # start, so its CLR leaves the accumulators of the first CMAC alone.
        self.fill(3, [word(100, 0)] * 4)
        self.fill(4, [word(3, 0)] * 4)
        self.config(CFG_A0, desc0(0, 3))
        self.config(CFG_B0, desc0(0, 4))
        self.op(cmac.OP_CMAC, 4)
        self.cycle += 20
        self.streams()
        self.config(CFG_A0, desc0(0, 0))
        operation = self.op(cmac.OP_DEMAP, 64, demap.QAM16 | demap.WEIGHT_CONST)
        self.config(CFG_A0, desc0(0, 3))
        self.config(CFG_B0, desc0(0, 4))
        held = self.op(cmac.OP_CMAC, 4, mods=cmac.MOD_CLR)
        s = operation.start
        self.assertEqual((held.start, held.held_behind), (s + 21, cmac.OP_DEMAP))
        self.refuse(2, s + 19)
        self.finish()
        self.assertEqual(self.cluster.faults[0]["cut"], held.start)
        self.assertEqual(held.dropped_at, held.start)
        self.assertIsNone(held.entry.start)
        self.assertEqual(self.cluster.accumulators.values[:4], [(300, 0)] * 4)
        self.assertFalse(self.cluster.busy(s + 22))

    def test_configuration_write_due_in_fault_cycle(self):
        # A write pushed in F - 1 would start in F, so it is emptied with the
        # queue, whether the refusal is found before the push or after it
        for known in (False, True):
            with self.subTest(known=known):
                self.setUp()
                self.fill(0, [word(1000, -1000)] * 8)
                self.streams()
                operation = self.op(cmac.OP_DEMAP, 8, demap.QPSK | demap.WEIGHT_CONST)
                s = operation.start
                self.refuse(0, s + 2)
                self.cycle = s + 3
                if known:
                    self.cluster.resolve(self.cycle)
                    self.assertEqual(len(self.cluster.faults), 1)
                self.config(CFG_WEIGHT, 0x0200)
                self.finish()
                write = self.cluster.operations[-1]
                self.assertEqual(self.cluster.faults[0]["cut"], s + 4)
                self.assertEqual(write.dropped_at, s + 4)
                self.assertFalse(self.cluster.dropped(write.entry))
                self.assertEqual(self.cluster.configuration()[CFG_WEIGHT], 0x0100)


class Decode(unittest.TestCase):
    @staticmethod
    def insn(opcode, funct3, funct7, mods=0, rs1=10, rs2=11):
        return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (mods << 7) | opcode

    def legal(self, insn, **build):
        hart = iss.Hart(build=iss.BuildOptions(**build))
        return hart.vector_word_legal(iss.decode(0, insn))

    def test_operations(self):
        mac, alu = iss.OPC_CUSTOM1, iss.OPC_CUSTOM0
        for build in ({}, {"has_butterfly": False}, {"has_cgen": False, "has_butterfly": False}):
            with self.subTest(**build):
                self.assertTrue(self.legal(self.insn(mac, 0, 8), **build))
                self.assertTrue(self.legal(self.insn(mac, 0, 8, mods=3), **build))
                self.assertFalse(self.legal(self.insn(mac, 0, 8, mods=4), **build))
                self.assertFalse(self.legal(self.insn(mac, 0, 8, mods=16), **build))
                self.assertFalse(self.legal(self.insn(mac, 0, 7), **build))
                self.assertFalse(self.legal(self.insn(mac, 0, 9), **build))
                self.assertFalse(self.legal(self.insn(alu, 0, 8), **build))
        self.assertFalse(self.legal(self.insn(mac, 0, 8), has_mac=False))

    def test_configuration_indices(self):
        mac, alu = iss.OPC_CUSTOM1, iss.OPC_CUSTOM0
        for index in range(16):
            with self.subTest(index=index):
                self.assertEqual(self.legal(self.insn(mac, 1, index, rs2=0)), index in (0, 1, 2, 3, 4, 5, 6, 9, 10))
                self.assertEqual(self.legal(self.insn(alu, 1, index, rs2=0)), index <= 8)

    def test_no_product_shift_check(self):
        hart = iss.Hart()
        hart.x[10], hart.x[11] = 4096, 0xFFFF_FFFF
        hart.written[10] = hart.written[11] = True
        entry = hart.vector_instruction(iss.decode(0, self.insn(iss.OPC_CUSTOM1, 0, 8)), False)
        self.assertEqual((entry.func, entry.rs2_value), (8, 0xFFFF_FFFF))
        hart.x[10] = 1
        with self.assertRaises(iss.Trap):
            hart.vector_instruction(iss.decode(0, self.insn(iss.OPC_CUSTOM1, 0, 8)), False)


class Counters(Bench):
    def test_cases(self):
        self.streams(a_stride=4)
        self.op(cmac.OP_DEMAP, 6, demap.BPSK)
        self.config(CFG_A0, desc0(0, 3))
        self.op(cmac.OP_SEARCH, 2)
        self.config(CFG_A0, desc0(0, 0))
        self.op(cmac.OP_DEMAP, 6, demap.QAM64 | demap.WEIGHT_CONST)
        # The configuration error comes once the others have retired, so it cuts nothing
        self.cycle += 100
        self.cluster.resolve(self.cycle)
        self.config(CFG_SCALE, 0)
        self.op(cmac.OP_DEMAP, 6, demap.QAM16)
        self.finish()
        model = types.SimpleNamespace(earlier_macs=[], mac=self.cluster)
        counts, seen = run_top.demap_counts(model)
        self.assertTrue(seen)
        self.assertEqual(
            {name: value for name, value in counts.items() if value},
            {"demap_bpsk": 1, "demap_qam64": 1, "demap_weight_b": 1, "demap_weight_const": 1, "demap_rate_1": 1,
             "demap_rate_2": 1, "demap_empty_steps": 4, "demap_config": 1, "demap_held": 1},
        )
        counts, seen = run_top.demap_counts(types.SimpleNamespace(earlier_macs=[], mac=MacCluster(self.ownership, self.banks)))
        self.assertFalse(seen)
        self.assertEqual(set(counts.values()), {0})


if __name__ == "__main__":
    unittest.main()
