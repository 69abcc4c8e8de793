# ============================================================================
# dma.py  Memory effects of DMA descriptor lists
# ============================================================================

from .iss import MASK32, PAGE_BYTES, REG_BASE, RegisterDevice
from . import xbar

DMA_PAGE = 3
DMA_CTRL = 0x000
DMA_HEAD = 0x004
DMA_STATUS = 0x008
DMA_CUR_DESC = 0x00C
DMA_ERR_DESC = 0x010
DMA_DONE_COUNT = 0x014

STATUS_BUSY = 1
STATUS_DONE = 2
STATUS_ERROR = 4

CAUSE_NONE, CAUSE_SLVERR, CAUSE_DECERR, CAUSE_BANK, CAUSE_ABORT, CAUSE_DESC = range(6)
RESP_OKAY, RESP_SLVERR, RESP_DECERR = 0, 2, 3

IRQ_DMA_DONE = 2
IRQ_DMA_ERROR = 3

ROW_BYTES = 16
SAMPLES_PER_ROW = 4
MAX_ROWS = 1024
LOAD, SAVE = 0, 1

# Nominal list time when no measured completion is given
NOMINAL_START = 24
NOMINAL_PER_DESCRIPTOR = 16
NOMINAL_PER_ROW = 1


class DmaModelError(Exception):
    """A list whose memory effect depends on DMA timing."""


# ============================================================================
# System memory
# ============================================================================


