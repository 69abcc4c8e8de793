# ============================================================================
# dfe.py  Front-end channels, filter, buffer writer and DFE page
# ============================================================================

import bisect
import random

from . import xbar
from .iss import MASK32, PAGE_BYTES, REG_BASE, RegisterDevice

# ============================================================================
# Constants
# ============================================================================

DFE_PAGE = 7
CHANNELS = 2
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

CTRL_ENABLE = 1
CTRL_RESET = 2
MASKS = {DFE_CTRL: 0xF, DFE_TAPS: 0x7F, DFE_BUF: 0xF77, DFE_BUF_BASE: 0xFFF, DFE_COUNT_LO: MASK32, DFE_COUNT_HI: 0xFFFF}

INPUT_DEPTH = 4
OUTPUT_DEPTH = 8
BUSY_COMPLETING = 6
READY_DELAY = 11

IRQ_FE_OVR = (4, 5)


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
                beats.append((cycle, sample_word(generator, kind)))
                cycle += 1
                index += 1
            cycle += period - 1
            continue
        beats.append((cycle, sample_word(generator, kind)))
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
        self.losses = []
        self.registers = {DFE_CTRL: CTRL_RESET, DFE_TAPS: 1, DFE_BUF: 0, DFE_BUF_BASE: 0}
        self.coefficients = [0] * COEFFICIENTS
        self.count = 0
        self.overrun = False
        self.lost = 0
        self.beats = {}
        self.cycle = -1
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
        self.final_store = None
        self.inputs = []
        self.history = []
        self.busy_until = 0
        self.pipeline = []
        self.waiting = []
        self.completed = 0
        self.settled = 0
        self.settled_ahead = set()
        self.dropped_now = None
        self.start_count = self.count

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

    # ------------------------------------------------------------------------
    # Cycles
    # ------------------------------------------------------------------------

    def next_index(self):
        """Index of the first output in index order that is neither stored nor dropped.

        Outputs are dropped newest first, so while older ones wait in the
        output FIFO this is the FIFO's head. In reset the FIFOs are empty and
        the next output is the one that DFE_COUNT names.
        """
        if self.in_reset and self.final_store is None:
            return self.count
        return (self.start_count + self.settled) & INDEX_MASK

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

    def last_step(self, cycle):
        """The output that enters its bank in cycle, the first of a reset.

        Its step was presented before the reset took effect, so it is stored.
        """
        head = None
        if self.waiting:
            head = self.waiting[0][:2]
        elif self.pipeline and self.pipeline[0][0] == cycle and len(self.waiting) < OUTPUT_DEPTH:
            head = self.pipeline[0][1:]
        if head is None:
            return None
        bank, offset = self.address(head[0])
        if self.front_end.ownership.owner(bank, cycle) != xbar.FE:
            return None
        return (cycle, head[0], bank, offset, head[1])

    def step(self, cycle):
        ownership = self.front_end.ownership
        if self.final_store is not None:
            store, self.final_store = self.final_store, None
            if store[0] == cycle:
                return store

        # Input beat
        word = self.beats.get(cycle)
        if word is not None:
            if not self.ready:
                self.refused.append((cycle, word))
            else:
                if len(self.inputs) >= INPUT_DEPTH:
                    position = len(self.history) + len(self.inputs)
                    index = self.start_count + -(-position // self.decimation)
                    self.lost_inputs.append((cycle, word, index & INDEX_MASK))
                    self.accepted.append((cycle, word))
                    self.record_overrun(index, cycle)
                else:
                    self.inputs.append((cycle, word))
                    self.accepted.append((cycle, word))

        # Filter
        if self.inputs and self.busy_until <= cycle and self.inputs[0][0] < cycle:
            _, word = self.inputs.pop(0)
            position = len(self.history)
            self.history.append(split(word))
            if position % self.decimation == 0:
                output = fir_output(self.history, taps_of(self.coefficients, self.taps), position)
                index = (self.start_count + self.completed) & INDEX_MASK
                self.completed += 1
                self.pipeline.append((cycle + READY_DELAY, index, output))
                self.outputs.append((index, output))
                self.records[-1]["outputs"].append((position // self.decimation, index, output))
                self.busy_until = cycle + BUSY_COMPLETING
            else:
                self.busy_until = cycle + 1

        # Output FIFO
        store = None
        if self.pipeline and self.pipeline[0][0] == cycle:
            _, index, output = self.pipeline.pop(0)
            present = len(self.waiting)
            if present >= OUTPUT_DEPTH:
                self.lost_outputs.append((cycle, index))
                self.record_overrun(index, cycle)
                self.dropped_now = index
            else:
                self.waiting.append((index, output, cycle))
        if self.waiting:
            index, output, _ = self.waiting[0]
            bank, offset = self.address(index)
            if ownership.owner(bank, cycle) == xbar.FE:
                self.waiting.pop(0)
                store = (cycle, index, bank, offset, output)
        return store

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
        self.cycle = -1
        self.before = None
        self.settling = False
        self.next_history = [Timeline(0) for _ in range(CHANNELS)]
        self.running_history = [Timeline(False) for _ in range(CHANNELS)]
        self.disabled_history = [Timeline(False) for _ in range(CHANNELS)]
        self.enable_writes = [[] for _ in range(CHANNELS)]

    def next_index(self, channel, cycle):
        """Channel's next index in cycle; the channel must have run through cycle."""
        return self.next_history[channel].at(cycle)

    def running(self, channel, cycle):
        """Running state seen by the trigger unit in cycle; the channel must have run through cycle."""
        return self.running_history[channel].at(cycle)

    def load_beats(self, channel, beats):
        table = {}
        for cycle, word in beats:
            if cycle in table:
                raise FrontEndError(f"antenna {channel}: two beats in cycle {cycle}")
            table[cycle] = word
        self.channels[channel].beats = table

    def advance(self, cycle, settle=True):
        """Run both channels through cycle.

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
            for channel in self.channels:
                channel.dropped_now = None
                taken = bool(channel.inputs or channel.pipeline)
                store = channel.step(now)
                if store is not None:
                    _, index, bank, offset, output = store
                    self.banks.write(bank, offset, output)
                    self.banks.generators[bank] = None
                    self.banks.count(bank, 1, now, True)
                    channel.stores.append(store)
                    self.report(channel.number, index, now)
                if not channel.in_reset:
                    settled = [store[1]] if store is not None else []
                    if channel.dropped_now is not None:
                        settled.append(channel.dropped_now)
                    channel.settle(settled)
                channel.close_cycle()
                self.next_history[channel.number].set(now + 1, channel.next_index())

                # A disabled channel runs until its last store, and the store
                # in the first cycle of a reset counts too
                holding = taken or bool(channel.waiting)
                running = store is not None or (not channel.in_reset and (channel.enabled or holding))
                self.running_history[channel.number].set(now, running)

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------

    def locate(self, address):
        offset = address - REG_BASE - DFE_PAGE * PAGE_BYTES
        number, local = divmod(offset, CHANNEL_BYTES)
        if number >= CHANNELS:
            return None, None
        return self.channels[number], local

    def value(self, channel, local, cycle):
        if local in (DFE_CTRL, DFE_TAPS, DFE_BUF, DFE_BUF_BASE):
            return channel.registers[local]
        if local in (DFE_COUNT_LO, DFE_COUNT_HI):
            count = channel.count if channel.in_reset else (channel.start_count + channel.completed) & INDEX_MASK
            return count & MASK32 if local == DFE_COUNT_LO else count >> 32
        if local == DFE_STATUS:
            return int(channel.overrun)
        if local == DFE_LOST_LO:
            return channel.lost & MASK32
        if local == DFE_LOST_HI:
            return channel.lost >> 32
        if DFE_COEF <= local < DFE_COEF + 4 * COEFFICIENTS and local % 4 == 0:
            return channel.coefficients[(local - DFE_COEF) // 4] & 0xFFFF
        return None

    def read(self, address, cycle):
        channel, local = self.locate(address)
        if channel is None:
            return False, 0
        self.advance(cycle - 1)
        value = self.value(channel, local, cycle)
        if value is None:
            return False, 0
        return True, value if self.has_dfe else 0

    def write(self, address, value, cycle):
        channel, local = self.locate(address)
        if channel is None or self.value(channel, local, cycle) is None:
            return False
        if not self.has_dfe:
            return True
        self.advance(cycle)
        if local == DFE_STATUS:
            if value & 1:
                channel.overrun = False
            return True
        if local in (DFE_LOST_LO, DFE_LOST_HI):
            return True
        if DFE_COEF <= local:
            channel.coefficients[(local - DFE_COEF) // 4] = signed16(value)
            return True
        if local in (DFE_COUNT_LO, DFE_COUNT_HI):
            if channel.in_reset:
                if local == DFE_COUNT_LO:
                    channel.count = (channel.count & ~MASK32 & INDEX_MASK) | (value & MASK32)
                else:
                    channel.count = (channel.count & MASK32) | ((value & 0xFFFF) << 32)
                self.next_history[channel.number].set(cycle + 1, channel.next_index())
            return True
        old_reset = channel.in_reset
        old_ready = channel.ready
        channel.registers[local] = value & MASKS[local]
        if local == DFE_CTRL and not old_reset and not channel.in_reset and old_ready != channel.ready:
            self.enable_writes[channel.number].append((cycle, channel.ready))
        if local == DFE_CTRL:
            if channel.in_reset and not old_reset:
                channel.count = (channel.start_count + channel.completed) & INDEX_MASK
                channel.runs.append((channel.reset_since, cycle, channel.start_count))
                channel.reset_since = cycle + 1
                last = channel.last_step(cycle + 1)
                channel.clear_state()
                channel.final_store = last
            elif old_reset and not channel.in_reset:
                channel.check_configuration()
                channel.reset_windows.append((channel.reset_since, cycle))
                channel.clear_state()
                channel.records.append({
                    "start": cycle + 1,
                    "taps": channel.taps,
                    "decimation": channel.decimation,
                    "impulse": taps_of(channel.coefficients, channel.taps),
                    "history": channel.history,
                    "outputs": [],
                })
                channel.reset_since = None
            self.disabled_history[channel.number].set(cycle + 1, not channel.enabled and not channel.in_reset)
            self.next_history[channel.number].set(cycle + 1, channel.next_index())
        return True
