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
    def __init__(self, memory, ownership, banks, before_start=None, load_probe=None, raise_event=None):
        self.memory = memory
        self.raise_event = raise_event or (lambda bit, cycle: None)
        self.ownership = ownership
        self.banks = banks
        self.before_start = before_start or (lambda cycle: None)
        self.load_probe = load_probe
        self.head = 0
        self.status = 0
        self.cur_desc = 0
        self.err_desc = 0
        self.done_count = 0
        self.start_cycle = None
        self.nominal_end = None
        self.end_cycle = None
        self.lists = []
        self.walk = []
        self.stopping = False
        self.busy_values = {}
        self.idle_values = {}
        self.write_responses = None
        self.responses_used = 0
        ownership.on_take = self.bank_taken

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
        done = None

        previous_cur_desc, previous_err_desc = self.cur_desc, self.err_desc
        self.walk = []
        issued = None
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
            if cause != CAUSE_BANK:
                issued = address
                self.walk.append(descriptor)
            if cause != CAUSE_NONE:
                data_error = cause in (CAUSE_SLVERR, CAUSE_DECERR)
                break
            completed += 1
            rows_moved += descriptor.rows
            done = self.measured_completion(descriptor)
            if descriptor.interrupt:
                self.raise_event(IRQ_DMA_DONE, cycle if done is None else done + 1)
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
        # DMA_CUR_DESC follows the last descriptor that issued a data burst.
        # Behind a read error the next ones of the list may have issued theirs.
        if issued is not None:
            self.cur_desc = issued
        self.done_count = completed
        if cause == CAUSE_NONE:
            self.status = STATUS_DONE
        else:
            self.status = STATUS_ERROR | (cause << 4)
            self.err_desc = last_address
            self.raise_event(IRQ_DMA_ERROR, cycle)
        self.lists.append({"cycle": cycle, "head": self.head, "cause": cause, "descriptors": completed})
        self.nominal_end = cycle + NOMINAL_START + NOMINAL_PER_DESCRIPTOR * (completed + 1) + NOMINAL_PER_ROW * rows_moved
        if done is not None and cause == CAUSE_NONE:
            self.nominal_end = done + 2

        followers = self.followers(last_address) if data_error else []
        self.idle_values = {DMA_CUR_DESC: [self.cur_desc] + followers} if followers else {}
        self.busy_values = {
            DMA_STATUS: [STATUS_BUSY, STATUS_BUSY | (self.status & ~7)],
            DMA_CUR_DESC: [previous_cur_desc] + [item.address for item in self.walk] + followers,
            DMA_ERR_DESC: [previous_err_desc, self.err_desc],
            DMA_DONE_COUNT: list(range(completed + 1)),
        }

    def measured_completion(self, descriptor):
        """Cycle of the last write response of a SAVE descriptor, from the measured responses.

        The DMA's progress is outside the model, so a test that needs the
        DMA_DONE cycle gives the testbench's write response cycles, in order.
        """
        if self.write_responses is None or descriptor.direction != SAVE:
            return None
        bursts = 0
        address = descriptor.system
        rows = descriptor.rows
        while rows:
            room = (4096 - address % 4096) // ROW_BYTES
            beats = min(rows, 16, room)
            bursts += 1
            rows -= beats
            address += beats * ROW_BYTES
        self.responses_used += bursts
        if self.responses_used > len(self.write_responses):
            return None
        return self.write_responses[self.responses_used - 1]

    def followers(self, address):
        """Good descriptors after address that the prefetch may have started."""
        addresses = []
        for _ in range(2):
            if self.memory.error(address) != RESP_OKAY:
                break
            descriptor = Descriptor(address, self.memory.row(address))
            if descriptor.last or self.memory.error(descriptor.next) != RESP_OKAY:
                break
            address = descriptor.next
            if (address // ROW_BYTES) not in self.memory.rows or Descriptor(address, self.memory.row(address)).bad():
                break
            addresses.append(address)
        return addresses

    # ------------------------------------------------------------------------
    # Stops that depend on the DMA's progress
    # ------------------------------------------------------------------------

    def certainly_incomplete(self, cycle):
        """True when the first descriptor of the running list cannot have completed by cycle.

        A descriptor of R rows needs at least R cycles, one row a cycle.
        """
        if not self.walk or self.stopping or self.end_cycle is not None:
            return False
        return cycle < self.start_cycle + self.walk[0].rows

    def stop_early(self, cycle, cause, what):
        if not self.certainly_incomplete(cycle):
            raise DmaModelError(f"{what} in cycle {cycle}: the list at {self.head:#010x} may have completed")
        if any(item.direction == SAVE or item.interrupt for item in self.walk):
            raise DmaModelError(f"{what} in cycle {cycle}: only LOAD lists without interrupt flags are modeled")
        for item in self.walk:
            for offset in range(item.offset, item.offset + SAMPLES_PER_ROW * item.rows):
                self.banks.write(item.bank, offset, None)
                self.banks.generators[item.bank] = None
        if self.status & STATUS_DONE:
            self.raise_event(IRQ_DMA_ERROR, cycle)
        self.stopping = True
        self.status = STATUS_ERROR | (cause << 4)
        self.err_desc = self.walk[0].address
        self.done_count = 0
        addresses = [item.address for item in self.walk]
        self.idle_values = {DMA_CUR_DESC: [self.busy_values[DMA_CUR_DESC][0]] + addresses}
        self.busy_values = {
            DMA_STATUS: [STATUS_BUSY, STATUS_BUSY | (cause << 4)],
            DMA_CUR_DESC: self.idle_values[DMA_CUR_DESC],
            DMA_ERR_DESC: [self.busy_values[DMA_ERR_DESC][0], self.err_desc],
            DMA_DONE_COUNT: [0],
        }
        self.lists[-1].update({"cause": cause, "descriptors": 0})

    def bank_taken(self, bank, effective):
        if self.start_cycle is None or effective <= self.start_cycle or self.end_cycle is not None:
            return
        if any(item.bank == bank for item in self.walk):
            self.stop_early(effective, CAUSE_BANK, f"bank {bank} taken from the DMA")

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
                    self.banks.generators[bank] = None
                self.banks.count(bank, SAMPLES_PER_ROW, cycle + 1, True)
            else:
                if self.memory.error(system) != RESP_OKAY:
                    raise DmaModelError(f"write error at {system:#010x}: rows still owed are timing dependent")
                value = 0
                for sample in range(SAMPLES_PER_ROW):
                    if not self.banks.known(bank, offset + sample):
                        raise DmaModelError(f"SAVE of bank {bank} offset {offset + sample}, never written")
                    value |= self.banks.read(bank, offset + sample) << (32 * sample)
                    self.banks.generators[bank] = None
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
        value = self.load_probe(cycle) if probe and self.load_probe else None
        if value is not None:
            measured = bool(value & STATUS_BUSY)
        else:
            measured = cycle < self.nominal_end
        if not measured:
            self.end_cycle = cycle
        return measured

    def measured(self, cycle, values):
        """Measured value of a register that the DMA's progress decides, when it is one of values."""
        value = self.load_probe(cycle) if self.load_probe else None
        return value if value in values else values[0]

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------

    def read(self, address, cycle):
        offset = self.offset(address)
        if offset == DMA_CTRL:
            return True, 0
        if offset == DMA_HEAD:
            return True, self.head
        if offset not in (DMA_STATUS, DMA_CUR_DESC, DMA_ERR_DESC, DMA_DONE_COUNT):
            return False, 0
        busy = self.busy(cycle, probe=offset == DMA_STATUS)
        values = self.busy_values if busy else self.idle_values
        if offset in values:
            return True, self.measured(cycle, values[offset])
        if offset == DMA_STATUS:
            return True, self.status
        if offset == DMA_CUR_DESC:
            return True, self.cur_desc
        if offset == DMA_ERR_DESC:
            return True, self.err_desc
        return True, self.done_count

    def write(self, address, value, cycle):
        offset = self.offset(address)
        if offset == DMA_CTRL:
            if value & 3 == 3:
                raise DmaModelError("a DMA_CTRL write with START and ABORT is outside the model")
            # ABORT is ignored while idle or stopping
            running = self.start_cycle is not None and self.end_cycle is None and cycle > self.start_cycle
            if value & 2 and running and not self.stopping:
                self.stop_early(cycle, CAUSE_ABORT, "ABORT")
            if value & 1 and not self.busy(cycle, probe=False):
                self.before_start(cycle)
                self.start_cycle = cycle
                self.end_cycle = None
                self.stopping = False
                self.status = 0
                self.run_list(cycle)
            return True
        if offset == DMA_HEAD:
            self.head = value & ~0xF & MASK32
            return True
        return offset in (DMA_STATUS, DMA_CUR_DESC, DMA_ERR_DESC, DMA_DONE_COUNT)
