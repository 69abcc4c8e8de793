# ============================================================================
# test_top.py  Cluster, crossbar and DMA model against hand results
# ============================================================================

import os
import subprocess
import sys
import tempfile
import unittest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

from mbp_model import calu, xbar  # noqa: E402
from mbp_model.dma import (  # noqa: E402
    CAUSE_ABORT, CAUSE_BANK, CAUSE_DESC, CAUSE_SLVERR, STATUS_BUSY, STATUS_DONE, STATUS_ERROR, AxiLog, Dma, DmaModelError,
    SystemMemory)
from mbp_model.iss import VCLASS_CFG, VCLASS_OP, VectorPush  # noqa: E402
from mbp_model.vseq import AluCluster  # noqa: E402


def desc0(offset, bank, mode=xbar.LINEAR, stride=1):
    return (offset & 0xFFF) | (bank << 12) | (mode << 16) | ((stride & 0xFFF) << 18)


def word(in_phase, quadrature):
    return calu.pack((in_phase, quadrature))


class Bench:
    """An ALU cluster with banks 0 to 3 owned by it from cycle 0."""

    def __init__(self, owned=(0, 1, 2, 3)):
        self.ownership = xbar.Ownership()
        for bank in owned:
            self.ownership.set_owner(bank, 0, xbar.ALU)
        self.banks = xbar.Banks()
        self.cluster = AluCluster(self.ownership, self.banks)

    def config(self, cycle, index, value):
        self.cluster.push(VectorPush(cycle, "alu", VCLASS_CFG, index, 0, value, 0, 0x1000 + cycle))

    def op(self, cycle, func, mods, length, operand=0, pc=None):
        entry = VectorPush(cycle, "alu", VCLASS_OP, func, mods, length, operand, pc or 0x2000 + cycle)
        self.cluster.push(entry)
        return self.cluster.operations[-1]

    def fill(self, bank, words):
        for offset, value in enumerate(words):
            self.banks.write(bank, offset, value)

    def finish(self):
        self.cluster.resolve(1 << 40)
        self.cluster.finish(1 << 40, final=True)


# ============================================================================
# Arithmetic
# ============================================================================


class ArithmeticTest(unittest.TestCase):
    def test_rotation_saturates_negation(self):
        self.assertEqual(calu.rotate((-32768, 5), 2), (32767, -5))
        self.assertEqual(calu.rotate((3, -32768), 1), (32767, 3))
        self.assertEqual(calu.rotate((-32768, 7), 3), (7, 32767))
        self.assertEqual(calu.rotate((100, -200), 0), (100, -200))
        self.assertEqual(calu.rotate((100, -200), 5), (0, 0))

    def test_convergent_rounding(self):
        self.assertEqual(calu.round_shift(5, 1), 2)
        self.assertEqual(calu.round_shift(7, 1), 4)
        self.assertEqual(calu.round_shift(-5, 1), -2)
        self.assertEqual(calu.round_shift(-7, 1), -4)
        self.assertEqual(calu.round_shift(-6, 2), -2)
        self.assertEqual(calu.round_shift(9, 0), 9)

    def test_dump_saturates(self):
        self.assertEqual(calu.dump_word([(1 << 20, -(1 << 20))], 2), word(32767, -32768))
        top = (1 << 31) - 1
        self.assertEqual(calu.dump_word([(top, top)] * 4, 31), word(4, 4))

    def test_element_operations(self):
        a, b = word(30000, -5), word(10000, 32000)
        self.assertEqual(calu.element(calu.OP_ADD, 0, 0, a, b), word(32767, 31995))
        self.assertEqual(calu.element(calu.OP_ADD, 1, 0, a, b), word(-2000, 9995))
        self.assertEqual(calu.element(calu.OP_SUB, 2, 0, a, b), word(32767, 31995))
        self.assertEqual(calu.element(calu.OP_MAX, 0, 0, a, b), word(30000, 32000))
        self.assertEqual(calu.element(calu.OP_MIN, 0, 0, a, b), word(10000, -5))
        self.assertEqual(calu.element(calu.OP_THR, 30005, 0, a), a)
        self.assertEqual(calu.element(calu.OP_THR, 30006, 0, a), 0)
        self.assertEqual(calu.element(calu.OP_DESCR, 0, 1, a), word(5, 30000))

    def test_accumulator_saturation_sets_sticky_bit(self):
        accumulators = calu.Accumulators()
        for _ in range(3):
            accumulators.add(2, 5, (1 << 30, 0))
        self.assertEqual(accumulators.values[2][5], ((1 << 31) - 1, 0))
        self.assertEqual(accumulators.overflow, 1 << 5)


