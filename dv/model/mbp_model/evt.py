# ============================================================================
# evt.py  Interrupt controller, triggers and job starts
# ============================================================================

import bisect
from dataclasses import dataclass

from .dfe import INDEX_MASK, Timeline
from .iss import MASK32, PAGE_BYTES, REG_BASE, RegisterDevice
from .scenario import Job

# ============================================================================
# Constants
# ============================================================================

EVT_PAGE = 1
TRIGGERS = 16
HALF_RANGE = 1 << 47

EVT_IRQ_STATUS = 0x000
EVT_IRQ_EN_HOST = 0x004
EVT_IRQ_EN_CTL = 0x008
EVT_GUARD = 0x00C
EVT_ARMED = 0x010
EVT_MISSED = 0x014
EVT_LATE = 0x018
EVT_STALE = 0x01C
EVT_JOB = 0x020
EVT_JOB_LATE = 0x024
EVT_TRIG_BASE = 0x100

TRIG_CFG, TRIG_INDEX_LO, TRIG_INDEX_HI, TRIG_ENTRY = 0x0, 0x4, 0x8, 0xC

IRQ_TRIG_MISS = 6
IRQ_TRIG_LATE = 7
IRQ_TRIG_STALE = 8
IRQ_MASK = 0x3FFF

FIRE_DELAY = 2
START_DELAY = 6
ARM_READ_DELAY = 3
GUARD_DELAY = 2
GUARD_FRONT_DELAY = 3


def before(first, second):
    """True when index first is before index second."""
    return 1 <= (second - first) & INDEX_MASK <= HALF_RANGE


@dataclass
class Start:
    fire: int
    trigger: int
    due: int
    entry: int
    sample: int
    index: int
    missed: bool
    start: int = None


class Trigger:
    def __init__(self):
        self.channel = 0
        self.index = 0
        self.entry = 0
        self.armed = False
        self.pending = None
        self.read_arm = Timeline(0)
        self.channel_history = Timeline(0)
        self.index_history = Timeline(0)


