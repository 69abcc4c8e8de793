# ============================================================================
# test_dfe4.py  Four-channel front end and resampler against hand results
# ============================================================================

import math
import os
import random
import sys
import unittest
from fractions import Fraction

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

from mbp_model import dfe, evt, xbar  # noqa: E402
from mbp_model.iss import PAGE_BYTES, REG_BASE  # noqa: E402

DFE_BASE = REG_BASE + dfe.DFE_PAGE * PAGE_BYTES
EVT_BASE = REG_BASE + evt.EVT_PAGE * PAGE_BYTES
UNITY = 0x8000_0000
TOP_STEP = 0xFFFF_FFFF
ONE = 1 << 32
READY = 12
HALF_WEIGHT = 0x4000


# ============================================================================
# Independent references
# ============================================================================


def lagrange(a, b, c, d, mu):
    """Exact cubic through a, b, c, d at -1, 0, 1, 2, evaluated at mu."""
    return (-a * mu * (mu - 1) * (mu - 2) / 6 + b * (mu + 1) * (mu - 1) * (mu - 2) / 2
            - c * (mu + 1) * mu * (mu - 2) / 2 + d * (mu + 1) * mu * (mu - 1) / 6)


def table_part(a, b, c, d, fraction):
    """The fixed-point table of the Resampler section, with floors and the rounding on fractions."""
    d3 = d - a + 3 * (b - c)
    d2 = 3 * (a + c) - 6 * b
    d1 = 6 * c - 2 * a - 3 * b - d
    mu = math.floor(Fraction(fraction, 1 << 14))
    s2 = d2 + math.floor(Fraction(d3 * mu, 1 << 18))
    s1 = d1 + math.floor(Fraction(s2 * mu, 1 << 18))
    scale = math.floor(Fraction(4 * mu, 3))
    return max(-32768, min(32767, b + round(Fraction(s1 * scale, 1 << 21))))


def step_at(writes, cycle):
    """DFE_RS_STEP as it reads in cycle, from (write cycle, value) pairs."""
    value = UNITY
    for made, written in writes:
        if made + 1 <= cycle:
            value = written
    return value