# ============================================================================
# Address generators and ownership
# ============================================================================


class StreamTest(unittest.TestCase):
    def test_linear_wraps_and_negative_stride(self):
        stream = xbar.Stream(desc0(4090, 0, stride=1), 0)
        self.assertEqual([stream.offset(n) for n in (0, 5, 6, 10)], [4090, 4095, 0, 4])
        stream = xbar.Stream(desc0(2, 0, stride=-1), 0)
        self.assertEqual([stream.offset(n) for n in range(4)], [2, 1, 0, 4095])
        self.assertEqual(stream.rate(), 4)

    def test_circular_wraps_in_the_middle(self):
        stream = xbar.Stream(desc0(1040, 0, xbar.CIRC), 1000 | (64 << 16))
        stream.check()
        self.assertEqual([stream.offset(n) for n in (0, 23, 24, 87, 88)], [1040, 1063, 1000, 1063, 1000])

    def test_bit_reversed(self):
        stream = xbar.Stream(desc0(16, 0, xbar.BITREV, 5), 3 << 16)
        self.assertEqual([stream.offset(n) for n in range(9)], [16, 20, 18, 22, 17, 21, 19, 23, 24])
        self.assertEqual(stream.rate(), 1)

    def test_descriptor_rules(self):
        bad = [
            (desc0(1040, 0, xbar.CIRC), 1002 | (64 << 16)),
            (desc0(999, 0, xbar.CIRC), 1000 | (64 << 16)),
            (desc0(1000, 0, xbar.CIRC, 17), 1000 | (64 << 16)),
            (desc0(4000, 0, xbar.CIRC), 4000 | (100 << 16)),
            (desc0(0, 0, xbar.BITREV), 13 << 16),
            (desc0(0, 0, 3), 0),
        ]
        for first, second in bad:
            with self.assertRaises(xbar.DescriptorError):
                xbar.Stream(first, second).check()
        xbar.Stream(desc0(1000, 0, xbar.CIRC, 16), 1000 | (64 << 16)).check()

    def test_rates(self):
        self.assertEqual(xbar.Stream(desc0(0, 0, stride=3), 0).rate(), 4)
        self.assertEqual(xbar.Stream(desc0(0, 0, stride=-2), 0).rate(), 2)
        self.assertEqual(xbar.Stream(desc0(0, 0, stride=0), 0).rate(), 1)


class OwnershipTest(unittest.TestCase):
    @staticmethod
    def command(operation, bank, named=0, new=0):
        return operation | (bank << 4) | (named << 8) | (new << 12)

    def test_change_takes_two_cycles(self):
        table = xbar.Ownership()
        self.assertTrue(table.command(self.command(xbar.CLAIM, 3, new=xbar.DMA), 10))
        self.assertEqual(table.owner(3, 11), xbar.NONE)
        self.assertEqual(table.owner(3, 12), xbar.DMA)
        self.assertEqual(table.table(11), 0x8000)
        self.assertEqual(table.table(12), 0x3000)

    def test_rejections(self):
        table = xbar.Ownership()
        self.assertTrue(table.command(self.command(xbar.CLAIM, 1, new=xbar.ALU), 10))
        self.assertFalse(table.command(self.command(xbar.CLAIM, 1, new=xbar.MAC), 10))
        self.assertFalse(table.command(self.command(xbar.RELEASE, 1, named=xbar.ALU), 11))
        self.assertFalse(table.command(self.command(xbar.CLAIM, 1, new=xbar.MAC), 12))
        self.assertFalse(table.command(self.command(xbar.RELEASE, 1, named=xbar.DMA), 12))
        self.assertFalse(table.command(self.command(xbar.TRANSFER, 1, named=xbar.ALU, new=xbar.ALU), 12))
        self.assertFalse(table.command(self.command(xbar.TRANSFER, 1, named=xbar.ALU, new=xbar.NONE), 12))
        self.assertFalse(table.command(self.command(xbar.CLAIM, 2, new=xbar.NONE), 12))
        self.assertTrue(table.command(self.command(xbar.TRANSFER, 1, named=xbar.ALU, new=xbar.DMA), 12))
        self.assertEqual(table.owner(1, 14), xbar.DMA)


