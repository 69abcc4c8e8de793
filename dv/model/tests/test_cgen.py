# ============================================================================
# test_cgen.py  Code generator model against standard code definitions
# ============================================================================

import os
import sys
import unittest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

from mbp_model import cgen  # noqa: E402

# 3GPP downlink scrambling code generators, x^18 + x^7 + 1 and x^18 + x^10 + x^7 + x^5 + 1
POLY_X = (1 << 17) | (1 << 6)
POLY_Y = (1 << 17) | (1 << 9) | (1 << 6) | (1 << 4)
Q_TAPS_X = (4, 6, 15)
Q_TAPS_Y = (5, 6, 8, 9, 10, 11, 12, 13, 14, 15)


def sequence_x(length):
    x = [1] + [0] * 17
    while len(x) < length:
        x.append(x[-18] ^ x[-11])
    return x


def sequence_y(length):
    y = [1] * 18
    while len(y) < length:
        y.append(y[-18] ^ y[-13] ^ y[-11] ^ y[-8])
    return y


def clmul_mod(left, right, poly_full):
    """Polynomial product modulo the full polynomial (bit d set), by schoolbook."""
    product = 0
    for index in range(right.bit_length()):
        if right >> index & 1:
            product ^= left << index
    width = poly_full.bit_length() - 1
    for bit in range(product.bit_length() - 1, width - 1, -1):
        if product >> bit & 1:
            product ^= poly_full << (bit - width)
    return product


def pow_mod(exponent, poly_full):
    result, base = 1, 2
    while exponent:
        if exponent & 1:
            result = clmul_mod(result, base, poly_full)
        base = clmul_mod(base, base, poly_full)
        exponent >>= 1
    return result


def full_polynomial(poly):
    return (poly << 1) | 1


def ovsf_tree(spread):
    codes = [[1]]
    while len(codes[0]) < spread:
        codes = [half for code in codes for half in (code + code, code + [-chip for chip in code])]
    return codes


def setup(generator, context, registers, cycle=0):
    for offset, value in registers.items():
        generator.write(context, offset, value, cycle)
        cycle += 1
    return cycle


