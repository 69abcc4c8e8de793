# ============================================================================
# xbar.py  Bank ownership, bank contents and address generators
# ============================================================================

import bisect

from .iss import MASK32, REG_BASE, PAGE_BYTES, RegisterDevice

# ============================================================================
# Banks and owners
# ============================================================================

BANKS = 8
BANK_WORDS = 4096
OFFSET_MASK = BANK_WORDS - 1

NONE, ALU, MAC, DMA, FE = range(5)
OWNER_NAMES = {NONE: "NONE", ALU: "ALU", MAC: "MAC", DMA: "DMA", FE: "FE"}
CLAIM, RELEASE, TRANSFER = 0, 1, 2
OWN_DELAY = 2

XBAR_PAGE = 2
XBAR_OWN_CMD = 0x000
XBAR_OWN_TABLE = 0x004
XBAR_COUNT_BASE = 0x040

# ============================================================================
# Stream descriptors
# ============================================================================

LINEAR, CIRC, BITREV, PAIRED = 0, 1, 2, 3
PAIR_LOG_MIN = 2
PAIR_LOG_MAX = 11


class DescriptorError(Exception):
    """A stream descriptor that breaks its rules: a configuration error."""


def signed_field(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Stream:
    """Address generator of one stream, from its two descriptor words."""

    def __init__(self, word0, word1):
        self.start = word0 & 0xFFF
        self.bank = (word0 >> 12) & 7
        self.mode = (word0 >> 16) & 3
        self.stride = signed_field(word0 >> 18, 12)
        self.base = word1 & 0xFFF
        self.length = (word1 >> 16) & 0x1FFF
        self.span = (word1 >> 16) & 0xF
        self.pair_log = (word1 >> 16) & 0xF
        self.distance = 1 << self.pair_log

    def check(self, paired=False):
        if self.mode == CIRC:
            base, length = self.base, self.length
            if base % 4 or length % 4 or length == 0 or base + length > BANK_WORDS:
                raise DescriptorError("circular base or length")
            if not base <= self.start < base + length:
                raise DescriptorError("start offset outside the circular buffer")
            if 4 * abs(self.stride) > length:
                raise DescriptorError("stride too large for the circular buffer")
        elif self.mode == BITREV:
            if not 1 <= self.span <= 12:
                raise DescriptorError("bit-reversed span")
        elif self.mode == PAIRED:
            if not paired:
                raise DescriptorError("paired stream on an operation other than BFLY4")
            if not PAIR_LOG_MIN <= self.pair_log <= PAIR_LOG_MAX:
                raise DescriptorError("log2 J outside 2 to 11")
        elif self.mode != LINEAR:
            raise DescriptorError("reserved mode")

    def rate(self):
        """Elements per cycle that this stream allows."""
        if self.mode == BITREV:
            return 1
        if self.mode == PAIRED:
            return 2
        if self.stride % 2:
            return 4
        return 2 if self.stride % 4 == 2 else 1

    def offset(self, n):
        if self.mode == LINEAR:
            return (self.start + n * self.stride) % BANK_WORDS
        if self.mode == CIRC:
            return self.base + (self.start - self.base + n * self.stride) % self.length
        if self.mode == PAIRED:
            run, place = divmod(n, 4)
            return (self.start + 2 * run + (place & 1) + (self.distance if place & 2 else 0)) % BANK_WORDS
        size = 1 << self.span
        low = n % size
        reversed_low = int(format(low, f"0{self.span}b")[::-1], 2)
        return (self.start + reversed_low + n - low) % BANK_WORDS


# ============================================================================
# Ownership table
# ============================================================================


class Ownership:
    """Owner of each bank over time, built from accepted commands."""

    def __init__(self):
        self.changes = [[(0, NONE)] for _ in range(BANKS)]
        self.command_cycles = [[] for _ in range(BANKS)]
        self.taken_from = []
        self.on_take = None
        self.version = 0

    def owner(self, bank, cycle):
        changes = self.changes[bank]
        index = bisect.bisect_right([when for when, _ in changes], cycle) - 1
        return changes[index][1]

    def in_flight(self, bank, cycle):
        """A change made in cycle m is in flight in cycles m and m+1."""
        return any(made <= cycle < made + OWN_DELAY for made in self.command_cycles[bank])

    def command(self, word, cycle):
        """Apply one write of XBAR_OWN_CMD made in cycle; return False when rejected."""
        operation = word & 3
        bank = (word >> 4) & 7
        named = (word >> 8) & 7
        new = (word >> 12) & 7
        if self.in_flight(bank, cycle) or operation not in (CLAIM, RELEASE, TRANSFER):
            return False
        current = self.owner(bank, cycle)
        if operation == CLAIM:
            if current != NONE or new in (NONE, current) or new not in OWNER_NAMES:
                return False
            result = new
        elif operation == RELEASE:
            if named != current or current == NONE:
                return False
            result = NONE
        else:
            if named != current or current == NONE or new in (NONE, current) or new not in OWNER_NAMES:
                return False
            result = new
        self.set_owner(bank, cycle + OWN_DELAY, result, cycle)
        if current == DMA:
            self.taken_from.append((bank, cycle + OWN_DELAY))
            if self.on_take:
                self.on_take(bank, cycle + OWN_DELAY)
        return True

    def set_owner(self, bank, effective, owner, made=None):
        self.changes[bank] = [change for change in self.changes[bank] if change[0] < effective]
        self.changes[bank].append((effective, owner))
        self.version += 1
        if made is not None:
            self.command_cycles[bank].append(made)

    def core_reset(self, cycle):
        """Banks of the ALU and MAC clusters become free."""
        for bank in range(BANKS):
            if self.owner(bank, cycle) in (ALU, MAC):
                self.set_owner(bank, cycle, NONE)

    def rebase(self, cycle):
        """Restart the cycle count at 0 with the owners in effect in cycle."""
        owners = [self.owner(bank, cycle) for bank in range(BANKS)]
        self.changes = [[(0, owner)] for owner in owners]
        self.command_cycles = [[] for _ in range(BANKS)]
        self.taken_from = []
        self.version += 1

    def table(self, cycle):
        value = 0
        for bank in range(BANKS):
            value |= self.owner(bank, cycle) << (4 * bank)
            if any(made < cycle < made + OWN_DELAY for made in self.command_cycles[bank]):
                value |= 8 << (4 * bank)
        return value


# ============================================================================
# Bank contents and counters
# ============================================================================


class Banks:
    """Sample memory; None marks a word never written since the hard reset."""

    def __init__(self):
        self.words = [[None] * BANK_WORDS for _ in range(BANKS)]
        # Address generator of each bank as [stream, next element], None
        # after a DMA or front-end access, whose stream the model does not follow
        self.generators = [[Stream(0, 0), 0] for _ in range(BANKS)]

        # Steps that continued a bit-reversed or paired stream of another
        # operation, as (cycle, bank, accepted)
        self.foreign_bitrev = []
        self.foreign_paired = []
        self.read_events = [[] for _ in range(BANKS)]
        self.write_events = [[] for _ in range(BANKS)]
        self.count_writes = {}

    def read(self, bank, offset):
        word = self.words[bank][offset & OFFSET_MASK]
        return 0 if word is None else word

    def known(self, bank, offset):
        return self.words[bank][offset & OFFSET_MASK] is not None

    def write(self, bank, offset, word):
        self.words[bank][offset & OFFSET_MASK] = None if word is None else word & MASK32

    def count(self, bank, samples, cycle, written):
        events = self.write_events if written else self.read_events
        bisect.insort(events[bank], (cycle, samples))

    def counter(self, bank, written, cycle, pending=()):
        """Count read in cycle; it holds the steps that entered the bank before cycle.

        pending holds (bank, written, enter cycle, samples) of steps whose
        operation has not been settled yet.
        """
        events = self.write_events if written else self.read_events
        base_cycle, base = self.count_writes.get((bank, written), (-1, 0))
        total = base
        for when, samples in events[bank]:
            if base_cycle <= when < cycle:
                total += samples
        for other_bank, other_written, when, samples in pending:
            if (other_bank, other_written) == (bank, written) and base_cycle <= when < cycle:
                total += samples
        return total & MASK32

    def set_counter(self, bank, written, value, cycle):
        self.count_writes[(bank, written)] = (cycle + 1, value & MASK32)

    def rebase(self, cycle):
        """Restart the cycle count at 0 with the counts reached by cycle."""
        for bank in range(BANKS):
            for written in (False, True):
                self.count_writes[(bank, written)] = (0, self.counter(bank, written, cycle + 1))
        self.read_events = [[] for _ in range(BANKS)]
        self.write_events = [[] for _ in range(BANKS)]

    def image(self, bank):
        return list(self.words[bank])


# ============================================================================
# Register page
# ============================================================================


class XbarRegisters(RegisterDevice):
    def __init__(self, ownership, banks):
        self.ownership = ownership
        self.banks = banks
        self.clusters = lambda: []
        self.before_count = lambda cycle: None

    def offset(self, address):
        return address - REG_BASE - XBAR_PAGE * PAGE_BYTES

    def counter_slot(self, offset):
        if XBAR_COUNT_BASE <= offset < XBAR_COUNT_BASE + 8 * BANKS and offset % 4 == 0:
            return (offset - XBAR_COUNT_BASE) // 8, bool(offset & 4)
        return None

    def read(self, address, cycle):
        offset = self.offset(address)
        if offset == XBAR_OWN_CMD:
            return True, 0
        if offset == XBAR_OWN_TABLE:
            return True, self.ownership.table(cycle)
        slot = self.counter_slot(offset)
        if slot is None:
            return False, 0
        self.before_count(cycle)
        pending = [count for cluster in self.clusters() for count in cluster.pending_counts(cycle)]
        return True, self.banks.counter(slot[0], slot[1], cycle, pending)

    def write(self, address, value, cycle):
        offset = self.offset(address)
        if offset == XBAR_OWN_CMD:
            return self.ownership.command(value, cycle)
        if offset == XBAR_OWN_TABLE:
            return True
        slot = self.counter_slot(offset)
        if slot is None:
            return False
        self.banks.set_counter(slot[0], slot[1], value, cycle)
        return True