# ============================================================================
# ALU cluster timing
# ============================================================================


class TimingTest(unittest.TestCase):
    def test_element_operation_cycles(self):
        bench = Bench()
        bench.config(90, 0, desc0(0, 0))
        bench.config(91, 2, desc0(0, 1))
        bench.config(92, 4, desc0(0, 2))
        operation = bench.op(100, calu.OP_ADD, calu.LOAD_OPND, 64)
        self.assertEqual(operation.start, 101)
        self.assertEqual([access.cycle for access in operation.reads if access.port == "A"][:2], [102, 103])
        self.assertEqual(operation.first_store(), 108)
        self.assertEqual(operation.retire, 124)

    def test_rate_two_and_rule_one(self):
        bench = Bench()
        bench.config(90, 0, desc0(0, 0, stride=2))
        bench.config(91, 2, desc0(0, 1))
        bench.config(92, 4, desc0(0, 2))
        first = bench.op(100, calu.OP_MAX, calu.LOAD_OPND, 10)
        self.assertEqual(first.steps, 5)
        self.assertEqual(first.retire, 101 + 7 + 4 + 1)
        bench.config(101, 0, desc0(100, 0))
        second = bench.op(102, calu.OP_MIN, calu.LOAD_OPND, 4)
        self.assertEqual(first.last_read(), 106)
        self.assertEqual(second.start, 107)

    def test_read_after_write_waits_for_the_store(self):
        bench = Bench()
        bench.config(90, 0, desc0(0, 0))
        bench.config(91, 4, desc0(0, 1))
        first = bench.op(100, calu.OP_THR, calu.LOAD_ONE, 8)
        bench.config(101, 0, desc0(0, 1))
        bench.config(102, 4, desc0(0, 2))
        second = bench.op(103, calu.OP_THR, calu.LOAD_ONE, 8)
        self.assertEqual(first.stores[-1].cycle, 109)
        self.assertEqual(second.start, 109)

    def test_store_port_order(self):
        bench = Bench()
        bench.config(90, 0, desc0(0, 0, stride=4))
        bench.config(91, 4, desc0(0, 1))
        first = bench.op(100, calu.OP_THR, calu.LOAD_ONE, 8)
        bench.config(101, 0, desc0(0, 3))
        bench.config(102, 4, desc0(0, 2))
        second = bench.op(103, calu.OP_THR, calu.LOAD_ONE, 8)
        self.assertEqual(first.last_store(), 101 + 7 + 7)
        self.assertEqual(second.start, 110)
        self.assertEqual(second.first_store(), 117)

    def test_dump_rates(self):
        cases = [
            (calu.LOAD_ONE, 4, 1, 2),
            (calu.LOAD_ONE, 8, 1, 4),
            (calu.LOAD_TWO, 4, 1, 1),
            (calu.LOAD_TWO, 16, 1, 4),
            (calu.LOAD_ONE, 8, 2, 2),
            (calu.LOAD_TWO, 8, 4, 0.5),
        ]
        for mode, period, stride, rate in cases:
            bench = Bench()
            bench.config(90, 0, desc0(0, 0))
            bench.config(91, 2, desc0(0, 1))
            bench.config(92, 4, desc0(0, 2, stride=stride))
            bench.config(93, 6, period)
            operation = bench.op(100, calu.OP_CORR, mode, 64)
            self.assertEqual(operation.rate, rate, (mode, period, stride))

    def test_dump_retire(self):
        bench = Bench()
        bench.config(90, 0, desc0(0, 0))
        bench.config(91, 4, desc0(0, 2))
        bench.config(92, 6, 8)
        operation = bench.op(100, calu.OP_CORR, calu.LOAD_ONE, 16)
        s = operation.start
        self.assertEqual(sorted({access.cycle for access in operation.stores}), [s + 11, s + 12, s + 13, s + 14])
        self.assertEqual(operation.retire, s + 15)

    def test_correlate_without_dump_retires_at_last_update(self):
        bench = Bench()
        bench.config(90, 0, desc0(0, 0))
        operation = bench.op(100, calu.OP_CORR, calu.LOAD_ONE, 9)
        self.assertEqual(operation.retire, 101 + 6 + 2)