class GoldCodes(unittest.TestCase):
    def test_downlink_scrambling_code(self):
        length = 600
        shift = 131072
        code_number = 37
        x = sequence_x(shift + code_number + length + 20)
        y = sequence_y(shift + length + 20)
        mask_q_x = sum(1 << tap for tap in Q_TAPS_X)
        mask_q_y = sum(1 << tap for tap in Q_TAPS_Y)
        for index in range(length):
            self.assertEqual(x[shift + code_number + index], sum(x[code_number + index + tap] for tap in Q_TAPS_X) & 1)
            self.assertEqual(y[shift + index], sum(y[index + tap] for tap in Q_TAPS_Y) & 1)

        generator = cgen.CodeGenerator()
        state_x = sum(x[code_number + bit] << bit for bit in range(18))
        cycle = setup(generator, 2, {
            cgen.POLY_A: POLY_X, cgen.POLY_B: POLY_Y, cgen.STATE_A: state_x, cgen.STATE_B: (1 << 18) - 1,
            cgen.MASK_AI: 1, cgen.MASK_BI: 1, cgen.MASK_AQ: mask_q_x, cgen.MASK_BQ: mask_q_y,
            cgen.CFG: cgen.CFG_GOLD | cgen.CFG_FIB_A | cgen.CFG_FIB_B})
        codes = []
        cycle += cgen.WRITE_DELAY
        while len(codes) < length:
            codes += generator.consume(cycle, 4)[2]
            cycle += 1
        for index in range(length):
            chip_i = x[code_number + index] ^ y[index]
            chip_q = x[shift + code_number + index] ^ y[shift + index]
            self.assertEqual(codes[index], cgen.ROTATION[(chip_i, chip_q)], index)

    def test_galois_m_sequence(self):
        poly = (1 << 9) | (1 << 3)
        full = full_polynomial(poly)
        generator = cgen.CodeGenerator()
        cycle = setup(generator, 0, {cgen.POLY_A: poly, cgen.STATE_A: 0x155, cgen.MASK_AI: 1 << 9,
                                     cgen.MASK_AQ: 0x3, cgen.CFG: cgen.CFG_GOLD})
        cycle += cgen.WRITE_DELAY
        codes = []
        for count in (1, 4, 3, 2, 4, 4, 1, 0, 4) * 40:
            codes += generator.consume(cycle, count)[0]
            cycle += 1
        state = 0x155
        for index, code in enumerate(codes):
            chip_i = cgen.parity(state & (1 << 9))
            chip_q = cgen.parity(state & 0x3)
            self.assertEqual(code, cgen.ROTATION[(chip_i, chip_q)], index)
            state = clmul_mod(state, 2, full)

    def test_ovsf_rows(self):
        for log2_sf in (2, 3, 5, 8, 9):
            spread = 1 << log2_sf
            tree = ovsf_tree(spread)
            for code_number in (0, 1, spread // 2 + 1, spread - 1):
                generator = cgen.CodeGenerator()
                setup(generator, 5, {cgen.OVSF: code_number | (log2_sf << 16) | (7 << 20), cgen.CFG: cgen.CFG_OVSF})
                codes = []
                cycle = 10
                while len(codes) < 2 * spread:
                    codes += generator.consume(cycle, 4)[5]
                    cycle += 1
                for index, code in enumerate(codes[:2 * spread]):
                    chip = tree[code_number][(index + 7) % 512 % spread]
                    self.assertEqual(code, 0 if chip == 1 else 2, (log2_sf, code_number, index))


    def test_masks_see_state_bits_below_the_degree(self):
        generator = cgen.CodeGenerator()
        setup(generator, 1, {cgen.POLY_A: 0x10, cgen.STATE_A: 0x1F0, cgen.POLY_B: 0, cgen.STATE_B: 0x7,
                             cgen.MASK_AI: 0x1F0, cgen.MASK_BI: 0x7, cgen.MASK_AQ: 0x10, cgen.CFG: cgen.CFG_GOLD})
        self.assertEqual(generator.consume(20, 1)[1], [cgen.ROTATION[(1, 1)]])


class Jumps(unittest.TestCase):
    def check_jump(self, poly, fibonacci, state, steps):
        full = full_polynomial(poly)
        value = pow_mod(steps, full)
        self.assertEqual(cgen.x_power_mod(steps, poly), value)
        expected = cgen.advance(state, poly, fibonacci, steps)
        self.assertEqual(cgen.jump(state, poly, fibonacci, value), expected, (poly, fibonacci, steps))

    def test_long_jumps(self):
        for steps in (0, 1, 5, 1000, 77777, 1 << 20):
            self.check_jump(POLY_X, True, 1, steps)
            self.check_jump(POLY_Y, True, (1 << 18) - 1, steps)
            self.check_jump((1 << 24) | (1 << 2), False, 0x123457, steps)

    def test_galois_jump_is_a_product(self):
        poly = (1 << 12) | (1 << 5) | (1 << 3) | 1
        full = full_polynomial(poly)
        for state in (1, 0x5A5, 0x1FFF):
            state &= (1 << 13) - 1
            self.assertEqual(cgen.jump(state, poly, False, pow_mod(999, full)), clmul_mod(state, pow_mod(999, full), full))


class WriteTiming(unittest.TestCase):
    def test_write_takes_effect_three_cycles_later(self):
        generator = cgen.CodeGenerator()
        poly = (1 << 6) | 1
        setup(generator, 0, {cgen.POLY_A: poly, cgen.STATE_A: 1})
        generator.write(0, cgen.STATE_A, 0x40, 20)
        self.assertEqual(generator.read(0, cgen.STATE_A, 20, []), 1 << 0)
        generator.consume(21, 4)
        generator.consume(22, 2)
        self.assertEqual(generator.read(0, cgen.STATE_A, 23, []), 0x40)
        generator.consume(23, 1)
        self.assertEqual(generator.read(0, cgen.STATE_A, 24, []), cgen.advance(0x40, poly, False))

    def test_jump_lands_on_the_state_of_m_plus_3(self):
        poly = POLY_X
        generator = cgen.CodeGenerator()
        setup(generator, 3, {cgen.POLY_A: poly, cgen.STATE_A: 1, cgen.JUMP_A: cgen.x_power_mod(100, poly),
                             cgen.CFG: cgen.CFG_FIB_A})
        generator.consume(10, 4)
        generator.write(3, cgen.JUMP_N, 100, 11)
        generator.consume(12, 4)
        generator.consume(13, 3)
        generator.consume(14, 4)
        expected = cgen.advance(1, poly, True, 4 + 4 + 3 + 100 + 4)
        self.assertEqual(generator.read(3, cgen.STATE_A, 15, []), expected)
        self.assertEqual(generator.read(3, cgen.OVSF, 15, []) >> 20, (4 + 4 + 3 + 100 + 4) % 512)


if __name__ == "__main__":
    unittest.main()
