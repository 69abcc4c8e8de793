# ============================================================================
# evt.py  Interrupt status of the EVT page and the controller's MEIP line
# ============================================================================

from .iss import MASK32, PAGE_BYTES, REG_BASE, REGISTER_TABLE, RW, W1C, WO, RegisterDevice

EVT_PAGE = 1
EVT_IRQ_STATUS = 0x000
EVT_IRQ_EN_CTL = 0x008


class EventPage(RegisterDevice):
    """EVT page with timed status bits for the sources that give their cycle.

    A timed event in cycle m shows in EVT_IRQ_STATUS from m+1, and a write
    of one clears it from the cycle after the write unless the source fires
    in the write cycle. Untimed sources (the DMA and the mailbox) set their
    bit in the plain storage at once, as before. Every other register keeps
    what was written. EVT_IRQ_EN_CTL takes effect in the cycle after its
    store, and MEIP is the OR of status AND enable without a register.
    """

    def __init__(self, registers, before_read=None):
        self.registers = registers
        self.before_read = before_read or (lambda cycle: None)
        self.events = []
        self.clears = []
        self.enables = [(0, 0)]

    def base(self, offset):
        return REG_BASE + EVT_PAGE * PAGE_BYTES + offset

    def raise_timed(self, bit, cycle):
        self.events.append((cycle, 1 << bit))

    def status(self, cycle):
        value = self.registers.values[self.base(EVT_IRQ_STATUS)]
        for when, bits in self.events:
            if when < cycle:
                cleared = any(when < clear < cycle and mask & bits for clear, mask in self.clears)
                if not cleared:
                    value |= bits
        return value & MASK32

    def enable(self, cycle):
        value = 0
        for when, bits in self.enables:
            if when <= cycle:
                value = bits
        return value

    # ------------------------------------------------------------------------
    # Register page
    # ------------------------------------------------------------------------

    def read(self, address, cycle):
        offset = address - self.base(0)
        if address not in REGISTER_TABLE:
            return False, 0
        if offset == EVT_IRQ_STATUS:
            self.before_read(cycle)
            return True, self.status(cycle)
        access, _ = REGISTER_TABLE[address]
        return True, 0 if access == WO else self.registers.values[address]

    def write(self, address, value, cycle):
        offset = address - self.base(0)
        if address not in REGISTER_TABLE:
            return False
        access, _ = REGISTER_TABLE[address]
        if offset == EVT_IRQ_STATUS:
            self.clears.append((cycle, value & MASK32))
        if offset == EVT_IRQ_EN_CTL:
            self.enables.append((cycle + 1, value & MASK32))
        if access == RW:
            self.registers.values[address] = value & MASK32
        elif access == W1C:
            self.registers.values[address] &= ~value & MASK32
        return True


class ExternalLine:
    """MEIP of the controller, in the form of a scenario level."""

    def __init__(self, page, before_read=None, pending=None):
        self.page = page
        self.before_read = before_read or (lambda cycle: None)
        self.pending = pending or (lambda cycle: [])

    def at(self, cycle):
        self.before_read(cycle)
        return int(bool(self.page.status(cycle) & self.page.enable(cycle)))

    def next_change(self, cycle):
        candidates = [when + 1 for when, _ in self.page.events if when + 1 > cycle]
        candidates += [when + 1 for when, _ in self.page.clears if when + 1 > cycle]
        candidates += [when for when, _ in self.page.enables if when > cycle]
        candidates += [when + 1 for when in self.pending(cycle) if when + 1 > cycle]
        return min(candidates) if candidates else None