# ============================================================================
# ALU cluster data
# ============================================================================


class DataTest(unittest.TestCase):
    def test_correlate_dump_sums_lanes(self):
        bench = Bench()
        samples = [word(100 * n + 1, -3 * n) for n in range(8)]
        bench.fill(0, samples)
        bench.fill(2, [0] * 64)
        bench.config(90, 0, desc0(0, 0))
        bench.config(91, 4, desc0(0, 2))
        bench.config(92, 6, 4 | (1 << 16))
        bench.config(93, 7, 0o76543210)
        bench.op(100, calu.OP_CORR, calu.LOAD_ONE | 0x10, 8)
        bench.finish()
        for period in range(2):
            block = [calu.unpack(samples[n]) for n in range(4 * period, 4 * period + 4)]
            for index in range(8):
                products = [calu.rotate(sample, index) for sample in block]
                expected = calu.dump_word(products, 1)
                self.assertEqual(bench.banks.read(2, 8 * period + index), expected, (period, index))
        self.assertEqual(len(bench.cluster.retires), 1)

    def test_broadcast_lags(self):
        bench = Bench()
        samples = [word(n, 1000 - n) for n in range(80)]
        bench.fill(0, samples)
        bench.config(90, 0, desc0(0, 0, stride=1))
        bench.config(91, 4, desc0(0, 2))
        bench.config(92, 6, 64)
        bench.op(100, calu.OP_CORR, calu.LOAD_BCAST | 0x10, 80)
        bench.finish()
        for lane in range(8):
            in_phase = sum(n - 7 + lane for n in range(7, 71))
            quadrature = sum(1000 - (n - 7 + lane) for n in range(7, 71))
            self.assertEqual(bench.banks.read(2, lane), word(in_phase, calu.sat16(quadrature)), lane)
        in_phase = sum(n - 7 + 3 for n in range(15, 79))
        quadrature = sum(1000 - (n - 7 + 3) for n in range(15, 79))
        self.assertEqual(bench.banks.read(2, 8 + 3), calu.pack((calu.sat16(in_phase), calu.sat16(quadrature))))

    def test_refused_step_faults_and_empties_queue(self):
        bench = Bench(owned=(1, 2, 3))
        bench.config(90, 0, desc0(0, 0))
        bench.config(91, 4, desc0(0, 2))
        first = bench.op(100, calu.OP_THR, calu.LOAD_ONE, 64)
        second = bench.op(101, calu.OP_THR, calu.LOAD_ONE, 64)
        cluster = bench.cluster
        self.assertFalse(cluster.faulted(104))
        self.assertTrue(cluster.faulted(105))
        fault = cluster.fault_at(105)
        self.assertEqual((fault["pc"], fault["cause"]), (first.entry.pc, 1))
        self.assertIsNone(second.entry.start)
        bench.finish()
        self.assertEqual(cluster.retires, [])
        self.assertEqual(bench.banks.counter(0, False, 1000), 0)

    def test_fault_drops_queued_configuration_writes(self):
        bench = Bench(owned=(1, 2, 3))
        bench.config(90, 0, desc0(0, 0))
        bench.config(91, 4, desc0(0, 2))
        bench.op(100, calu.OP_THR, calu.LOAD_ONE, 64)
        bench.op(101, calu.OP_THR, calu.LOAD_ONE, 64)
        bench.config(102, 4, desc0(0, 3))
        self.assertTrue(bench.cluster.faulted(105))
        bench.cluster.clear_fault(110)
        bench.config(111, 0, desc0(0, 1))
        operation = bench.op(112, calu.OP_THR, calu.LOAD_ONE, 8)
        self.assertEqual(operation.streams["S"].bank, 2)
        self.assertFalse(bench.cluster.faulted(130))

    def test_operation_retiring_by_the_fault_cycle_retires(self):
        bench = Bench(owned=(0, 1, 2))
        bench.config(90, 0, desc0(0, 0))
        bench.config(91, 4, desc0(0, 6))
        operation = bench.op(100, calu.OP_THR, calu.LOAD_ONE, 8)
        self.assertEqual(operation.start, 101)
        self.assertTrue(bench.cluster.faulted(111))
        self.assertEqual(bench.cluster.fault_at(111)["cut"], 110)
        bench.finish()
        self.assertEqual(bench.cluster.retires, [(110, operation.entry.pc)])

    def test_configuration_write_in_the_fault_cycle_is_dropped(self):
        bench = Bench(owned=(1, 2, 3))
        bench.config(90, 0, desc0(0, 0))
        bench.config(91, 4, desc0(0, 2))
        bench.op(100, calu.OP_THR, calu.LOAD_ONE, 64)
        cluster = bench.cluster
        self.assertFalse(cluster.faulted(104))
        self.assertEqual(cluster.fault_at(105)["cut"], 104)

        entry = VectorPush(104, "alu", VCLASS_CFG, 4, 0, desc0(0, 3), 0, 0x3000)
        cluster.push(entry)
        self.assertIsNone(entry.start)
        self.assertTrue(cluster.dropped(entry))
        self.assertEqual(cluster.configuration()[4], desc0(0, 2))

        cluster.clear_fault(110)
        bench.config(111, 0, desc0(0, 1))
        operation = bench.op(112, calu.OP_THR, calu.LOAD_ONE, 8)
        self.assertEqual(operation.streams["S"].bank, 2)
        self.assertFalse(cluster.faulted(130))

    def test_configuration_error_faults_at_start(self):
        bench = Bench()
        bench.config(90, 0, desc0(0, 1))
        bench.config(91, 4, desc0(0, 1))
        operation = bench.op(100, calu.OP_THR, calu.LOAD_ONE, 8)
        self.assertEqual(operation.start, 101)
        self.assertFalse(bench.cluster.faulted(101))
        self.assertTrue(bench.cluster.faulted(102))
        self.assertEqual(bench.cluster.fault_at(102)["cause"], 2)

    def status(self, cluster, cycle):
        return cluster.busy(cycle), cluster.level(cycle), cluster.faulted(cycle)

    def test_busy_falls_with_a_refused_step(self):
        bench = Bench(owned=(1, 2, 3))
        bench.config(90, 0, desc0(0, 0))
        bench.config(91, 4, desc0(0, 2))
        bench.op(100, calu.OP_THR, calu.LOAD_ONE, 64)
        bench.op(101, calu.OP_THR, calu.LOAD_ONE, 64)
        bench.op(102, calu.OP_THR, calu.LOAD_ONE, 64)
        cluster = bench.cluster
        self.assertEqual(self.status(cluster, 104), (True, 2, False))
        self.assertEqual(self.status(cluster, 105), (False, 0, True))

    def test_busy_falls_with_a_configuration_error(self):
        bench = Bench()
        bench.config(90, 0, desc0(0, 1))
        bench.config(91, 4, desc0(0, 1))
        bench.op(100, calu.OP_THR, calu.LOAD_ONE, 8)
        bench.op(101, calu.OP_THR, calu.LOAD_ONE, 8)
        cluster = bench.cluster
        self.assertEqual(self.status(cluster, 101), (True, 1, False))
        self.assertEqual(self.status(cluster, 102), (False, 0, True))

    def test_busy_of_an_operation_that_retires_after_the_fault(self):
        bench = Bench()
        bench.config(90, 0, desc0(0, 0))
        bench.config(91, 4, desc0(0, 2))
        first = bench.op(100, calu.OP_THR, calu.LOAD_ONE, 4)
        bench.config(106, 4, desc0(0, 0))
        bench.op(107, calu.OP_THR, calu.LOAD_ONE, 4)
        cluster = bench.cluster
        self.assertEqual(cluster.fault_at(109)["cut"], 108)
        self.assertEqual(self.status(cluster, 109), (True, 0, True))
        self.assertEqual(self.status(cluster, 110), (False, 0, True))
        bench.finish()
        self.assertEqual(cluster.retires, [(109, first.entry.pc)])

    def test_busy_of_a_faulting_operation_that_retires_first(self):
        bench = Bench(owned=(0, 1, 2))
        bench.config(90, 0, desc0(0, 0))
        bench.config(91, 4, desc0(0, 6))
        bench.op(100, calu.OP_THR, calu.LOAD_ONE, 8)
        cluster = bench.cluster
        self.assertEqual(self.status(cluster, 110), (True, 0, False))
        self.assertEqual(self.status(cluster, 111), (False, 0, True))