def resampled(beats, decimation=1, tau0=0, writes=(), count=0):
    """Outputs of a channel with one tap of weight 1/2 and an idle filter.

    Filter output f is completed by input f D, which the filter takes in the
    cycle after its beat, so it is ready 12 cycles after the beat. Returns
    the outputs as dictionaries and the time after each filter output as
    (ready cycle, time).
    """
    filtered = []
    ready = []
    for number, (cycle, word) in enumerate(beats):
        if number % decimation == 0:
            in_phase, quadrature = dfe.split(word)
            filtered.append((in_phase // 2, quadrature // 2))
            ready.append(cycle + READY)

    def sample(j):
        return filtered[j] if j >= 0 else (0, 0)

    tau = Fraction(tau0, ONE)
    outputs = []
    times = []
    for number, cycle in enumerate(ready):
        first = cycle
        while math.floor(tau) == number - 2:
            position = math.floor(tau)
            fraction = int((tau - position) * ONE)
            points = [sample(j) for j in range(position - 1, position + 3)]
            value = dfe.join(*(table_part(*(point[part] for point in points), fraction) for part in (0, 1)))
            outputs.append({"index": (count + len(outputs)) & dfe.INDEX_MASK, "tau": tau, "start": first,
                            "ready": first + 8, "value": value, "filter": number})
            tau += Fraction(1, 2) + Fraction(step_at(writes, cycle - 1), ONE)
            first += 3
        times.append((cycle, tau))
    return outputs, times


def even_words(generator, count):
    return [dfe.join(2 * generator.randint(-16384, 16383), 2 * generator.randint(-16384, 16383)) for _ in range(count)]


# ============================================================================
# Bench
# ============================================================================


class Bench:
    """The front end alone, with every bank owned by FE from cycle 0 unless told otherwise."""

    def __init__(self, owned=range(xbar.BANKS)):
        self.ownership = xbar.Ownership()
        for bank in owned:
            self.ownership.set_owner(bank, 0, xbar.FE)
        self.banks = xbar.Banks()
        self.raised = []
        self.reports = []
        self.front_end = dfe.FrontEnd(self.ownership, self.banks, raise_event=lambda bit, cycle: self.raised.append((cycle, bit)),
                                      report=lambda channel, index, cycle: self.reports.append((cycle, channel, index)))
        self.cycle = 10

    def take(self, cycle):
        cycle = self.cycle if cycle is None else cycle
        self.cycle = cycle + 1
        return cycle

    def write(self, channel, offset, value, cycle=None):
        cycle = self.take(cycle)
        self.assert_ok(self.front_end.write(DFE_BASE + dfe.CHANNEL_BYTES * channel + offset, value, cycle))
        return cycle

    def group(self, offset, value, cycle=None):
        cycle = self.take(cycle)
        self.assert_ok(self.front_end.write(DFE_BASE + offset, value, cycle))
        return cycle

    def read(self, channel, offset, cycle=None):
        cycle = self.take(cycle)
        ok, value = self.front_end.read(DFE_BASE + dfe.CHANNEL_BYTES * channel + offset, cycle)
        self.assert_ok(ok)
        return value

    @staticmethod
    def assert_ok(ok):
        if not ok:
            raise AssertionError("register access refused")

    def setup(self, channel, banks=(0, 1), log_length=6, base=0, decimation=1, resampler=True, tau0=0, step=None, count=None):
        control = dfe.CTRL_RESET | (decimation.bit_length() - 1) << 2
        self.write(channel, dfe.DFE_CTRL, control)
        self.write(channel, dfe.DFE_TAPS, 1)
        self.write(channel, dfe.DFE_COEF, HALF_WEIGHT)
        self.write(channel, dfe.DFE_BUF, banks[0] | banks[1] << 4 | log_length << 8)
        self.write(channel, dfe.DFE_BUF_BASE, base)
        self.write(channel, dfe.DFE_RS_CTRL, int(resampler))
        self.write(channel, dfe.DFE_RS_TAU0, tau0)
        if step is not None:
            self.write(channel, dfe.DFE_RS_STEP, step)
        if count is not None:
            self.write(channel, dfe.DFE_COUNT_LO, count & 0xFFFF_FFFF)
            self.write(channel, dfe.DFE_COUNT_HI, count >> 32)

    def release(self, channel, decimation=1, cycle=None):
        return self.write(channel, dfe.DFE_CTRL, dfe.CTRL_ENABLE | (decimation.bit_length() - 1) << 2, cycle)

    def feed(self, channel, cycles, seed):
        beats = list(zip(cycles, even_words(random.Random(seed), len(cycles))))
        self.front_end.load_beats(channel, beats)
        return beats

    def run(self, cycle):
        self.front_end.advance(cycle)
        self.cycle = max(self.cycle, cycle + 1)

    def stores(self, channel):
        return self.front_end.channels[channel].stores


# ============================================================================
# Farrow cubic
# ============================================================================


class FarrowTest(unittest.TestCase):
    def test_table_is_the_lagrange_cubic(self):
        generator = random.Random(1)
        for _ in range(200):
            a, b, c, d = (generator.randint(-32768, 32767) for _ in range(4))
            mu = Fraction(generator.getrandbits(32), ONE)
            d3 = -a + 3 * b - 3 * c + d
            d2 = 3 * a - 6 * b + 3 * c
            d1 = -2 * a - 3 * b + 6 * c - d
            self.assertEqual(6 * (lagrange(a, b, c, d, mu) - b), mu * (d1 + mu * (d2 + mu * d3)))

    def test_zero_mu_gives_the_sample(self):
        generator = random.Random(2)
        for _ in range(2000):
            a, b, c, d = (generator.randint(-32768, 32767) for _ in range(4))
            for fraction in (0, 1, generator.randrange(1 << 14), (1 << 14) - 1):
                self.assertEqual(dfe.farrow_part(a, b, c, d, fraction), b)

    def test_sixth_is_exact(self):
        for mu in range(1 << 18):
            self.assertEqual(dfe.sixth(mu), math.floor(Fraction(4 * mu, 3)))
        self.assertEqual(dfe.sixth((1 << 18) - 1), 349_524)

    def test_matches_the_table(self):
        generator = random.Random(3)
        extremes = (-32768, 32767, -32767, 0, 1, -1)
        for number in range(3000):
            choose = (lambda: generator.choice(extremes)) if number % 2 else (lambda: generator.randint(-32768, 32767))
            points = [choose() for _ in range(4)]
            fraction = generator.getrandbits(32)
            self.assertEqual(dfe.farrow_part(*points, fraction), table_part(*points, fraction), (points, fraction))

    def test_error_bound(self):
        """Below 1.65 LSB of the exact cubic at the exact time, random and full-scale parts."""
        generator = random.Random(4)
        full_scale = (-32768, 32767, -32767, 32766, 0)
        fractions = [0, 1, (1 << 14) - 1, 1 << 31, ONE - 1, ONE - (1 << 14)]
        worst = Fraction(0)
        checked = 0
        for number in range(6000):
            if number % 3 == 0:
                points = [generator.choice(full_scale) for _ in range(4)]
            else:
                points = [generator.randint(-32768, 32767) for _ in range(4)]
            fraction = fractions[number % len(fractions)] if number % 5 == 0 else generator.getrandbits(32)
            exact = lagrange(*points, Fraction(fraction, ONE))
            if abs(exact) >= Fraction(65535, 2):
                continue
            checked += 1
            worst = max(worst, abs(dfe.farrow_part(*points, fraction) - exact))
        self.assertGreater(checked, 3000)
        self.assertLess(worst, Fraction(165, 100))
        self.assertGreater(worst, Fraction(1, 2))


# ============================================================================
# Resampler timing
# ============================================================================


class ResamplerTimingTest(unittest.TestCase):
    def check_outputs(self, bench, channel, expected):
        stores = bench.stores(channel)
        self.assertEqual(len(stores), len(expected))
        for store, output in zip(stores, expected):
            self.assertEqual(store[0], output["ready"], output)
            self.assertEqual(store[1], output["index"], output)
            self.assertEqual(store[4], output["value"], output)
        record = bench.front_end.channels[channel].records[-1]
        self.assertEqual([item[2] for item in record["resampled"]], [int(output["tau"] * ONE) for output in expected])

    def test_half_ratio_starts_and_ready_cycles(self):
        bench = Bench()
        bench.setup(0, step=0)
        release = bench.release(0)
        beats = bench.feed(0, [release + 10 + 6 * n for n in range(20)], 5)
        bench.run(release + 200)
        expected, _ = resampled(beats, writes=[(0, 0)])
        self.check_outputs(bench, 0, expected)

        # Two outputs per filter output, ready 8 and 11 cycles after it
        self.assertEqual(expected[0]["ready"], beats[2][0] + READY + 8)
        pairs = [(first["ready"], second["ready"]) for first, second in zip(expected, expected[1:]) if first["filter"] == second["filter"]]
        self.assertTrue(pairs)
        self.assertTrue(all(second - first == 3 for first, second in pairs))

    def test_counter_counts_by_start(self):
        bench = Bench()
        bench.setup(0, step=0, count=1000)
        release = bench.release(0)
        beats = bench.feed(0, [release + 10 + 6 * n for n in range(10)], 6)
        expected, _ = resampled(beats, writes=[(0, 0)], count=1000)
        for cycle in range(release + 1, release + 140):
            started = sum(1 for output in expected if output["start"] <= cycle - 1)
            self.assertEqual(bench.read(0, dfe.DFE_COUNT_LO, cycle), 1000 + started, cycle)

    def test_step_write_timing(self):
        """A write in m applies to the outputs of filter outputs ready in m+2 or later."""
        for lead in (1, 2, 3):
            bench = Bench()
            bench.setup(0)
            release = bench.release(0)
            beats = bench.feed(0, [release + 10 + 6 * n for n in range(16)], 7)
            ready = beats[8][0] + READY
            made = bench.write(0, dfe.DFE_RS_STEP, 0x2000_0000, ready - lead)
            bench.run(release + 200)
            expected, _ = resampled(beats, writes=[(made, 0x2000_0000)])
            self.check_outputs(bench, 0, expected)
            ratios = [item[3] for item in bench.front_end.channels[0].records[-1]["resampled"]]
            first_new = next(number for number, ratio in enumerate(ratios) if ratio != ONE)
            completed_by = expected[first_new]["filter"]
            self.assertEqual(completed_by, 8 if lead >= 2 else 9, lead)

    def test_time_registers(self):
        bench = Bench()
        bench.setup(0, tau0=0x1234_5678, step=0x1111_1111)
        self.assertEqual(bench.read(0, dfe.DFE_RS_TIME_FRAC), 0)
        self.assertEqual(bench.read(0, dfe.DFE_RS_TIME_INT), 0)
        self.assertEqual(bench.read(0, dfe.DFE_RS_TIME_FRAC), 0x1234_5678)
        release = bench.release(0)
        beats = bench.feed(0, [release + 10 + 6 * n for n in range(40)], 8)
        expected, times = resampled(beats, tau0=0x1234_5678, writes=[(0, 0x1111_1111)])
        for cycle in range(release + 1, release + 300, 2):
            tau = Fraction(0x1234_5678, ONE)
            for ready, after in times:
                if ready <= cycle:
                    tau = after
            integer = math.floor(tau)
            self.assertEqual(bench.read(0, dfe.DFE_RS_TIME_INT, cycle), integer & 0xFFFF_FFFF, cycle)
            self.assertEqual(bench.read(0, dfe.DFE_RS_TIME_FRAC, cycle + 1), int((tau - integer) * ONE), cycle)

        # The fraction is the one captured by the last integer read
        bench.run(release + 400)
        captured = bench.read(0, dfe.DFE_RS_TIME_FRAC)
        self.assertEqual(bench.read(0, dfe.DFE_RS_TIME_FRAC), captured)
        bench.write(0, dfe.DFE_CTRL, dfe.CTRL_RESET)
        self.assertEqual(bench.read(0, dfe.DFE_RS_TIME_INT), 0)
        self.assertEqual(bench.read(0, dfe.DFE_RS_TIME_FRAC), 0x1234_5678)

    def test_time_with_resampler_off(self):
        bench = Bench()
        bench.setup(0, resampler=False, tau0=0x4000_0000)
        release = bench.release(0)
        bench.feed(0, [release + 10 + 6 * n for n in range(10)], 9)
        bench.run(release + 100)
        self.assertEqual(bench.read(0, dfe.DFE_RS_TIME_INT), 0)
        self.assertEqual(bench.read(0, dfe.DFE_RS_TIME_FRAC), 0x4000_0000)
        self.assertEqual(len(bench.stores(0)), 10)

    def test_long_run_times_with_step_changes(self):
        """Exact times over thousands of outputs against a rational accumulation."""
        generator = random.Random(10)
        bench = Bench()
        bench.setup(0, log_length=12, decimation=2, tau0=0x9E37_79B9, step=0x6000_0000)
        release = bench.release(0, decimation=2)
        beats = bench.feed(0, [release + 10 + 6 * n for n in range(6000)], 11)
        writes = [(0, 0x6000_0000)]
        cycle = release + 200
        while cycle < beats[-1][0]:
            value = generator.choice((0, TOP_STEP, UNITY, generator.getrandbits(32)))
            writes.append((bench.write(0, dfe.DFE_RS_STEP, value, cycle), value))
            cycle += generator.randint(1, 400)
        bench.run(beats[-1][0] + 100)
        expected, _ = resampled(beats, decimation=2, tau0=0x9E37_79B9, writes=writes)
        self.assertGreater(len(expected), 2000)
        self.check_outputs(bench, 0, expected)

    def test_reset_restarts_the_resampler(self):
        bench = Bench()
        bench.setup(0, tau0=0x8000_0000, step=0x4000_0000, count=50)
        release = bench.release(0)
        first = bench.feed(0, [release + 10 + 6 * n for n in range(12)], 12)
        bench.run(release + 160)
        stop = bench.write(0, dfe.DFE_CTRL, dfe.CTRL_RESET)
        count = bench.read(0, dfe.DFE_COUNT_LO)
        stored = len(bench.stores(0))
        again = bench.release(0, cycle=stop + 20)
        second = [(again + 10 + 6 * n, word) for n, (_, word) in enumerate(bench.feed(0, [again + 10 + 6 * n for n in range(12)], 13))]
        bench.front_end.load_beats(0, first + second)
        bench.run(again + 200)
        expected_first, _ = resampled(first, tau0=0x8000_0000, writes=[(0, 0x4000_0000)], count=50)
        expected_second, _ = resampled(second, tau0=0x8000_0000, writes=[(0, 0x4000_0000)], count=count)
        self.assertEqual(count, 50 + len(expected_first))
        self.assertEqual([store[1] for store in bench.stores(0)[:stored]], [output["index"] for output in expected_first[:stored]])
        later = bench.stores(0)[stored:]
        self.assertEqual([(store[0], store[1], store[4]) for store in later],
                         [(output["ready"], output["index"], output["value"]) for output in expected_second])

    def test_counter_wrap(self):
        bench = Bench()
        top = dfe.INDEX_MASK - 4
        bench.setup(0, banks=(2, 5), log_length=6, base=64, step=0, count=top)
        release = bench.release(0)
        bench.feed(0, [release + 10 + 6 * n for n in range(8)], 14)
        bench.run(release + 150)
        stores = bench.stores(0)
        indices = [store[1] for store in stores]
        self.assertEqual(indices, [(top + k) & dfe.INDEX_MASK for k in range(len(stores))])
        self.assertIn(0, indices)
        for _, index, bank, offset, _ in stores:
            self.assertEqual(bank, 5 if (index // 64) % 2 else 2)
            self.assertEqual(offset, 64 + index % 64)
        self.assertEqual(bench.read(0, dfe.DFE_COUNT_HI), 0)
        self.assertEqual(bench.read(0, dfe.DFE_COUNT_LO), len(stores) - 5)

    def test_lost_beat_index(self):
        """A beat lost to the full input FIFO records the first output not started in its cycle."""
        bench = Bench()
        bench.setup(0, step=0x4000_0000)
        release = bench.release(0)
        cycles = [release + 10 + 6 * n for n in range(10)]
        burst = cycles[-1] + 6
        cycles += [burst + n for n in range(7)]
        bench.feed(0, cycles, 15)
        bench.run(burst + 200)
        channel = bench.front_end.channels[0]
        self.assertEqual(len(channel.lost_inputs), 2)
        starts = [store[0] - 8 for store in channel.stores]
        for cycle, _, index in channel.lost_inputs:
            self.assertEqual(index, sum(1 for start in starts if start <= cycle))
        self.assertEqual(channel.lost, channel.lost_inputs[0][2])
        self.assertEqual([bit for _, bit in bench.raised], [dfe.IRQ_FE_OVR[0]] * 2)


# ============================================================================
# Shared banks
# ============================================================================


class ArbitrationTest(unittest.TestCase):
    def lockstep(self, channels, banks_of, step):
        bench = Bench()
        for channel in range(channels):
            bench.setup(channel, banks=banks_of(channel), base=64 * channel, step=step)
        release = bench.group(dfe.DFE_GROUP_CTRL, (1 << channels) - 1 | dfe.GROUP_ENABLE | dfe.GROUP_WRITE_ENABLE | dfe.GROUP_WRITE_RESET)
        for channel in range(channels):
            bench.feed(channel, [release + 10 + 6 * n for n in range(12)], 20 + channel)
        bench.run(release + 250)
        return bench

    def test_two_channels_meet(self):
        bench = self.lockstep(2, lambda channel: (0, 1), 0)
        first, second = bench.stores(0), bench.stores(1)
        self.assertEqual(len(first), len(second))
        self.assertEqual([store[1] for store in first], [store[1] for store in second])
        self.assertEqual({b[0] - a[0] for a, b in zip(first, second)}, {1})

    def test_four_channels_meet(self):
        bench = self.lockstep(4, lambda channel: (0, 1), UNITY)
        stores = [bench.stores(channel) for channel in range(4)]
        waits = set()
        for row in zip(*stores):
            self.assertEqual(len({store[1] for store in row}), 1)
            waits.add(tuple(store[0] - row[0][0] for store in row))
        self.assertEqual(waits, {(0, 1, 2, 3)})

        # Every write enters its own cycle, so no bank takes two at once
        cycles = [store[0] for row in stores for store in row]
        self.assertEqual(len(cycles), len(set(cycles)))

    def test_separate_banks_never_wait(self):
        bench = self.lockstep(4, lambda channel: (channel, channel + 4), 0)
        for row in zip(*[bench.stores(channel) for channel in range(4)]):
            self.assertEqual(len({store[0] for store in row}), 1)

    def test_waits_follow_ownership(self):
        """Outputs held by a bank that FE does not own enter once it does, the lowest channel's all first."""
        bench = Bench(owned=())
        for channel in range(3):
            bench.setup(channel, banks=(3, 3), base=64 * channel, resampler=False)
        release = bench.group(dfe.DFE_GROUP_CTRL, 0x7 | dfe.GROUP_ENABLE | dfe.GROUP_WRITE_ENABLE | dfe.GROUP_WRITE_RESET)
        for channel in range(3):
            bench.feed(channel, [release + 10 + 6 * n for n in range(3)], 30 + channel)
        handed = release + 60
        bench.ownership.set_owner(3, handed, xbar.FE)
        bench.run(release + 120)
        order = sorted((store[0], channel, store[1]) for channel in range(3) for store in bench.stores(channel))
        self.assertEqual([cycle for cycle, _, _ in order], list(range(handed, handed + 9)))
        self.assertEqual([(channel, index) for _, channel, index in order],
                         [(channel, index) for channel in range(3) for index in range(3)])

    def test_reset_frees_the_bank(self):
        """A channel reset drops its waiting outputs, so the higher channel stops waiting."""
        bench = Bench(owned=())
        for channel in range(2):
            bench.setup(channel, banks=(3, 3), base=64 * channel, resampler=False)
        release = bench.group(dfe.DFE_GROUP_CTRL, 0x3 | dfe.GROUP_ENABLE | dfe.GROUP_WRITE_ENABLE | dfe.GROUP_WRITE_RESET)
        for channel in range(2):
            bench.feed(channel, [release + 10 + 6 * n for n in range(4)], 40 + channel)
        handed = release + 80
        bench.ownership.set_owner(3, handed, xbar.FE)
        bench.write(0, dfe.DFE_CTRL, dfe.CTRL_RESET, handed - 1)
        bench.run(release + 150)

        # Channel 0's head still enters in the first cycle of its reset
        self.assertEqual([store[0] for store in bench.stores(0)], [handed])
        self.assertEqual([store[0] for store in bench.stores(1)], [handed + 1, handed + 2, handed + 3, handed + 4])


# ============================================================================
# Indices and running state
# ============================================================================


class IndexTest(unittest.TestCase):
    def test_guard_and_next_index_while_outputs_wait(self):
        bench = Bench(owned=())
        bench.setup(0, banks=(3, 3), resampler=False, count=100)
        release = bench.release(0)
        beats = bench.feed(0, [release + 10 + 6 * n for n in range(6)], 50)
        handed = beats[-1][0] + 30
        bench.ownership.set_owner(3, handed, xbar.FE)
        bench.run(handed + 20)
        front_end = bench.front_end
        ready = [cycle + READY for cycle, _ in beats]
        for cycle in range(release + 1, handed + 10):
            arrived = sum(1 for when in ready if when <= cycle)
            stored = [store for store in bench.stores(0) if store[0] == cycle]
            settled = sum(1 for store in bench.stores(0) if store[0] < cycle)

            # A stored output takes both indices unless later outputs wait behind it
            if stored and stored[0][1] == 100 + arrived - 1:
                self.assertEqual(front_end.guard_index(0, cycle), stored[0][1], cycle)
            else:
                self.assertEqual(front_end.guard_index(0, cycle), 100 + arrived, cycle)
            if stored:
                self.assertEqual(front_end.next_index(0, cycle), stored[0][1])
            else:
                self.assertEqual(front_end.next_index(0, cycle), 100 + settled, cycle)
            self.assertFalse(evt.before(front_end.guard_index(0, cycle), front_end.next_index(0, cycle)))
        self.assertEqual(front_end.guard_index(0, handed - 1) - front_end.next_index(0, handed - 1), 6)
        self.assertEqual([front_end.guard_index(0, cycle) for cycle in range(handed, handed + 6)], [106] * 5 + [105])

    def test_indices_of_a_store_without_wait(self):
        bench = Bench()
        bench.setup(0, resampler=False, count=100)
        release = bench.release(0)
        beats = bench.feed(0, [release + 10 + 6 * n for n in range(4)], 54)
        bench.run(beats[-1][0] + 30)
        for cycle, index, *_ in bench.stores(0):
            self.assertEqual(cycle, beats[index - 100][0] + READY)
            self.assertEqual(bench.front_end.guard_index(0, cycle), index)
            self.assertEqual(bench.front_end.next_index(0, cycle), index)
            self.assertEqual(bench.front_end.guard_index(0, cycle + 1), index + 1)

    def test_guard_index_counts_resampler_starts(self):
        bench = Bench(owned=())
        bench.setup(0, banks=(3, 3), step=0, count=7)
        release = bench.release(0)
        beats = bench.feed(0, [release + 10 + 6 * n for n in range(6)], 51)
        bench.run(beats[-1][0] + 60)
        expected, _ = resampled(beats, writes=[(0, 0)], count=7)
        for cycle in range(release + 1, beats[-1][0] + 60):
            arrived = sum(1 for output in expected if output["ready"] <= cycle)
            self.assertEqual(bench.front_end.guard_index(0, cycle), 7 + arrived, cycle)
            self.assertEqual(bench.front_end.next_index(0, cycle), 7)

    def test_guard_index_holds_the_interrupt(self):
        """A trigger more than EVT_GUARD ahead of the next index but not of the guard index holds the interrupt."""
        bench = Bench(owned=())
        events = evt.Events()
        events.front_end = bench.front_end
        bench.setup(0, banks=(3, 3), resampler=False)
        release = bench.release(0)
        beats = bench.feed(0, [release + 10 + 6 * n for n in range(5)], 52)
        last_ready = beats[-1][0] + READY
        guard = 2
        target = 5 + guard - 1
        cycle = last_ready + 2
        self.assertTrue(events.write(EVT_BASE + evt.EVT_GUARD, guard, cycle))
        self.assertTrue(events.write(EVT_BASE + evt.EVT_TRIG_BASE + evt.TRIG_INDEX_LO, target, cycle + 1))
        self.assertTrue(events.write(EVT_BASE + evt.EVT_TRIG_BASE + evt.TRIG_CFG, 1, cycle + 2))
        check = cycle + 10
        bench.run(check)
        self.assertEqual(bench.front_end.next_index(0, check - 3), 0)
        self.assertEqual(bench.front_end.guard_index(0, check - 3), 5)
        self.assertFalse(events.allowed(check))

    def test_disabled_channel_at_top_ratio(self):
        """A filter output that completes no output does not keep a disabled channel running."""
        skipped = None
        for stop in range(3, 12):
            beats = [(100 + 40 * n, 0) for n in range(stop + 1)]
            expected, _ = resampled(beats, writes=[(0, TOP_STEP)])
            if not any(output["filter"] == stop for output in expected):
                skipped = stop
                break
        self.assertIsNotNone(skipped)

        for last, completes in ((skipped, False), (skipped - 1, True)):
            bench = Bench()
            bench.setup(0, step=TOP_STEP)
            release = bench.release(0)
            beats = bench.feed(0, [release + 10 + 40 * n for n in range(last + 1)], 53)
            bench.write(0, dfe.DFE_CTRL, 0, beats[-1][0])
            bench.run(beats[-1][0] + 60)
            taken = beats[-1][0] + 1
            running = [cycle for cycle in range(beats[-1][0] + 1, beats[-1][0] + 60) if bench.front_end.running(0, cycle)]
            if completes:
                store = bench.stores(0)[-1][0]
                self.assertEqual(store, taken + 11 + 8)
                self.assertEqual(running, list(range(beats[-1][0] + 1, store + 1)))
            else:
                self.assertEqual(running, [taken])


# ============================================================================
# Registers
# ============================================================================


class RegisterTest(unittest.TestCase):
    def test_group_control(self):
        bench = Bench()
        for channel in range(4):
            bench.setup(channel, decimation=2)
        self.assertEqual(bench.front_end.read(DFE_BASE + dfe.DFE_GROUP_CTRL, bench.take(None)), (True, 0))
        release = bench.group(dfe.DFE_GROUP_CTRL, 0x5 | dfe.GROUP_ENABLE | dfe.GROUP_WRITE_ENABLE | dfe.GROUP_WRITE_RESET)
        controls = [bench.read(channel, dfe.DFE_CTRL) for channel in range(4)]
        self.assertEqual(controls, [dfe.CTRL_ENABLE | 4, dfe.CTRL_RESET | 4, dfe.CTRL_ENABLE | 4, dfe.CTRL_RESET | 4])
        self.assertEqual([channel.records[-1]["start"] for channel in bench.front_end.channels if channel.records], [release + 1] * 2)

        # ENABLE alone leaves RESET, and the reverse
        bench.group(dfe.DFE_GROUP_CTRL, 0xF | dfe.GROUP_WRITE_ENABLE)
        self.assertEqual([bench.read(channel, dfe.DFE_CTRL) for channel in range(4)], [4, dfe.CTRL_RESET | 4, 4, dfe.CTRL_RESET | 4])
        bench.group(dfe.DFE_GROUP_CTRL, 0x2 | dfe.GROUP_ENABLE | dfe.GROUP_RESET | dfe.GROUP_WRITE_RESET)
        self.assertEqual(bench.read(1, dfe.DFE_CTRL), dfe.CTRL_RESET | 4)
        bench.group(dfe.DFE_GROUP_CTRL, 0x0 | dfe.GROUP_ENABLE | dfe.GROUP_WRITE_ENABLE | dfe.GROUP_WRITE_RESET)
        self.assertEqual(bench.read(3, dfe.DFE_CTRL), dfe.CTRL_RESET | 4)

    def test_group_step(self):
        bench = Bench()
        bench.group(dfe.DFE_GROUP_MASK, 0xFFFF_FFF6)
        self.assertEqual(bench.front_end.read(DFE_BASE + dfe.DFE_GROUP_MASK, bench.take(None)), (True, 0x6))
        made = bench.group(dfe.DFE_GROUP_STEP, 0x1234_5678)
        self.assertEqual(bench.front_end.read(DFE_BASE + dfe.DFE_GROUP_STEP, bench.take(None)), (True, 0))
        self.assertEqual([channel.step_register.at(made) for channel in bench.front_end.channels], [UNITY] * 4)
        self.assertEqual([channel.step_register.at(made + 1) for channel in bench.front_end.channels],
                         [UNITY, 0x1234_5678, 0x1234_5678, UNITY])
        self.assertEqual(bench.read(2, dfe.DFE_RS_STEP), 0x1234_5678)
        self.assertEqual(bench.front_end.read(DFE_BASE + 0x40C, bench.take(None)), (False, 0))
        self.assertFalse(bench.front_end.write(DFE_BASE + 0x500, 0, bench.take(None)))

    def test_group_step_in_lockstep(self):
        """One group write changes the ratio of channels in lockstep at the same index."""
        bench = Bench()
        for channel in range(3):
            bench.setup(channel, banks=(channel, channel + 4))
        bench.group(dfe.DFE_GROUP_MASK, 0x7)
        release = bench.group(dfe.DFE_GROUP_CTRL, 0x7 | dfe.GROUP_ENABLE | dfe.GROUP_WRITE_ENABLE | dfe.GROUP_WRITE_RESET)
        for channel in range(3):
            bench.feed(channel, [release + 10 + 6 * n for n in range(40)], 60 + channel)
        bench.group(dfe.DFE_GROUP_STEP, 0x3000_0000, release + 100)
        bench.run(release + 400)
        ratios = [[item[3] for item in channel.records[-1]["resampled"]] for channel in bench.front_end.channels[:3]]
        self.assertEqual(ratios[0], ratios[1])
        self.assertEqual(ratios[0], ratios[2])
        self.assertIn(ONE, ratios[0])
        self.assertIn((1 << 31) + 0x3000_0000, ratios[0])

    def test_resampler_registers_out_of_reset(self):
        bench = Bench()
        bench.setup(0)
        bench.release(0)
        bench.write(0, dfe.DFE_RS_CTRL, 1)
        with self.assertRaises(dfe.FrontEndError):
            bench.write(0, dfe.DFE_RS_TAU0, 5)

    def test_overrun_bits_of_every_channel(self):
        bench = Bench(owned=())
        for channel in range(4):
            bench.setup(channel, banks=(7, 7), base=64 * channel, resampler=False)
        release = bench.group(dfe.DFE_GROUP_CTRL, 0xF | dfe.GROUP_ENABLE | dfe.GROUP_WRITE_ENABLE | dfe.GROUP_WRITE_RESET)
        for channel in range(4):
            bench.feed(channel, [release + 10 + 6 * n for n in range(9)], 70 + channel)
        bench.run(release + 150)
        bits = sorted({bit for _, bit in bench.raised})
        self.assertEqual(bits, [4, 5, 12, 13])
        self.assertEqual([bench.read(channel, dfe.DFE_LOST_LO) for channel in range(4)], [8] * 4)

    def test_trigger_channel_field(self):
        events = evt.Events()
        self.assertTrue(events.write(EVT_BASE + evt.EVT_TRIG_BASE + 16 * 5 + evt.TRIG_CFG, 0x30, 20))
        self.assertEqual(events.triggers[5].channel, 3)
        self.assertEqual(events.read(EVT_BASE + evt.EVT_TRIG_BASE + 16 * 5 + evt.TRIG_CFG, 22), (True, 0x30))
        self.assertTrue(events.write(EVT_BASE + evt.EVT_IRQ_EN_HOST, 0xFFFF_FFFF, 23))
        self.assertEqual(events.read(EVT_BASE + evt.EVT_IRQ_EN_HOST, 25), (True, 0x3FFF))


if __name__ == "__main__":
    unittest.main()