class Events(RegisterDevice):
    """EVT page: status and enables, the trigger table and the job starts."""

    def __init__(self, before_status=None):
        self.front_end = None
        self.before_status = before_status or (lambda cycle: None)
        self.status_events = {}
        self.status_clears = {}
        self.status_moments = []
        self.status_cache = (0, 0, 0)
        self.en_host = Timeline(0)
        self.en_ctl = Timeline(0)
        self.guard = Timeline(0)
        self.triggers = [Trigger() for _ in range(TRIGGERS)]
        self.missed = 0
        self.late = 0
        self.stale = 0
        self.sticky_events = []
        self.job_trigger = Timeline(0)
        self.job_late = Timeline(0)
        self.in_job = Timeline(False)
        self.reports = []
        self.decided = -1
        self.pending = []
        self.starts = []
        self.stale_arms = []
        self.arms = []
        self.guard_blocks = set()
        self.guard_half = set()
        self.guard_channels = {}

    # ------------------------------------------------------------------------
    # Interrupt status
    # ------------------------------------------------------------------------

    def add_moment(self, cycle):
        if cycle not in self.status_events and cycle not in self.status_clears:
            bisect.insort(self.status_moments, cycle)
        if cycle < self.status_cache[0]:
            self.status_cache = (0, 0, 0)

    def raise_event(self, bit, cycle):
        self.add_moment(cycle)
        self.status_events[cycle] = self.status_events.get(cycle, 0) | (1 << bit)

    def status(self, cycle):
        """EVT_IRQ_STATUS in cycle: events of earlier cycles, less earlier clears."""
        start, position, value = self.status_cache
        if cycle < start:
            position, value = 0, 0
        moments = self.status_moments
        while position < len(moments) and moments[position] < cycle:
            moment = moments[position]
            value = (value & ~self.status_clears.get(moment, 0)) | self.status_events.get(moment, 0)
            position += 1
        self.status_cache = (cycle, position, value)
        return value

    def settle(self, cycle):
        """Run the front end and the fire decisions through cycle."""
        if self.front_end is not None:
            self.front_end.advance(cycle)
        self.decide(cycle)

    # ------------------------------------------------------------------------
    # Fires and starts
    # ------------------------------------------------------------------------

    def report(self, channel, index, cycle):
        self.reports.append((cycle, channel, index))

    def decide(self, cycle):
        """Fire decisions for the samples stored through cycle."""
        reports = [item for item in self.reports if item[0] <= cycle]
        self.reports = [item for item in self.reports if item[0] > cycle]
        for stored, channel, index in sorted(reports):
            for number, trigger in enumerate(self.triggers):
                if not trigger.armed or trigger.channel != channel:
                    continue
                if trigger.pending is not None and (trigger.pending.start is None or trigger.pending.start >= stored + FIRE_DELAY):
                    continue
                if before(index, trigger.index):
                    continue
                fire = stored + FIRE_DELAY
                trigger.armed = False
                trigger.read_arm.set(fire + 1, 0)
                missed = index != trigger.index
                if missed:
                    self.missed |= 1 << number
                    self.sticky_events.append((fire, "missed", number))
                    self.raise_event(IRQ_TRIG_MISS, fire)
                start = Start(fire, number, stored + START_DELAY, trigger.entry, stored, index, missed)
                start.target = trigger.index
                trigger.pending = start
                self.pending.append(start)
        self.decided = max(self.decided, cycle)

    def start_at(self, cycle):
        """Job that starts in cycle while the controller waits, or None.

        Only the decisions made by cycle are taken before the start. A sample
        stored in cycle - 1 or cycle is decided after the start, so a trigger
        whose start is taken here may fire on it.
        """
        self.settle(cycle - FIRE_DELAY)
        if not self.pending or self.pending[0].due > cycle:
            self.settle(cycle)
            return None
        start = self.pending.pop(0)
        start.start = cycle
        self.settle(cycle)
        self.starts.append(start)
        late = cycle - start.due
        self.job_trigger.set(cycle + 1, start.trigger)
        self.job_late.set(cycle + 1, late)
        self.in_job.set(cycle + 1, True)
        if late:
            self.late |= 1 << start.trigger
            self.sticky_events.append((cycle, "late", start.trigger))
            self.raise_event(IRQ_TRIG_LATE, cycle)
        return Job(start.due - 0, start.entry, start.trigger)

    def irq_host(self, cycle):
        """Level of irq_o in cycle, registered from the status and EVT_IRQ_EN_HOST of the cycle before."""
        return bool(self.status(cycle - 1) & self.en_host.at(cycle - 1))

    def job_ended(self, wfi_cycle):
        self.in_job.set(wfi_cycle + 1, False)

    # ------------------------------------------------------------------------
    # Controller's external interrupt
    # ------------------------------------------------------------------------

    def pending_level(self, cycle):
        self.settle(cycle - 1)
        self.before_status(cycle)
        return bool(self.status(cycle) & self.en_ctl.at(cycle))

    def allowed(self, cycle):
        """Interrupt guard of cycle; a start pending in the cycle before holds it too."""
        seen = cycle - 1
        for start in self.pending + self.starts[-2:]:
            if start.fire < seen and (start.start is None or start.start >= seen):
                return False
        guard = self.guard.at(cycle - GUARD_DELAY)
        for trigger in self.triggers:
            if not trigger.read_arm.at(cycle - GUARD_DELAY):
                continue
            channel = trigger.channel_history.at(cycle - GUARD_DELAY)
            if self.front_end is None or not self.front_end.running(channel, cycle - GUARD_FRONT_DELAY):
                continue
            passed = self.front_end.guard_index(channel, cycle - GUARD_FRONT_DELAY)
            ahead = (trigger.index_history.at(cycle - GUARD_DELAY) - passed) & INDEX_MASK
            if not guard < ahead < HALF_RANGE:
                self.guard_blocks.add(cycle)
                self.guard_channels[cycle] = channel
                if ahead == HALF_RANGE:
                    self.guard_half.add(cycle)
                return False
        return True

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------

    @staticmethod
    def offset(address):
        return address - REG_BASE - EVT_PAGE * PAGE_BYTES

    def read(self, address, cycle):
        offset = self.offset(address)
        self.settle(cycle - 1)
        if offset == EVT_IRQ_STATUS:
            self.before_status(cycle)
            return True, self.status(cycle)
        if offset == EVT_IRQ_EN_HOST:
            return True, self.en_host.at(cycle)
        if offset == EVT_IRQ_EN_CTL:
            return True, self.en_ctl.at(cycle)
        if offset == EVT_GUARD:
            return True, self.guard.at(cycle)
        if offset == EVT_ARMED:
            return True, sum(trigger.read_arm.at(cycle) << number for number, trigger in enumerate(self.triggers))
        if offset in (EVT_MISSED, EVT_LATE, EVT_STALE):
            return True, self.sticky(offset, cycle)
        if offset == EVT_JOB:
            return True, self.job_trigger.at(cycle) | (int(self.in_job.at(cycle)) << 8)
        if offset == EVT_JOB_LATE:
            return True, min(self.job_late.at(cycle), MASK32)
        if EVT_TRIG_BASE <= offset < EVT_TRIG_BASE + 16 * TRIGGERS and offset % 4 == 0:
            trigger = self.triggers[(offset - EVT_TRIG_BASE) // 16]
            field = offset % 16
            if field == TRIG_CFG:
                return True, trigger.read_arm.at(cycle) | (trigger.channel_history.at(cycle) << 4)
            if field == TRIG_INDEX_LO:
                return True, trigger.index_history.at(cycle) & MASK32
            if field == TRIG_INDEX_HI:
                return True, trigger.index_history.at(cycle) >> 32
            return True, trigger.entry
        return False, 0

    def sticky(self, offset, cycle):
        """Sticky bits as seen in cycle; the bits are kept as timelines of sets and clears."""
        name = {EVT_MISSED: "missed", EVT_LATE: "late", EVT_STALE: "stale"}[offset]
        value = 0
        for moment, kind, number in sorted(self.sticky_events, key=lambda item: item[0]):
            if moment >= cycle:
                break
            if kind == name:
                value |= 1 << number
            elif kind == "clear " + name:
                value &= ~number
        return value

    def write(self, address, value, cycle):
        offset = self.offset(address)
        self.settle(cycle - 1)
        if offset == EVT_IRQ_STATUS:
            self.add_moment(cycle)
            self.status_clears[cycle] = self.status_clears.get(cycle, 0) | (value & IRQ_MASK)
            return True
        if offset == EVT_IRQ_EN_HOST:
            self.en_host.set(cycle + 1, value & IRQ_MASK)
            return True
        if offset == EVT_IRQ_EN_CTL:
            self.en_ctl.set(cycle + 1, value & IRQ_MASK)
            return True
        if offset == EVT_GUARD:
            self.guard.set(cycle + 1, value & 0xFFFF)
            return True
        if offset in (EVT_ARMED, EVT_JOB, EVT_JOB_LATE):
            return True
        if offset in (EVT_MISSED, EVT_LATE, EVT_STALE):
            name = {EVT_MISSED: "missed", EVT_LATE: "late", EVT_STALE: "stale"}[offset]
            self.sticky_events.append((cycle, "clear " + name, value & 0xFFFF))
            return True
        if EVT_TRIG_BASE <= offset < EVT_TRIG_BASE + 16 * TRIGGERS and offset % 4 == 0:
            number = (offset - EVT_TRIG_BASE) // 16
            trigger = self.triggers[number]
            field = offset % 16
            if field == TRIG_INDEX_LO:
                trigger.index = (trigger.index & ~MASK32 & INDEX_MASK) | (value & MASK32)
                trigger.index_history.set(cycle + 1, trigger.index)
            elif field == TRIG_INDEX_HI:
                trigger.index = (trigger.index & MASK32) | ((value & 0xFFFF) << 32)
                trigger.index_history.set(cycle + 1, trigger.index)
            elif field == TRIG_ENTRY:
                trigger.entry = value & 0xFFFC
            else:
                self.configure(number, trigger, value, cycle)
            return True
        return False

    def configure(self, number, trigger, value, cycle):
        trigger.channel = (value >> 4) & 3
        trigger.channel_history.set(cycle + 1, trigger.channel)
        arm = value & 1
        trigger.read_arm.set(cycle + 1, arm)
        if not arm:
            trigger.armed = False
            trigger.read_arm.set(cycle + ARM_READ_DELAY, 0)
            return
        if self.front_end is not None:
            self.front_end.advance(cycle)
        next_index = self.front_end.next_index(trigger.channel, cycle) if self.front_end else 0
        self.arms.append((cycle, number, trigger.channel, trigger.index, next_index))
        if before(trigger.index, next_index):
            trigger.armed = False
            trigger.read_arm.set(cycle + ARM_READ_DELAY, 0)
            self.stale |= 1 << number
            self.stale_arms.append((cycle, number, trigger.index, next_index))
            self.sticky_events.append((cycle + FIRE_DELAY, "stale", number))
            self.raise_event(IRQ_TRIG_STALE, cycle + FIRE_DELAY)
            return
        trigger.armed = True
        trigger.read_arm.set(cycle + ARM_READ_DELAY, 1)


class ExternalLine:
    """MEIP of the controller, status AND EVT_IRQ_EN_CTL, as a scenario level.

    The front end and the triggers raise their events only as the model
    runs through each cycle, so the line is asked again in every cycle.
    """

    def __init__(self, events):
        self.events = events

    def at(self, cycle):
        return int(self.events.pending_level(cycle))

    def next_change(self, cycle):
        return cycle + 1


class GuardLevel:
    def __init__(self, events):
        self.events = events

    def at(self, cycle):
        return int(self.events.allowed(cycle))

    def next_change(self, cycle):
        return cycle + 1