class SystemMemory:
    """128-bit rows indexed by byte address / 16, as the testbench images hold them."""

    def __init__(self, rows=None):
        self.rows = dict(rows or {})
        self.errors = {}

    def row(self, address):
        index = address // ROW_BYTES
        if index not in self.rows:
            raise DmaModelError(f"read of system row {address:#010x}, which holds no data")
        return self.rows[index]

    def word(self, address):
        return (self.row(address & ~0xF) >> (32 * ((address >> 2) & 3))) & MASK32

    def write_row(self, address, value):
        self.rows[address // ROW_BYTES] = value

    def error(self, address):
        return self.errors.get(address // ROW_BYTES, RESP_OKAY)

    def write_image(self, path):
        with open(path, "w", encoding="ascii") as image:
            for index in sorted(self.rows):
                image.write(f"@{index:x} {self.rows[index]:032x}\n")


def read_rows(path):
    """$readmemh image of 128-bit rows."""
    rows = {}
    index = 0
    with open(path, encoding="ascii") as image:
        text = image.read()
    for raw in text.splitlines():
        for token in raw.split("//", 1)[0].split():
            if token.startswith("@"):
                index = int(token[1:], 16)
                continue
            rows[index] = int(token.replace("_", ""), 16)
            index += 1
    return rows


# ============================================================================
# Descriptor
# ============================================================================


class Descriptor:
    def __init__(self, address, row):
        self.address = address
        words = [(row >> (32 * k)) & MASK32 for k in range(4)]
        self.next = words[0] & ~0xF
        self.system = words[1]
        self.offset = words[2] & 0xFFF
        self.bank = (words[2] >> 12) & 7
        self.rows = (words[2] >> 16) & 0x7FF
        self.direction = words[3] & 1
        self.interrupt = bool(words[3] & 2)
        self.last = bool(words[3] & 4)

    def bad(self):
        return (
            self.rows == 0
            or self.rows > MAX_ROWS
            or self.offset + SAMPLES_PER_ROW * self.rows > xbar.BANK_WORDS
            or self.system % ROW_BYTES
            or self.offset % SAMPLES_PER_ROW
        )


# ============================================================================
# Engine
# ============================================================================


class Dma(RegisterDevice):
    def __init__(self, memory, ownership, banks, before_start=None, busy_probe=None, raise_event=None):
        self.memory = memory
        self.raise_event = raise_event or (lambda bit, cycle: None)
        self.ownership = ownership
        self.banks = banks
        self.before_start = before_start or (lambda cycle: None)
        self.busy_probe = busy_probe
        self.head = 0
        self.status = 0
        self.cur_desc = 0
        self.err_desc = 0
        self.done_count = 0
        self.start_cycle = None
        self.nominal_end = None
        self.end_cycle = None
        self.lists = []

    def offset(self, address):
        return address - REG_BASE - DMA_PAGE * PAGE_BYTES

    # ------------------------------------------------------------------------
    # List walk
    # ------------------------------------------------------------------------

    def run_list(self, cycle):
        """Apply the memory effect of the list at DMA_HEAD, started in cycle."""
        address = self.head
        completed = 0
        rows_moved = 0
        cause = CAUSE_NONE
        last_address = address
        visited = set()
        data_error = False

        while True:
            if address in visited:
                raise DmaModelError(f"descriptor list loops at {address:#010x}")
            visited.add(address)
            last_address = address
            response = self.memory.error(address)
            if response != RESP_OKAY:
                cause = CAUSE_SLVERR if response == RESP_SLVERR else CAUSE_DECERR
                break
            descriptor = Descriptor(address, self.memory.row(address))
            if descriptor.bad():
                cause = CAUSE_DESC
                break
            cause = self.transfer(descriptor, cycle)
            if cause != CAUSE_NONE:
                data_error = cause in (CAUSE_SLVERR, CAUSE_DECERR)
                break
            completed += 1
            rows_moved += descriptor.rows
            if descriptor.interrupt:
                self.raise_event(IRQ_DMA_DONE, cycle)
            if descriptor.last:
                break
            address = descriptor.next

        # Read data returns in order, so a LOAD error beat settles every row
        # before it. Other stops can catch earlier descriptors half done.
        if cause != CAUSE_NONE and completed and not data_error:
            raise DmaModelError(
                f"list at {self.head:#010x} stops at descriptor {last_address:#010x} after {completed} others, "
                "so rows still in flight are timing dependent"
            )
        self.cur_desc = last_address
        self.done_count = completed
        if cause == CAUSE_NONE:
            self.status = STATUS_DONE
        else:
            self.status = STATUS_ERROR | (cause << 4)
            self.err_desc = last_address
            self.raise_event(IRQ_DMA_ERROR, cycle)
        self.lists.append({"cycle": cycle, "head": self.head, "cause": cause, "descriptors": completed})
        self.nominal_end = cycle + NOMINAL_START + NOMINAL_PER_DESCRIPTOR * (completed + 1) + NOMINAL_PER_ROW * rows_moved

    def transfer(self, descriptor, cycle):
        bank = descriptor.bank
        if self.ownership.owner(bank, cycle + 1) != xbar.DMA:
            return CAUSE_BANK
        for taken_bank, when in self.ownership.taken_from:
            if taken_bank == bank and when > cycle:
                raise DmaModelError(f"bank {bank} is taken from the DMA at cycle {when} while a list may run")
        for row in range(descriptor.rows):
            system = descriptor.system + ROW_BYTES * row
            offset = descriptor.offset + SAMPLES_PER_ROW * row
            if descriptor.direction == LOAD:
                response = self.memory.error(system)
                if response != RESP_OKAY:
                    return CAUSE_SLVERR if response == RESP_SLVERR else CAUSE_DECERR
                value = self.memory.row(system)
                for sample in range(SAMPLES_PER_ROW):
                    self.banks.write(bank, offset + sample, (value >> (32 * sample)) & MASK32)
                self.banks.count(bank, SAMPLES_PER_ROW, cycle + 1, True)
            else:
                if self.memory.error(system) != RESP_OKAY:
                    raise DmaModelError(f"write error at {system:#010x}: rows still owed are timing dependent")
                value = 0
                for sample in range(SAMPLES_PER_ROW):
                    if not self.banks.known(bank, offset + sample):
                        raise DmaModelError(f"SAVE of bank {bank} offset {offset + sample}, never written")
                    value |= self.banks.read(bank, offset + sample) << (32 * sample)
                self.memory.write_row(system, value)
                self.banks.count(bank, SAMPLES_PER_ROW, cycle + 1, False)
        return CAUSE_NONE

    # ------------------------------------------------------------------------
    # Busy window
    # ------------------------------------------------------------------------

    def busy(self, cycle, probe=True):
        if self.start_cycle is None or cycle <= self.start_cycle:
            return False
        if self.end_cycle is not None:
            return cycle < self.end_cycle
        measured = self.busy_probe(cycle) if probe and self.busy_probe else None
        if measured is None:
            measured = cycle < self.nominal_end
        if not measured:
            self.end_cycle = cycle
        return measured

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------

    def read(self, address, cycle):
        offset = self.offset(address)
        if offset == DMA_CTRL:
            return True, 0
        if offset == DMA_HEAD:
            return True, self.head
        if offset == DMA_STATUS:
            if self.busy(cycle):
                return True, STATUS_BUSY
            return True, self.status
        if offset == DMA_CUR_DESC:
            return True, self.cur_desc
        if offset == DMA_ERR_DESC:
            return True, self.err_desc
        if offset == DMA_DONE_COUNT:
            return True, self.done_count if not self.busy(cycle, probe=False) else 0
        return False, 0

    def write(self, address, value, cycle):
        offset = self.offset(address)
        if offset == DMA_CTRL:
            if value & 2:
                raise DmaModelError("ABORT depends on DMA timing")
            if value & 1 and not self.busy(cycle, probe=False):
                self.before_start(cycle)
                self.start_cycle = cycle
                self.end_cycle = None
                self.status = 0
                self.run_list(cycle)
            return True
        if offset == DMA_HEAD:
            self.head = value & ~0xF & MASK32
            return True
        return offset in (DMA_STATUS, DMA_CUR_DESC, DMA_ERR_DESC, DMA_DONE_COUNT)