# ============================================================================
# DMA
# ============================================================================


class DmaTest(unittest.TestCase):
    @staticmethod
    def descriptor(next_address, system, bank, offset, rows, flags):
        words = [next_address, system, offset | (bank << 12) | (rows << 16), flags]
        return sum(value << (32 * k) for k, value in enumerate(words))

    def setUp(self):
        self.ownership = xbar.Ownership()
        self.ownership.set_owner(5, 0, xbar.DMA)
        self.banks = xbar.Banks()
        self.memory = SystemMemory()
        self.dma = Dma(self.memory, self.ownership, self.banks)

    def test_load_then_save(self):
        self.memory.rows[0x100] = (4 << 96) | (5 << 64) | (6 << 32) | 7
        self.memory.rows[0x101] = 0xAAAA_BBBB
        self.memory.rows[0x10] = self.descriptor(0x110, 0x1000, 5, 8, 2, 0)
        self.memory.rows[0x11] = self.descriptor(0, 0x2000, 5, 8, 1, 1 | 4)
        self.dma.write(0x2_3004, 0x100, 10)
        self.dma.write(0x2_3000, 1, 11)
        self.assertEqual([self.banks.read(5, offset) for offset in range(8, 13)], [7, 6, 5, 4, 0xAAAA_BBBB])
        self.assertEqual(self.memory.rows[0x200], (4 << 96) | (5 << 64) | (6 << 32) | 7)
        self.assertEqual(self.dma.status, STATUS_DONE)
        self.assertEqual(self.dma.done_count, 2)

    def test_bad_descriptor_and_bank_fault(self):
        self.memory.rows[0x10] = self.descriptor(0, 0x1008, 5, 0, 1, 4)
        self.dma.write(0x2_3004, 0x100, 10)
        self.dma.write(0x2_3000, 1, 11)
        self.assertEqual(self.dma.status, STATUS_ERROR | (CAUSE_DESC << 4))
        self.assertEqual(self.dma.err_desc, 0x100)
        self.memory.rows[0x10] = self.descriptor(0, 0x1000, 4, 0, 1, 4)
        self.memory.rows[0x100] = 1
        self.dma.end_cycle = 12
        self.dma.write(0x2_3000, 1, 20)
        self.assertEqual(self.dma.status, STATUS_ERROR | (CAUSE_BANK << 4))
        self.assertFalse(self.banks.known(4, 0))


    def start_long_load(self, cycle):
        self.memory.rows.update({0x100 + row: row for row in range(512)})
        self.memory.rows[0x10] = self.descriptor(0, 0x1000, 5, 0, 512, 4)
        self.dma.write(0x2_3004, 0x100, cycle - 1)
        self.dma.write(0x2_3000, 1, cycle)

    def test_abort_leaves_the_rows_unknown(self):
        self.start_long_load(11)
        self.assertTrue(self.banks.known(5, 0))
        self.dma.write(0x2_3000, 2, 30)
        self.assertEqual(self.dma.status, STATUS_ERROR | (CAUSE_ABORT << 4))
        self.assertEqual((self.dma.err_desc, self.dma.done_count), (0x100, 0))
        self.assertFalse(self.banks.known(5, 0))
        self.assertFalse(self.banks.known(5, 2047))

    def test_bank_taken_before_the_first_descriptor_completes(self):
        self.start_long_load(11)
        self.assertTrue(self.ownership.command(0x1352, 40))
        self.assertEqual(self.dma.status, STATUS_ERROR | (CAUSE_BANK << 4))
        self.assertEqual(self.dma.err_desc, 0x100)
        self.assertFalse(self.banks.known(5, 100))

    def test_bank_taken_too_late_to_decide(self):
        self.start_long_load(11)
        with self.assertRaises(DmaModelError):
            self.ownership.command(0x1352, 600)

    def test_values_while_busy_come_from_the_log(self):
        measured = {20: STATUS_BUSY | (CAUSE_SLVERR << 4), 21: STATUS_BUSY | STATUS_DONE}
        self.dma.load_probe = measured.get
        self.memory.rows[0x10] = self.descriptor(0, 0x1000, 5, 0, 8, 4)
        self.memory.rows.update({0x100 + row: row for row in range(8)})
        self.memory.errors[0x104] = 2
        self.dma.write(0x2_3004, 0x100, 10)
        self.dma.write(0x2_3000, 1, 11)
        self.assertEqual(self.dma.read(0x2_3008, 20), (True, STATUS_BUSY | (CAUSE_SLVERR << 4)))
        self.assertEqual(self.dma.read(0x2_3008, 21), (True, STATUS_BUSY))
        measured[23] = 0
        self.assertEqual(self.dma.read(0x2_3008, 23), (True, STATUS_ERROR | (CAUSE_SLVERR << 4)))
        self.assertEqual(self.dma.read(0x2_3010, 24), (True, 0x100))


