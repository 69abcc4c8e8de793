# ============================================================================
# dfe.py  Front-end channels, filter, resampler, buffer writer and DFE page
# ============================================================================

import bisect
import math
import random

from . import xbar
from .iss import MASK32, PAGE_BYTES, REG_BASE, RegisterDevice

# ============================================================================
# Constants
# ============================================================================

DFE_PAGE = 7
CHANNELS = 4
CHANNEL_BYTES = 256
INDEX_MASK = (1 << 48) - 1

DFE_CTRL = 0x00
DFE_TAPS = 0x04
DFE_BUF = 0x08
DFE_BUF_BASE = 0x0C
DFE_COUNT_LO = 0x10
DFE_COUNT_HI = 0x14
DFE_STATUS = 0x18
DFE_LOST_LO = 0x1C
DFE_LOST_HI = 0x20
DFE_COEF = 0x40
COEFFICIENTS = 32
DFE_RS_CTRL = 0xE0
DFE_RS_STEP = 0xE4
DFE_RS_TAU0 = 0xE8
DFE_RS_TIME_INT = 0xEC
DFE_RS_TIME_FRAC = 0xF0

# Group registers, as offsets in the page
DFE_GROUP_CTRL = 0x400
DFE_GROUP_MASK = 0x404
DFE_GROUP_STEP = 0x408

CTRL_ENABLE = 1
CTRL_RESET = 2
GROUP_CHANNELS = 0xF
GROUP_ENABLE = 1 << 8
GROUP_RESET = 1 << 9
GROUP_WRITE_ENABLE = 1 << 12
GROUP_WRITE_RESET = 1 << 13
MASKS = {
    DFE_CTRL:     0xF,
    DFE_TAPS:     0x7F,
    DFE_BUF:      0xF77,
    DFE_BUF_BASE: 0xFFF,
    DFE_COUNT_LO: MASK32,
    DFE_COUNT_HI: 0xFFFF,
    DFE_RS_CTRL:  0x1,
    DFE_RS_TAU0:  MASK32,
}
STEP_RESET = 0x8000_0000

INPUT_DEPTH = 4
OUTPUT_DEPTH = 8
BUSY_COMPLETING = 6
READY_DELAY = 11
SECOND_START = 3
RESAMPLER_DELAY = 8

FRACTION_BITS = 32
MU_BITS = 18
SCALE_BITS = 21
HALF_RATIO = 1 << 31

IRQ_FE_OVR = (4, 5, 12, 13)


class FrontEndError(Exception):
    """A stimulus or program whose outcome the specification leaves open."""


def split(word):
    in_phase = (word >> 16) & 0xFFFF
    quadrature = word & 0xFFFF
    return (in_phase - 0x10000 if in_phase & 0x8000 else in_phase,
            quadrature - 0x10000 if quadrature & 0x8000 else quadrature)


def join(in_phase, quadrature):
    return ((in_phase & 0xFFFF) << 16) | (quadrature & 0xFFFF)


def round_shift(value, shift):
    """value / 2^shift with round half to even."""
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def sat16(value):
    return max(-32768, min(32767, value))


def taps_of(coefficients, taps):
    """Full impulse response h(0..T-1) of the symmetric filter."""
    half = (taps + 1) // 2
    head = [coefficients[t] for t in range(half)]
    return [head[t] if t < half else head[taps - 1 - t] for t in range(taps)]


def fir_output(history, impulse, position):
    """y for the output completed by input position; history holds x(0..position)."""
    sum_i = 0
    sum_q = 0
    for t, weight in enumerate(impulse):
        j = position - t
        if j < 0:
            break
        in_phase, quadrature = history[j]
        sum_i += weight * in_phase
        sum_q += weight * quadrature
    return join(sat16(round_shift(sum_i, 15)), sat16(round_shift(sum_q, 15)))


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


# ============================================================================
# Farrow cubic
# ============================================================================


def sixth(mu):
    """floor(4 mu / 3), which stands for mu / 6 in units of 2^-21."""
    return (4 * mu) // 3


