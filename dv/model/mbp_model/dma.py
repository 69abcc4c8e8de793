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
# AXI event log
# ============================================================================


class AxiLog:
    """Port handshakes and idle cycles that the testbench logs, in controller cycles.

    Lines are ``ar CYCLE ADDRESS LEN PRESENTED``, ``r CYCLE RESP LAST``,
    ``aw CYCLE ADDRESS LEN PRESENTED``, ``w CYCLE STROBES LAST``, ``b CYCLE
    RESP`` and ``idle CYCLE``, addresses and strobes in hex. PRESENTED is
    the first cycle with the request valid.
    """

    FIELDS = {"ar": 4, "r": 3, "aw": 4, "w": 3, "b": 2, "idle": 1}

    def __init__(self, path):
        self.events = []
        with open(path, encoding="ascii") as log:
            for line_number, line in enumerate(log, start=1):
                fields = line.split()
                if not fields:
                    continue
                kind = fields[0]
                if self.FIELDS.get(kind) != len(fields) - 1:
                    raise ValueError(f"{path}:{line_number}: cannot read {line.strip()!r}")
                cycle = int(fields[1])
                if kind in ("ar", "aw"):
                    values = (int(fields[2], 16), int(fields[3]), int(fields[4]))
                elif kind == "w":
                    values = (int(fields[2], 16), int(fields[3]))
                else:
                    values = tuple(int(field) for field in fields[2:])
                self.events.append((cycle, kind) + values)

    def idle_after(self, cycle):
        """First idle cycle after cycle, or None."""
        for event in self.events:
            if event[1] == "idle" and event[0] > cycle:
                return event[0]
        return None

    def between(self, first, last):
        return [event for event in self.events if first < event[0] <= last]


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
        self.axi_log = None
        self.abort_delay = 0
        self.undo = []
        self.mismatches = []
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
        self.undo = []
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

        if self.axi_log is not None:
            self.end_cycle = self.axi_log.idle_after(cycle)
            if self.end_cycle is None:
                raise DmaModelError(f"no idle cycle logged after the START in cycle {cycle}")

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
        if self.axi_log is not None and cause == CAUSE_ABORT:
            self.replay_abort(cycle)
            return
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

    # ------------------------------------------------------------------------
    # Abort against the AXI event log
    # ------------------------------------------------------------------------

    def replay_abort(self, cycle):
        """Apply an abort written in cycle from the logged handshakes of the list.

        Read beats taken before cycle + abort_delay reach their bank and W
        beats sent before it carry data. A LOAD descriptor has completed when
        its last beat came 2 cycles before that, and a SAVE descriptor when
        its last B response came before it.
        """
        cutoff = cycle + self.abort_delay
        events = self.axi_log.between(self.start_cycle, self.end_cycle)
        addresses = {item.address for item in self.walk}
        reads, writes = [], []
        beats = {id(item): {} for item in self.walk}
        responses = {id(item): [] for item in self.walk}
        first_burst = {}

        def owner(address, direction, when):
            for item in self.walk:
                if item.direction == direction and item.system <= address < item.system + ROW_BYTES * item.rows:
                    return item
            raise DmaModelError(f"burst at {address:#010x} in cycle {when} belongs to no descriptor of the list")

        for event in events:
            kind, when = event[1], event[0]
            if kind in ("ar", "aw") and event[4] >= cycle + 2:
                self.mismatches.append(f"{kind.upper()} request at {event[2]:#010x} presented in cycle {event[4]}, "
                                       f"after the abort of cycle {cycle}")
            if kind in ("r", "b") and when >= self.end_cycle:
                self.mismatches.append(f"{kind.upper()} response in cycle {when}, when the list had ended in cycle {self.end_cycle}")
            if kind == "ar":
                address, length = event[2], event[3]
                if address in addresses and length == 0:
                    reads.append([None, 0, 1])
                    continue
                item = owner(address, LOAD, when)
                first_burst.setdefault(id(item), (when, item))
                reads.append([item, (address - item.system) // ROW_BYTES, length + 1])
            elif kind == "aw":
                address, length = event[2], event[3]
                item = owner(address, SAVE, when)
                first_burst.setdefault(id(item), (when, item))
                writes.append([item, (address - item.system) // ROW_BYTES, length + 1, []])
            elif kind == "r":
                if not reads:
                    raise DmaModelError(f"read beat in cycle {when} without a burst")
                burst = reads[0]
                if event[2] != RESP_OKAY and when < cutoff:
                    raise DmaModelError(f"read error in cycle {when}, before the abort of cycle {cycle} took effect")
                if burst[0] is not None:
                    beats[id(burst[0])][burst[1]] = (when, event[2])
                burst[1] += 1
                burst[2] -= 1
                if burst[2] == 0:
                    reads.pop(0)
            elif kind == "w":
                burst = next((burst for burst in writes if burst[2] > 0), None)
                if burst is None:
                    raise DmaModelError(f"W beat in cycle {when} without a burst")
                row = burst[1] + len(burst[3])
                burst[3].append(row)
                burst[2] -= 1
                beats[id(burst[0])][row] = (when, event[2])
                if when >= cutoff and event[2]:
                    self.mismatches.append(f"W beat of row {row} of descriptor {burst[0].address:#010x} in cycle {when} "
                                           f"has strobes {event[2]:04x} after the abort of cycle {cycle}")
                if when < cutoff and event[2] != 0xFFFF:
                    self.mismatches.append(f"W beat of row {row} of descriptor {burst[0].address:#010x} in cycle {when} "
                                           f"has strobes {event[2]:04x} before the abort took effect")
            elif kind == "b":
                if not writes:
                    raise DmaModelError(f"write response in cycle {when} without a burst")
                burst = writes.pop(0)
                if event[2] != RESP_OKAY and when < cutoff:
                    raise DmaModelError(f"write error in cycle {when}, before the abort of cycle {cycle} took effect")
                responses[id(burst[0])].append((when, event[2], burst[3]))

        # Rows that reached their bank or system memory
        landed = {}
        for item in self.walk:
            if item.direction == LOAD:
                landed[id(item)] = {row for row, (when, resp) in beats[id(item)].items() if when < cutoff and resp == RESP_OKAY}
            else:
                rows = set()
                for _, resp, burst_rows in responses[id(item)]:
                    if resp == RESP_OKAY:
                        rows.update(row for row in burst_rows if beats[id(item)][row][0] < cutoff)
                landed[id(item)] = rows

        done = 0
        for item in self.walk:
            if len(landed[id(item)]) != item.rows:
                break
            if item.direction == LOAD:
                last = max(when for when, _ in beats[id(item)].values())
                if last >= cutoff - 2:
                    break
            else:
                if max(when for when, _, _ in responses[id(item)]) >= cutoff:
                    break
            done += 1
        if done == len(self.walk):
            raise DmaModelError(f"ABORT in cycle {cycle} after every descriptor of the list completed")
        if any(item.interrupt for item in self.walk[done:]):
            raise DmaModelError(f"ABORT in cycle {cycle}: DMA_DONE of a descriptor that did not complete is outside the model")

        # Undo the rows that did not land, latest first
        for item, undo in reversed(self.undo):
            for row, old in reversed(undo):
                if row in landed[id(item)]:
                    continue
                if item.direction == LOAD:
                    for sample, word in enumerate(old):
                        self.banks.words[item.bank][item.offset + SAMPLES_PER_ROW * row + sample] = word
                elif old is None:
                    self.memory.rows.pop(item.system // ROW_BYTES + row, None)
                else:
                    self.memory.rows[item.system // ROW_BYTES + row] = old

        previous_cur_desc = self.busy_values[DMA_CUR_DESC][0]
        previous_err_desc = self.busy_values[DMA_ERR_DESC][0]
        if first_burst:
            self.cur_desc = max(first_burst.values(), key=lambda entry: entry[0])[1].address
        else:
            self.cur_desc = previous_cur_desc
        if self.status & STATUS_DONE:
            self.raise_event(IRQ_DMA_ERROR, cycle)
        self.stopping = True
        self.status = STATUS_ERROR | (CAUSE_ABORT << 4)
        self.err_desc = self.walk[done].address
        self.done_count = done
        self.idle_values = {}
        self.busy_values = {
            DMA_STATUS: [STATUS_BUSY, STATUS_BUSY | (CAUSE_ABORT << 4)],
            DMA_CUR_DESC: [previous_cur_desc] + [item.address for item in self.walk],
            DMA_ERR_DESC: [previous_err_desc, self.err_desc],
            DMA_DONE_COUNT: list(range(done + 1)),
        }
        # Kind of cut, for the test's expectations
        cut = self.walk[done]
        started = id(cut) in first_burst and first_burst[id(cut)][0] < cycle
        dropped = any(when >= cutoff for when, _ in beats[id(cut)].values())
        self.lists[-1].update({"cause": CAUSE_ABORT, "descriptors": done, "abort": cycle,
                               "landed": sum(len(rows) for rows in landed.values()),
                               "in_flight": started and dropped, "between": done > 0 and not started})

    def bank_taken(self, bank, effective):
        if self.start_cycle is None or effective <= self.start_cycle or self.end_cycle is not None:
            return
        if any(item.bank == bank for item in self.walk):
            self.stop_early(effective, CAUSE_BANK, f"bank {bank} taken from the DMA")

    def transfer(self, descriptor, cycle):
        bank = descriptor.bank
        if self.ownership.owner(bank, cycle + 1) != xbar.DMA:
            return CAUSE_BANK
        undo = []
        self.undo.append((descriptor, undo))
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
                undo.append((row, [self.banks.words[bank][offset + sample] for sample in range(SAMPLES_PER_ROW)]))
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
                undo.append((row, self.memory.rows.get(system // ROW_BYTES)))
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
            running = (
                self.start_cycle is not None
                and cycle > self.start_cycle
                and (self.end_cycle is None or cycle < self.end_cycle)
            )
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