class DmaAbortLogTest(unittest.TestCase):
    """Aborts placed against a logged AXI run: two LOADs, or a LOAD and the SAVE behind it."""

    BACKGROUND = 0xEEEE_0000

    def setUp(self):
        self.ownership = xbar.Ownership()
        self.ownership.set_owner(5, 0, xbar.DMA)
        self.banks = xbar.Banks()
        for offset in range(32):
            self.banks.write(5, offset, self.BACKGROUND + offset)
        self.memory = SystemMemory()
        self.memory.rows.update({0x100 + row: 0x1000 + row for row in range(8)})
        self.dma = Dma(self.memory, self.ownership, self.banks)
        self.folder = tempfile.TemporaryDirectory()

    def tearDown(self):
        self.folder.cleanup()

    def run_list(self, lines, abort, delay):
        path = os.path.join(self.folder.name, "axi.log")
        with open(path, "w", encoding="ascii") as log:
            log.write("\n".join(lines) + "\n")
        self.dma.axi_log = AxiLog(path)
        self.dma.abort_delay = delay
        self.dma.write(0x2_3004, 0x100, 10)
        self.dma.write(0x2_3000, 1, 11)
        self.dma.write(0x2_3000, 2, abort)

    def two_loads(self, abort, delay):
        self.memory.rows[0x10] = DmaTest.descriptor(0x110, 0x1000, 5, 0, 4, 0)
        self.memory.rows[0x11] = DmaTest.descriptor(0, 0x1040, 5, 16, 4, 4)
        beats = [f"r {cycle} 0 {int(cycle == 21)}" for cycle in (18, 19, 20, 21)]
        later = [f"r {cycle} 0 {int(cycle == 28)}" for cycle in (25, 26, 27, 28)]
        self.run_list(["ar 13 00000100 0 12", "r 15 0 1", "ar 16 00001000 3 15", "ar 17 00000110 0 16"] + beats
                      + ["r 22 0 1", "ar 23 00001040 3 22"] + later + ["idle 32"], abort, delay)

    def bank_rows(self, first, count):
        return [self.banks.read(5, offset) for offset in range(4 * first, 4 * (first + count), 4)]

    def test_beats_before_the_abort_land(self):
        self.two_loads(26, 0)
        self.assertEqual(self.dma.status, STATUS_ERROR | (CAUSE_ABORT << 4))
        self.assertEqual((self.dma.done_count, self.dma.err_desc, self.dma.cur_desc), (1, 0x110, 0x110))
        self.assertEqual(self.bank_rows(0, 5), [0x1000, 0x1001, 0x1002, 0x1003, 0x1004])
        self.assertEqual(self.bank_rows(5, 3), [self.BACKGROUND + 20, self.BACKGROUND + 24, self.BACKGROUND + 28])
        self.assertEqual((self.dma.busy(31), self.dma.busy(32)), (True, False))
        self.assertFalse(self.dma.mismatches)

    def test_abort_delay_moves_the_cut(self):
        self.two_loads(26, -1)
        self.assertEqual(self.bank_rows(4, 2), [self.BACKGROUND + 16, self.BACKGROUND + 20])
        self.assertEqual(self.dma.done_count, 1)

    def test_descriptor_landed_but_not_completed(self):
        self.two_loads(22, 0)
        self.assertEqual(self.bank_rows(0, 5), [0x1000, 0x1001, 0x1002, 0x1003, self.BACKGROUND + 16])
        self.assertEqual((self.dma.done_count, self.dma.err_desc), (0, 0x100))

    def load_then_save(self, strobes, presented=27, idle=36):
        self.memory.rows[0x10] = DmaTest.descriptor(0x110, 0x1000, 5, 0, 2, 0)
        self.memory.rows[0x11] = DmaTest.descriptor(0, 0x3000, 5, 0, 2, 1 | 4)
        self.run_list(["ar 13 00000100 0 12", "r 15 0 1", "ar 16 00001000 1 15", "ar 17 00000110 0 16", "r 18 0 0",
                       "r 19 0 1", "r 20 0 1", f"aw 30 00003000 1 {presented}", f"w 31 {strobes} 0", "w 32 0000 1",
                       "b 34 2", f"idle {idle}"], 26, 0)

    def test_abort_between_a_load_and_a_save(self):
        self.load_then_save("0000")
        self.assertEqual(self.dma.status, STATUS_ERROR | (CAUSE_ABORT << 4))
        self.assertEqual((self.dma.done_count, self.dma.err_desc, self.dma.cur_desc), (1, 0x110, 0x110))
        self.assertEqual(self.bank_rows(0, 2), [0x1000, 0x1001])
        self.assertNotIn(0x300, self.memory.rows)
        self.assertNotIn(0x301, self.memory.rows)
        self.assertFalse(self.dma.mismatches)

    def test_strobes_after_the_abort_are_a_mismatch(self):
        self.load_then_save("ffff")
        self.assertEqual(len(self.dma.mismatches), 1)

    def test_request_presented_after_the_abort_is_a_mismatch(self):
        self.load_then_save("0000", presented=28)
        self.assertEqual(len(self.dma.mismatches), 1)

    def test_idle_before_the_last_response_is_a_mismatch(self):
        self.load_then_save("0000", idle=34)
        self.assertEqual(len(self.dma.mismatches), 1)

    def test_error_before_the_abort_is_outside(self):
        self.memory.rows[0x10] = DmaTest.descriptor(0, 0x1000, 5, 0, 4, 4)
        with self.assertRaises(DmaModelError):
            self.run_list(["ar 13 00000100 0 12", "r 15 0 1", "ar 16 00001000 3 15", "r 18 2 0", "r 19 0 0", "r 20 0 0",
                           "r 21 0 1", "idle 24"], 22, 0)