def farrow_part(a, b, c, d, fraction):
    """One part of the cubic through a, b, c, d at -1, 0, 1, 2, at fraction / 2^32."""
    d3 = -a + 3 * b - 3 * c + d
    d2 = 3 * a - 6 * b + 3 * c
    d1 = -2 * a - 3 * b + 6 * c - d
    mu = fraction >> (FRACTION_BITS - MU_BITS)
    s2 = d2 + ((d3 * mu) >> MU_BITS)
    s1 = d1 + ((s2 * mu) >> MU_BITS)
    return sat16(b + round_shift(s1 * sixth(mu), SCALE_BITS))


def farrow(filtered, position, fraction):
    """Resampler output from filter outputs y(position-1) to y(position+2), with y(-1) = 0."""
    points = [split(filtered[j]) if j >= 0 else (0, 0) for j in range(position - 1, position + 3)]
    return join(*(farrow_part(*(point[part] for point in points), fraction) for part in (0, 1)))


class Timeline:
    """Value of a signal over cycles, set in increasing cycle order."""

    def __init__(self, initial):
        self.cycles = [-(1 << 62)]
        self.values = [initial]

    def set(self, cycle, value):
        if value == self.values[-1]:
            return
        while len(self.cycles) > 1 and self.cycles[-1] >= cycle:
            self.cycles.pop()
            self.values.pop()
        self.cycles.append(cycle)
        self.values.append(value)

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]


# ============================================================================
# Antenna beat schedule
# ============================================================================


def sample_word(generator, kind):
    if kind == "small":
        return join(generator.randint(-2048, 2047), generator.randint(-2048, 2047))
    if kind == "extreme":
        return join(generator.choice((-32768, 32767, 30000, -30000)), generator.choice((-32768, 32767, 30000, -30000)))
    if kind == "tone":
        return join(generator.randint(-12000, 12000), generator.randint(-12000, 12000))
    return generator.getrandbits(32)


def tone_word(spec, kind, number):
    """Sample number of a tone. A complex tone has Q a quarter period behind I."""
    amplitude = float(spec.get("amplitude", 16384))
    angle = 2.0 * math.pi * (float(spec["frequency"]) * number + float(spec.get("phase", 0.0)))
    in_phase = sat16(round(amplitude * math.cos(angle)))
    quadrature = 0 if kind == "tone_real" else sat16(round(amplitude * math.sin(angle)))
    return join(in_phase, quadrature)


def beat_schedule(spec):
    """Offered beats of one antenna as (cycle, word), from a setup entry.

    Beats come every period cycles from first. A gap skips beats, and a
    burst offers beats on consecutive cycles.
    """
    generator = random.Random(int(spec.get("seed", 1)))
    period = int(spec.get("period", 6))
    cycle = int(spec.get("first", 200))
    count = int(spec["count"])
    kinds = spec.get("kinds", [[0, spec.get("kind", "random")]])
    gaps = {int(index): int(length) for index, length in spec.get("gaps", [])}
    bursts = {int(index): int(length) for index, length in spec.get("bursts", [])}

    def word(kind, number):
        if kind == "tone_real" or (kind == "tone" and "frequency" in spec):
            return tone_word(spec, kind, number)
        return sample_word(generator, kind)

    beats = []
    index = 0
    while index < count:
        kind = kinds[0][1]
        for start, name in kinds:
            if index >= start:
                kind = name
        if index in gaps:
            cycle += period * gaps[index]
        if index in bursts:
            for _ in range(bursts[index]):
                beats.append((cycle, word(kind, index)))
                cycle += 1
                index += 1
            cycle += period - 1
            continue
        beats.append((cycle, word(kind, index)))
        cycle += period
        index += 1
    return beats


def write_schedule(path, beats):
    with open(path, "w", encoding="ascii") as handle:
        for cycle, word in beats:
            handle.write(f"{cycle} {word:08x}\n")


# ============================================================================
# One channel
# ============================================================================