# ============================================================================
# Retire comparison
# ============================================================================


class CompareRetireTest(unittest.TestCase):
    def run_compare(self, expected, measured):
        script = os.path.join(os.path.dirname(HERE), "compare_retire.py")
        with tempfile.TemporaryDirectory() as folder:
            paths = []
            for name, text in (("expected", expected), ("measured", measured)):
                path = os.path.join(folder, name)
                with open(path, "w", encoding="ascii") as handle:
                    handle.write(text)
                paths.append(path)
            return subprocess.run([sys.executable, script] + paths, capture_output=True, text=True)

    def test_exit_codes(self):
        self.assertEqual(self.run_compare("10 00000100\n", "10 00000100\n").returncode, 0)
        result = self.run_compare("10 00000100\n12 00000104\n", "11 00000100\n")
        self.assertEqual(result.returncode, 1)
        self.assertIn("+1 cycles", result.stdout)
        self.assertIn("missing retire", result.stdout)
        self.assertEqual(self.run_compare("10 00000100\n", "").returncode, 2)
        self.assertEqual(self.run_compare("10 00000100\n", "ten 100\n").returncode, 2)


# ============================================================================
# Generated host checks
# ============================================================================


class GeneratedHooksTest(unittest.TestCase):
    def test_register_checks_match_the_model(self):
        cases = os.path.join(os.path.dirname(os.path.dirname(HERE)), "tests", "cases")
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "top_axil_regs.svh")
            result = subprocess.run(
                [sys.executable, os.path.join(cases, "gen_top_axil.py"), "--out", path], capture_output=True, text=True
            )
            self.assertEqual(result.returncode, 0, result.stderr)
            with open(path, encoding="ascii") as fresh, open(os.path.join(cases, "top_axil_regs.svh"), encoding="ascii") as kept:
                self.assertEqual(fresh.read(), kept.read(), "top_axil_regs.svh is older than the model's register map")


if __name__ == "__main__":
    unittest.main()