class Channel:
    def __init__(self, number, front_end):
        self.number = number
        self.front_end = front_end
        self.dropped_now = None
        self.queued_behind = False
        self.losses = []
        self.registers = {DFE_CTRL: CTRL_RESET, DFE_TAPS: 1, DFE_BUF: 0, DFE_BUF_BASE: 0, DFE_RS_CTRL: 0, DFE_RS_TAU0: 0}
        self.coefficients = [0] * COEFFICIENTS
        self.step_register = Timeline(STEP_RESET)
        self.captured_fraction = 0
        self.count = 0
        self.overrun = False
        self.lost = 0
        self.beats = {}
        self.cycle = -1
        self.resampling = False
        self.tau0 = 0
        self.clear_state()

        # Records for the checks
        self.accepted = []
        self.refused = []
        self.lost_inputs = []
        self.lost_outputs = []
        self.stores = []
        self.reset_windows = []
        self.reset_since = 0
        self.outputs = []
        self.runs = []
        self.records = []

    def clear_state(self):
        self.final_candidate = None
        self.inputs = []
        self.history = []
        self.busy_until = 0
        self.pipeline = []
        self.waiting = []
        self.completed = 0
        self.started = 0
        self.arrived = 0
        self.settled = 0
        self.settled_ahead = set()
        self.dropped_now = None
        self.start_count = self.count

        # Resampler
        self.filter_pipeline = []
        self.filtered = []
        self.pending_starts = []
        self.tau = self.tau0

    # ------------------------------------------------------------------------
    # Configuration
    # ------------------------------------------------------------------------

    @property
    def enabled(self):
        return bool(self.registers[DFE_CTRL] & CTRL_ENABLE)

    @property
    def in_reset(self):
        return bool(self.registers[DFE_CTRL] & CTRL_RESET)

    @property
    def ready(self):
        return self.enabled and not self.in_reset

    @property
    def decimation(self):
        return 1 << ((self.registers[DFE_CTRL] >> 2) & 3)

    @property
    def taps(self):
        return self.registers[DFE_TAPS] & 0x7F

    def address(self, index):
        word = self.registers[DFE_BUF]
        banks = (word & 7, (word >> 4) & 7)
        length = 1 << ((word >> 8) & 0xF)
        base = self.registers[DFE_BUF_BASE] & 0xFFF
        return banks[(index // length) & 1], (base + index % length) & xbar.OFFSET_MASK

    def check_configuration(self):
        word = self.registers[DFE_BUF]
        log_length = (word >> 8) & 0xF
        if not 6 <= log_length <= 12:
            raise FrontEndError(f"channel {self.number}: segment length 2^{log_length}")
        base = self.registers[DFE_BUF_BASE] & 0xFFF
        if base % (1 << log_length) or base + (1 << log_length) > xbar.BANK_WORDS:
            raise FrontEndError(f"channel {self.number}: segment base {base:#x}")
        limit = 32 if self.decimation == 1 else 64
        if not 1 <= self.taps <= limit:
            raise FrontEndError(f"channel {self.number}: {self.taps} taps at decimation {self.decimation}")

    def time(self):
        """Time of the next output that no filter output has completed, as (integer, fraction)."""
        if self.in_reset or not self.resampling:
            return 0, self.registers[DFE_RS_TAU0]
        return (self.tau >> FRACTION_BITS) & MASK32, self.tau & MASK32

    # ------------------------------------------------------------------------
    # Indices
    # ------------------------------------------------------------------------

    def next_index(self):
        """Index of the first output in index order that is neither stored nor dropped.

        Outputs are dropped newest first, so while older ones wait in the
        output FIFO this is the FIFO's head. In reset the FIFOs are empty and
        the next output is the one that DFE_COUNT names.
        """
        if self.in_reset:
            return self.count
        return (self.start_count + self.settled) & INDEX_MASK

    def guard_index(self):
        """Index of the oldest output being computed, or of the next to start, with waiting outputs passed."""
        if self.in_reset:
            return self.count
        return (self.start_count + self.arrived) & INDEX_MASK

    def counter(self):
        """DFE_COUNT: the next output that has not started."""
        if self.in_reset:
            return self.count
        return (self.start_count + self.started) & INDEX_MASK

    def filter_held(self, number):
        """Whether filter output number, not yet ready, completes an output.

        It does when the next output's time falls in filter output number - 2.
        An earlier output that has still to be completed can move that time,
        so the answer is no until then. That earlier output holds the channel
        meanwhile.
        """
        return (self.tau >> FRACTION_BITS) == number - 2

    def holding(self, cycle, inputs_before):
        """A sample held in cycle that is neither stored nor lost."""
        if inputs_before or self.waiting or self.dropped_now is not None:
            return True
        if any(entry[3] <= cycle for entry in self.pipeline):
            return True
        return any(taken < cycle and self.filter_held(number) for taken, _, number, _ in self.filter_pipeline)

    # ------------------------------------------------------------------------
    # Cycles
    # ------------------------------------------------------------------------

    def record_overrun(self, index, cycle):
        self.losses.append(index & INDEX_MASK)
        self.front_end.raise_event(IRQ_FE_OVR[self.number], cycle)

    def close_cycle(self):
        """An output and an input lost in one cycle record the output, the lower index."""
        if self.losses and not self.overrun:
            self.lost = min(self.losses)
        if self.losses:
            self.overrun = True
        self.losses = []

    def enter_reset(self, cycle):
        """Keep the output that may still enter its bank in cycle + 1, the first of the reset.

        Its step was presented before the reset took effect, so it is stored
        when FE owns the bank then and no lower channel takes the bank.
        """
        head = None
        if self.waiting:
            head = self.waiting[0][:2]
        elif self.pipeline and self.pipeline[0][0] == cycle + 1 and len(self.waiting) < OUTPUT_DEPTH:
            head = self.pipeline[0][1:3]
        self.clear_state()
        if head is not None:
            self.final_candidate = (cycle + 1, head[0], head[1])

    def storable(self, index, cycle, taken):
        bank, offset = self.address(index)
        if bank in taken or self.front_end.ownership.owner(bank, cycle) != xbar.FE:
            return None
        return bank, offset

    def step(self, cycle, taken):
        """One cycle, with taken the banks that lower channels store into in it."""
        self.queued_behind = False
        if self.final_candidate is not None:
            when, index, output = self.final_candidate
            self.final_candidate = None
            place = self.storable(index, cycle, taken) if when == cycle else None
            if place is not None:
                return (cycle, index, place[0], place[1], output)

        # Input beat
        lost_beat = None
        word = self.beats.get(cycle)
        if word is not None:
            if not self.ready:
                self.refused.append((cycle, word))
            else:
                self.accepted.append((cycle, word))
                if len(self.inputs) >= INPUT_DEPTH:
                    lost_beat = word
                else:
                    self.inputs.append((cycle, word))
        position = len(self.history) + len(self.inputs)

        # Filter
        if self.inputs and self.busy_until <= cycle and self.inputs[0][0] < cycle:
            _, word = self.inputs.pop(0)
            place = len(self.history)
            self.history.append(split(word))
            if place % self.decimation == 0:
                output = fir_output(self.history, taps_of(self.coefficients, self.taps), place)
                number = place // self.decimation
                if self.resampling:
                    self.filter_pipeline.append((cycle, cycle + READY_DELAY, number, output))
                    self.records[-1]["filtered"].append((number, output))
                else:
                    index = (self.start_count + self.completed) & INDEX_MASK
                    self.completed += 1
                    self.started += 1
                    self.pipeline.append((cycle + READY_DELAY, index, output, cycle + 1))
                    self.outputs.append((index, output))
                    self.records[-1]["outputs"].append((number, index, output))
                self.busy_until = cycle + BUSY_COMPLETING
            else:
                self.busy_until = cycle + 1

        # Resampler
        if self.filter_pipeline and self.filter_pipeline[0][1] == cycle:
            self.resample(cycle)
        while self.pending_starts and self.pending_starts[0] <= cycle:
            self.pending_starts.pop(0)
            self.started += 1

        # Lost beat, indexed once the cycle's starts are known
        if lost_beat is not None:
            if self.resampling:
                index = self.start_count + self.started
            else:
                index = self.start_count + -(-position // self.decimation)
            self.lost_inputs.append((cycle, lost_beat, index & INDEX_MASK))
            self.record_overrun(index, cycle)

        # Output FIFO
        store = None
        while self.pipeline and self.pipeline[0][0] == cycle:
            _, index, output, _ = self.pipeline.pop(0)
            self.arrived += 1
            if len(self.waiting) >= OUTPUT_DEPTH:
                self.lost_outputs.append((cycle, index))
                self.record_overrun(index, cycle)
                self.dropped_now = index
            else:
                self.waiting.append((index, output, cycle))
        if self.waiting:
            index, output, _ = self.waiting[0]
            place = self.storable(index, cycle, taken)
            if place is not None:
                self.waiting.pop(0)
                self.queued_behind = bool(self.waiting)
                store = (cycle, index, place[0], place[1], output)
        return store

    def resample(self, cycle):
        """Outputs completed by the filter output ready in cycle, started in cycle and cycle + 3."""
        _, _, number, output = self.filter_pipeline.pop(0)
        self.filtered.append(output)
        ratio = HALF_RATIO + self.step_register.at(cycle - 1)
        start = cycle
        record = self.records[-1]
        while (self.tau >> FRACTION_BITS) == number - 2:
            position = self.tau >> FRACTION_BITS
            fraction = self.tau & MASK32
            value = farrow(self.filtered, position, fraction)
            index = (self.start_count + self.completed) & INDEX_MASK
            record["resampled"].append((self.completed, index, self.tau, ratio, value))
            self.completed += 1
            self.pipeline.append((start + RESAMPLER_DELAY, index, value, start))
            self.pending_starts.append(start)
            self.outputs.append((index, value))
            self.tau += ratio
            start += SECOND_START

    def settle(self, indices):
        for index in indices:
            self.settled_ahead.add((index - self.start_count) & INDEX_MASK)
        while self.settled in self.settled_ahead:
            self.settled_ahead.remove(self.settled)
            self.settled += 1


# ============================================================================
# Front end
# ============================================================================


class FrontEnd(RegisterDevice):
    def __init__(self, ownership, banks, raise_event=None, report=None, has_dfe=True):
        self.ownership = ownership
        self.banks = banks
        self.raise_event = raise_event or (lambda bit, cycle: None)
        self.report = report or (lambda channel, index, cycle: None)
        self.has_dfe = has_dfe
        self.channels = [Channel(number, self) for number in range(CHANNELS)]
        self.group_mask = 0
        self.cycle = -1
        self.before = None
        self.settling = False
        self.next_history = [Timeline(0) for _ in range(CHANNELS)]
        self.guard_history = [Timeline(0) for _ in range(CHANNELS)]
        self.running_history = [Timeline(False) for _ in range(CHANNELS)]
        self.disabled_history = [Timeline(False) for _ in range(CHANNELS)]
        self.enable_writes = [[] for _ in range(CHANNELS)]

    def next_index(self, channel, cycle):
        """Channel's next index in cycle; the channel must have run through cycle."""
        return self.next_history[channel].at(cycle)

    def guard_index(self, channel, cycle):
        """Channel's guard index in cycle, once the channel has run through cycle."""
        return self.guard_history[channel].at(cycle)

    def running(self, channel, cycle):
        """Running state seen by the trigger unit in cycle; the channel must have run through cycle."""
        return self.running_history[channel].at(cycle)

    def used_channels(self):
        """Channels 0 and 1, and every channel above them that has beats or has left reset."""
        used = [channel.number for channel in self.channels if channel.beats or channel.records]
        return list(range(max([2] + [number + 1 for number in used])))

    def load_beats(self, channel, beats):
        table = {}
        for cycle, word in beats:
            if cycle in table:
                raise FrontEndError(f"antenna {channel}: two beats in cycle {cycle}")
            table[cycle] = word
        self.channels[channel].beats = table

    def advance(self, cycle, settle=True):
        """Run every channel through cycle.

        Cluster operations that end by cycle are computed first, because they
        may read a bank before the front end writes it again.
        """
        if cycle <= self.cycle:
            return
        if settle and self.before is not None and not self.settling:
            self.settling = True
            try:
                self.before(cycle)
            finally:
                self.settling = False
        while self.cycle < cycle:
            self.cycle += 1
            now = self.cycle
            taken = set()
            for channel in self.channels:
                number = channel.number
                channel.dropped_now = None
                inputs_before = bool(channel.inputs)
                store = channel.step(now, taken)
                if store is not None:
                    _, index, bank, offset, output = store
                    taken.add(bank)
                    self.banks.write(bank, offset, output)
                    self.banks.generators[bank] = None
                    self.banks.count(bank, 1, now, True)
                    channel.stores.append(store)
                    self.report(number, index, now)
                if not channel.in_reset:
                    settled = [store[1]] if store is not None else []
                    if channel.dropped_now is not None:
                        settled.append(channel.dropped_now)
                    channel.settle(settled)
                channel.close_cycle()

                # A stored sample sets both indices in its own cycle, also
                # in the first cycle of a reset. The guard index keeps the
                # outputs that wait behind it as passed, because going back
                # to the stored index would release the interrupt while a
                # backlog drains.
                if store is not None:
                    self.next_history[number].set(now, store[1])
                if store is not None and not channel.queued_behind:
                    self.guard_history[number].set(now, store[1])
                else:
                    self.guard_history[number].set(now, channel.guard_index())
                self.next_history[number].set(now + 1, channel.next_index())

                # A disabled channel runs until its last store, and the store
                # in the first cycle of a reset counts too
                holding = channel.holding(now, inputs_before)
                running = store is not None or (not channel.in_reset and (channel.enabled or holding))
                self.running_history[number].set(now, running)

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------

    def locate(self, address):
        offset = address - REG_BASE - DFE_PAGE * PAGE_BYTES
        number, local = divmod(offset, CHANNEL_BYTES)
        if number >= CHANNELS:
            return None, offset
        return self.channels[number], local

    def value(self, channel, local, cycle):
        if local in (DFE_CTRL, DFE_TAPS, DFE_BUF, DFE_BUF_BASE, DFE_RS_CTRL, DFE_RS_TAU0):
            return channel.registers[local]
        if local in (DFE_COUNT_LO, DFE_COUNT_HI):
            count = channel.counter()
            return count & MASK32 if local == DFE_COUNT_LO else count >> 32
        if local == DFE_STATUS:
            return int(channel.overrun)
        if local == DFE_LOST_LO:
            return channel.lost & MASK32
        if local == DFE_LOST_HI:
            return channel.lost >> 32
        if DFE_COEF <= local < DFE_COEF + 4 * COEFFICIENTS and local % 4 == 0:
            return channel.coefficients[(local - DFE_COEF) // 4] & 0xFFFF
        if local == DFE_RS_STEP:
            return channel.step_register.at(cycle)
        if local == DFE_RS_TIME_INT:
            return channel.time()[0]
        if local == DFE_RS_TIME_FRAC:
            return channel.captured_fraction
        return None

    def group_value(self, offset):
        if offset in (DFE_GROUP_CTRL, DFE_GROUP_STEP):
            return 0
        if offset == DFE_GROUP_MASK:
            return self.group_mask
        return None

    def read(self, address, cycle):
        channel, local = self.locate(address)
        if channel is None:
            value = self.group_value(local)
            return (False, 0) if value is None else (True, value if self.has_dfe else 0)

        # The time registers show the filter outputs ready in the cycle of the read
        if local == DFE_RS_TIME_INT:
            self.advance(cycle)
            integer, fraction = channel.time()
            if self.has_dfe:
                channel.captured_fraction = fraction
            return True, integer if self.has_dfe else 0
        self.advance(cycle - 1)
        value = self.value(channel, local, cycle)
        if value is None:
            return False, 0
        return True, value if self.has_dfe else 0

    def write(self, address, value, cycle):
        channel, local = self.locate(address)
        if channel is None:
            if self.group_value(local) is None:
                return False
            if self.has_dfe:
                self.advance(cycle)
                self.write_group(local, value, cycle)
            return True
        if self.value(channel, local, cycle) is None:
            return False
        if not self.has_dfe:
            return True
        self.advance(cycle)
        if local == DFE_STATUS:
            if value & 1:
                channel.overrun = False
            return True
        if local in (DFE_LOST_LO, DFE_LOST_HI, DFE_RS_TIME_INT, DFE_RS_TIME_FRAC):
            return True
        if DFE_COEF <= local < DFE_COEF + 4 * COEFFICIENTS:
            channel.coefficients[(local - DFE_COEF) // 4] = signed16(value)
            return True
        if local == DFE_RS_STEP:
            channel.step_register.set(cycle + 1, value & MASK32)
            return True
        if local in (DFE_RS_CTRL, DFE_RS_TAU0):
            if not channel.in_reset and value & MASKS[local] != channel.registers[local]:
                raise FrontEndError(f"channel {channel.number}: resampler register {local:#x} written out of reset in cycle {cycle}")
            channel.registers[local] = value & MASKS[local]
            return True
        if local in (DFE_COUNT_LO, DFE_COUNT_HI):
            if channel.in_reset:
                if local == DFE_COUNT_LO:
                    channel.count = (channel.count & ~MASK32 & INDEX_MASK) | (value & MASK32)
                else:
                    channel.count = (channel.count & MASK32) | ((value & 0xFFFF) << 32)
                self.next_history[channel.number].set(cycle + 1, channel.next_index())
            return True
        if local == DFE_CTRL:
            self.write_control(channel, value & MASKS[DFE_CTRL], cycle)
            return True
        channel.registers[local] = value & MASKS[local]
        return True

    def write_group(self, offset, value, cycle):
        selected = [channel for channel in self.channels if (value >> channel.number) & 1]
        if offset == DFE_GROUP_MASK:
            self.group_mask = value & GROUP_CHANNELS
        elif offset == DFE_GROUP_STEP:
            for channel in self.channels:
                if (self.group_mask >> channel.number) & 1:
                    channel.step_register.set(cycle + 1, value & MASK32)
        else:
            keep = MASKS[DFE_CTRL]
            bits = 0
            if value & GROUP_WRITE_ENABLE:
                keep &= ~CTRL_ENABLE
                bits |= CTRL_ENABLE if value & GROUP_ENABLE else 0
            if value & GROUP_WRITE_RESET:
                keep &= ~CTRL_RESET
                bits |= CTRL_RESET if value & GROUP_RESET else 0
            for channel in selected:
                self.write_control(channel, (channel.registers[DFE_CTRL] & keep) | bits, cycle)

    def write_control(self, channel, value, cycle):
        old_reset = channel.in_reset
        old_ready = channel.ready
        channel.registers[DFE_CTRL] = value
        if not old_reset and not channel.in_reset and old_ready != channel.ready:
            self.enable_writes[channel.number].append((cycle, channel.ready))
        if channel.in_reset and not old_reset:
            channel.count = (channel.start_count + channel.started) & INDEX_MASK
            channel.runs.append((channel.reset_since, cycle, channel.start_count))
            channel.reset_since = cycle + 1
            channel.enter_reset(cycle)
        elif old_reset and not channel.in_reset:
            channel.check_configuration()
            channel.reset_windows.append((channel.reset_since, cycle))
            channel.resampling = bool(channel.registers[DFE_RS_CTRL] & 1)
            channel.tau0 = channel.registers[DFE_RS_TAU0]
            channel.clear_state()
            channel.records.append({
                "channel": channel.number,
                "start": cycle + 1,
                "taps": channel.taps,
                "decimation": channel.decimation,
                "impulse": taps_of(channel.coefficients, channel.taps),
                "history": channel.history,
                "outputs": [],
                "resampler": channel.resampling,
                "tau0": channel.tau0,
                "filtered": [],
                "resampled": [],
            })
            channel.reset_since = None
        self.disabled_history[channel.number].set(cycle + 1, not channel.enabled and not channel.in_reset)
        self.next_history[channel.number].set(cycle + 1, channel.next_index())
