# ============================================================================
# vseq.py  ALU cluster queue, start rule, step timing and faults
# ============================================================================

import dataclasses
from dataclasses import dataclass, field
from fractions import Fraction

from . import calu, xbar
from .iss import MASK32, PAGE_BYTES, REG_BASE, VCLASS_CFG, RegisterDevice
from .scenario import QUEUE_DEPTH, ClusterPort

# ============================================================================
# Pipeline depths of the ALU cluster
# ============================================================================

READ_OFFSET = 1
ENTER_DELAY = 1
DATA_DELAY = 3
UPDATE_OFFSET = 6
ELEMENT_STORE_OFFSET = 7
DUMP_STORE_OFFSET = 10
REFUSAL_REPORT = 2

RATES = [Fraction(4), Fraction(2), Fraction(1), Fraction(1, 2), Fraction(1, 4), Fraction(1, 8), Fraction(1, 16)]

CFG_A0, CFG_A1, CFG_B0, CFG_B1, CFG_S0, CFG_S1, CFG_POST, CFG_CODE, CFG_CTXBASE = range(9)
ALU_CFG_COUNT = 9

CSRC_INSTR, CSRC_CTX, CSRC_CTXB, CSRC_COMP = range(4)
CONJUGATE = 1 << 31

CAUSE_REFUSED = 1
CAUSE_CONFIG = 2

VALU_PAGE = 4
VSEQ_STATUS = 0x000
VSEQ_FAULT_PC = 0x004
VSEQ_CTRL = 0x008
VSEQ_RETIRED = 0x00C
VSEQ_ACC_OVF = 0x010


class UnsupportedError(Exception):
    """An operation that needs a part of the block outside the model."""


# ============================================================================
# Operation plan
# ============================================================================


@dataclass
class Access:
    cycle: int
    port: str
    bank: int
    elements: list
    kind: str
    step: int = 0


@dataclass
class Operation:
    entry: object
    index: int
    config: list
    start: int = None
    op: int = 0
    load_mode: int = 0
    code_source: int = 0
    clear: bool = False
    length: int = 0
    operand: int = 0
    streams: dict = field(default_factory=dict)
    config_error: str = None
    rate: Fraction = Fraction(1)
    per_step: int = 1
    interval: int = 1
    steps: int = 0
    reads: list = field(default_factory=list)
    stores: list = field(default_factory=list)
    dumps: list = field(default_factory=list)
    updates: list = field(default_factory=list)
    retire: int = None
    finished: bool = False
    dropped_at: int = None
    cut: int = None
    faulting: bool = False
    refused: tuple = None
    planned_end: tuple = None
    store_slots: list = field(default_factory=list)
    held_behind: int = None

    @property
    def is_config(self):
        return self.entry.vclass == VCLASS_CFG

    def presented(self, accesses):
        """Accesses that reach the port; a fault presents nothing after its cycle."""
        return [access for access in accesses if self.cut is None or access.cycle <= self.cut]

    def last_read(self):
        return max((access.cycle for access in self.presented(self.reads)), default=self.start)

    def presented_slots(self):
        """Cycles in which the operation holds its S bank and the S port, with or without a store."""
        return [cycle for cycle in self.store_slots if self.cut is None or cycle <= self.cut]

    def last_access(self, bank):
        cycles = [access.cycle for access in self.presented(self.reads + self.stores) if access.bank == bank]
        if self.store_slots and self.streams["S"].bank == bank:
            cycles += self.presented_slots()
        return max(cycles, default=None)

    def last_planned(self):
        """Cycle of the last planned access, kept because the plan of a long operation is large."""
        key = (self.start, len(self.reads), len(self.stores))
        if self.planned_end is None or self.planned_end[0] != key:
            cycles = [access.cycle for access in self.reads + self.stores] + [self.start]
            self.planned_end = (key, max(cycles))
        return self.planned_end[1]

    def last_store(self):
        cycles = [access.cycle for access in self.presented(self.stores)] + self.presented_slots()
        return max(cycles, default=None)

    def first_store(self):
        return min([access.cycle for access in self.stores] + self.store_slots, default=None)


def allowed_rate(rates):
    return min(rates) if rates else Fraction(4)


def plan(operation, start):
    """Place every step, store and accumulator update of an operation starting in cycle start."""
    operation.start = start
    if operation.config_error:
        return
    op = operation.op
    mode = operation.load_mode
    streams = operation.streams
    post = operation.config[CFG_POST]
    period = post & 0x1FFF

    # Element rate
    if mode == calu.LOAD_BCAST:
        rate = Fraction(1)
        store_rate = Fraction(streams["S"].rate()) if "S" in streams else None
    else:
        element_streams = ["A", "B"] if op == calu.OP_CORR else ["A", "B", "S"]
        limit = allowed_rate([Fraction(streams[name].rate()) for name in element_streams if name in streams])
        store_rate = Fraction(streams["S"].rate()) if "S" in streams else None
        rate = None
        for candidate in RATES:
            if candidate > limit:
                continue
            if op == calu.OP_CORR and period > 0:
                per_step = int(max(candidate, 1))
                results = 8 if mode == calu.LOAD_ONE else 16
                if period % per_step or candidate * results / period > store_rate:
                    continue
            rate = candidate
            break
        if rate is None:
            raise UnsupportedError(f"no element rate meets the dump period {period}")
    operation.rate = rate
    per_step = int(max(rate, 1))
    interval = 1 if rate >= 1 else int(1 / rate)
    operation.per_step, operation.interval = per_step, interval
    length = operation.length
    operation.steps = -(-length // per_step)

    # Read steps and element results
    for step in range(operation.steps):
        first = step * per_step
        elements = list(range(first, min(length, first + per_step)))
        presented = start + READ_OFFSET + step * interval
        for name in ("A", "B"):
            if name in streams:
                operation.reads.append(Access(presented, name, streams[name].bank, elements, "read", step))
        if op == calu.OP_CORR:
            operation.updates.append((start + UPDATE_OFFSET + step * interval, step, elements))
        elif "S" in streams:
            operation.stores.append(
                Access(start + ELEMENT_STORE_OFFSET + step * interval, "S", streams["S"].bank, elements, "element", step)
            )

    # Dumps
    if op == calu.OP_CORR and period > 0 and "S" in streams:
        per_cycle = int(store_rate)
        results = 16 if mode == calu.LOAD_TWO else 8
        dump_points = []
        if mode == calu.LOAD_BCAST:
            for n in range(length):
                for index in range(calu.ACCUMULATORS):
                    lag = n - 6 - 8 * index
                    if lag > 0 and lag % period == 0:
                        dump_points.append((n, index))
        else:
            dump_points = [(n, None) for n in range(length) if (n + 1) % period == 0]
        next_element = 0
        for n, index in dump_points:
            step = n // per_step
            first_cycle = start + DUMP_STORE_OFFSET + step * interval
            operation.dumps.append((n, index, first_cycle))
            for chunk in range(0, results, per_cycle):
                count = min(per_cycle, results - chunk)
                elements = list(range(next_element, next_element + count))
                next_element += count
                operation.stores.append(
                    Access(first_cycle + chunk // per_cycle, "S", streams["S"].bank, elements, "dump", len(operation.dumps) - 1)
                )

    # Retire cycle
    ends = [access.cycle + ENTER_DELAY for access in operation.stores]
    ends += [cycle for cycle, _, _ in operation.updates]
    operation.retire = max(ends) if ends else operation.last_read() + DATA_DELAY


# ============================================================================
# ALU cluster
# ============================================================================


class AluCluster(ClusterPort):
    OWNER = xbar.ALU
    CFG_COUNT = ALU_CFG_COUNT
    OVERFLOW_MASK = 0xFF
    FAULT_EVENT = 0

    def __init__(self, ownership, banks, raise_event=None, codegen=None):
        self.ownership = ownership
        self.banks = banks
        self.raise_event = raise_event
        self.codegen = codegen
        self.peers = []
        self.finishing = False
        self.operations = []
        self.accumulators = calu.Accumulators()
        self.overflow_events = []
        self.overflow_clears = []
        self.faults = []
        self.finished_upto = 0
        self.retires = []
        self.status_reads = set()
        self.config_cache = (0, 0, [0] * self.CFG_COUNT)

    # ------------------------------------------------------------------------
    # Push and start
    # ------------------------------------------------------------------------

    def configuration(self):
        """Configuration registers after every write that was not dropped by a fault.

        Only a new fault can drop an entry that an earlier call has seen, so
        the registers are kept from call to call until the next fault.
        """
        seen, faults, config = self.config_cache
        if faults != len(self.faults):
            seen, config = 0, [0] * self.CFG_COUNT
        config = list(config)
        for item in self.operations[seen:]:
            if item.is_config and item.dropped_at is None:
                config[item.entry.func] = item.entry.rs1_value & MASK32
        self.config_cache = (len(self.operations), len(self.faults), config)
        return list(config)

    def push(self, entry):
        operation = Operation(entry, len(self.operations), self.configuration())
        earlier = [item for item in self.operations if item.dropped_at is None]
        previous_start = max((item.start for item in earlier), default=-1)
        earliest = max(entry.cycle + 1, previous_start + 1)

        if operation.is_config:
            operation.start = earliest
            operation.finished = True
        else:
            self.decode(operation)
            operations = [item for item in earlier if not item.is_config]
            start = earliest
            if operations:
                start = max(start, self.previous_end(operations[-1], operation) + 1)
            # Finished operations made all their accesses before this push
            recent = [item for item in self.operations[self.finished_upto:] if item.dropped_at is None and not item.is_config]
            if not operation.config_error:
                start = self.start_rule(operation, recent, start)
                start = self.retire_order(operation, recent, start)
            self.plan(operation, start)
        self.operations.append(operation)
        entry.start = operation.start

        # A fault in the push cycle or up to the start drops the entry
        for fault in self.faults:
            if entry.cycle <= fault["cut"] <= operation.start:
                operation.dropped_at = fault["cut"]
                entry.start = None
                return
        if operation.is_config:
            return
        if operation.config_error:
            operation.faulting = True
            self.add_fault(operation, operation.start, operation.start + 1, CAUSE_CONFIG)

    def decode(self, operation):
        entry = operation.entry
        config = operation.config
        operation.op = entry.func
        operation.load_mode = entry.mods & 3
        operation.code_source = (entry.mods >> 2) & 3
        operation.clear = bool(entry.mods & 0x10)
        operation.length = entry.rs1_value
        operation.operand = entry.rs2_value
        if operation.code_source != CSRC_INSTR and self.codegen is None:
            raise UnsupportedError(f"code source at {entry.pc:#x} needs the code generator model")

        op, mode = operation.op, operation.load_mode
        names = ["A"]
        if mode in (calu.LOAD_TWO, calu.LOAD_OPND):
            names.append("B")
        period = config[CFG_POST] & 0x1FFF
        if op in (calu.OP_DESCR, calu.OP_THR) or mode == calu.LOAD_OPND or (op == calu.OP_CORR and period > 0):
            names.append("S")
        words = {"A": (CFG_A0, CFG_A1), "B": (CFG_B0, CFG_B1), "S": (CFG_S0, CFG_S1)}
        for name in names:
            first, second = words[name]
            operation.streams[name] = xbar.Stream(config[first], config[second])

        try:
            for stream in operation.streams.values():
                stream.check()
            banks = [stream.bank for stream in operation.streams.values()]
            if len(set(banks)) != len(banks):
                raise xbar.DescriptorError("two streams on one bank")
            if period > 4096:
                raise xbar.DescriptorError("dump period above 4096")
            if mode == calu.LOAD_BCAST and (period % 8 or period < 64):
                raise xbar.DescriptorError("broadcast dump period")
        except xbar.DescriptorError as error:
            operation.config_error = str(error)

    def plan(self, operation, start):
        plan(operation, start)

    @staticmethod
    def previous_end(previous, operation):
        """Cycle of the previous operation's last read step, which rule 1 waits for."""
        return previous.last_read()

    def retire_order(self, operation, earlier, start):
        """Start that keeps retires in program order; every ALU operation has the same depth."""
        return start

    def start_rule(self, operation, earlier, start):
        """Earliest start cycle from start on that meets rules 2 to 4."""
        trial = dataclasses.replace(operation, reads=[], stores=[], dumps=[], updates=[], store_slots=[], start=None)
        self.plan(trial, 0)
        first_store = trial.first_store()
        read_banks = {stream.bank for name, stream in operation.streams.items() if name != "S"}

        for item in earlier:
            for bank in read_banks:
                last = item.last_access(bank)
                if last is not None:
                    start = max(start, last)
            if first_store is not None:
                last = item.last_access(operation.streams["S"].bank)
                if last is not None:
                    start = max(start, last + 1 - first_store)
                last = item.last_store()
                if last is not None:
                    start = max(start, last + 1 - first_store)
        return start

    # ------------------------------------------------------------------------
    # Faults
    # ------------------------------------------------------------------------

    def add_fault(self, operation, cut, visible, cause):
        self.faults.append({"cut": cut, "visible": visible, "cause": cause, "pc": operation.entry.pc, "cleared": None})
        if self.raise_event:
            self.raise_event(self.FAULT_EVENT, visible)
        # An entry due to start in F is emptied with the queue as well, because
        # only the operation whose configuration error is the fault starts in F.
        for item in self.operations:
            if item.dropped_at is None and item.start is not None and item.start >= cut and item is not operation:
                item.dropped_at = cut
                item.entry.start = None
            elif item.dropped_at is None and not item.finished and not item.is_config:
                item.cut = cut if item.cut is None else min(item.cut, cut)
        operation.cut = cut

    def refusal(self, operation, bound):
        """First refused step presented up to bound, or None."""
        cached = operation.refused
        if cached is None or cached[0] != self.ownership.version:
            first = None
            for access in operation.reads + operation.stores:
                if self.ownership.owner(access.bank, access.cycle + ENTER_DELAY) != self.OWNER:
                    if first is None or access.cycle < first:
                        first = access.cycle
            cached = operation.refused = (self.ownership.version, first)
        first = cached[1]
        return first if first is not None and first <= bound else None

    def resolve(self, cycle):
        """Decide every refusal that the controller could see by cycle.

        Steps presented up to cycle - 1 enter their banks by cycle, and no
        ownership command made later can take effect that early.
        """
        bound = cycle - 1
        candidates = []
        for operation in self.operations[self.finished_upto:]:
            if operation.is_config or operation.finished or operation.dropped_at is not None:
                continue
            if operation.cut is not None or operation.config_error:
                continue
            refused = self.refusal(operation, bound)
            if refused is not None:
                candidates.append((refused, operation))
        if candidates:
            refused, operation = min(candidates, key=lambda item: item[0])
            operation.faulting = True
            self.add_fault(operation, refused + REFUSAL_REPORT, refused + REFUSAL_REPORT + 1, CAUSE_REFUSED)
        self.finish(bound)

    def fault_at(self, cycle):
        for fault in self.faults:
            if fault["visible"] <= cycle and (fault["cleared"] is None or cycle < fault["cleared"]):
                return fault
        return None

    def faulted(self, cycle):
        self.resolve(cycle)
        return self.fault_at(cycle) is not None

    def full(self, cycle):
        self.resolve(cycle)
        return self.level(cycle) >= QUEUE_DEPTH

    def level(self, cycle):
        """Entries in the queue in cycle.

        Starts of entries that no fault dropped rise strictly, and a dropped
        entry leaves before the next start, so the search stops at the first
        such start before cycle.
        """
        count = 0
        for operation in reversed(self.operations):
            pushed = operation.entry.cycle
            end = operation.start if operation.dropped_at is None else min(operation.start, operation.dropped_at)
            if pushed < cycle <= end:
                count += 1
            if operation.dropped_at is None and operation.start < cycle:
                break
        return count

    def next_change(self, cycle):
        visible = [fault["visible"] for fault in self.faults if fault["visible"] > cycle]
        for operation in self.operations[self.finished_upto:]:
            if operation.is_config or operation.finished or operation.dropped_at is not None:
                continue
            refused = self.refusal(operation, 1 << 60)
            if refused is not None and refused + REFUSAL_REPORT + 1 > cycle:
                visible.append(refused + REFUSAL_REPORT + 1)
        return min(visible) if visible else None

    def clear_fault(self, cycle):
        """CLEAR written in cycle; it acts in max(cycle + 1, q + 4), q the last read step up to F."""
        self.resolve(cycle)
        for fault in self.faults:
            if fault["cleared"] is not None or fault["cut"] >= cycle:
                continue
            reads = [
                access.cycle
                for operation in self.operations
                if not operation.is_config and operation.dropped_at is None
                for access in operation.reads
                if access.cycle <= fault["cut"]
            ]
            fault["cleared"] = max(cycle + 1, max(reads, default=cycle - 3) + 4)

    # ------------------------------------------------------------------------
    # Data path
    # ------------------------------------------------------------------------

    def finish(self, bound, final=False):
        """Compute the data of settled operations in order; bound is the last settled step cycle.

        The other cluster first completes the operations that ended before
        this one's first read, so data handed over between clusters is seen.
        """
        if self.finishing:
            return
        self.finishing = True
        try:
            self.finish_settled(bound, final)
        finally:
            self.finishing = False

    def finish_settled(self, bound, final):
        for operation in self.operations[self.finished_upto:]:
            if operation.finished or operation.is_config:
                if self.operations[self.finished_upto] is operation:
                    self.finished_upto += 1
                continue
            if operation.dropped_at is not None:
                operation.finished = True
                if self.operations[self.finished_upto] is operation:
                    self.finished_upto += 1
                continue
            # A fault found later has F >= bound + 2 (a configuration error)
            # and can still keep an operation from retiring up to F + 1.
            last = operation.last_planned()
            if not final and operation.cut is None and (last > bound or operation.retire > bound + 3):
                return
            # A cut known ahead of time (a later configuration error) leaves
            # context steps that a CGEN write made before the cut still changes.
            if not final and operation.code_source != CSRC_INSTR and min(last, operation.cut or last) > bound:
                return
            if not operation.config_error:
                for peer in self.peers:
                    peer.resolve(min(last, operation.start + READ_OFFSET) + 1)
            self.execute(operation)
            operation.finished = True
            if self.operations[self.finished_upto] is operation:
                self.finished_upto += 1

    def stream_offsets(self, operation):
        """Offsets of the elements that the operation's steps reach, through the banks' generators.

        A refused step makes no access and leaves its bank's generator alone,
        so the later steps of a cut operation continue from where that
        generator stands, which may be another stream. Returns the read
        offsets by stream and element, and the store offsets by access and
        place in the step.
        """
        cut = operation.cut
        generators = self.banks.generators
        reads = {name: {} for name in operation.streams}
        stores = {}
        refused = self.sub_block_refusals = set()
        opened = set()
        for access in sorted(operation.reads + operation.stores, key=lambda item: item.cycle):
            if cut is not None and access.cycle > cut:
                continue
            name = access.port if access.kind == "read" else "S"
            first = name not in opened
            opened.add(name)
            if self.ownership.owner(access.bank, access.cycle + ENTER_DELAY) != self.OWNER:
                continue
            if first:
                generators[access.bank] = [operation.streams[name], 0]
            state = generators[access.bank]
            if state is None:
                raise UnsupportedError(f"a step of {operation.entry.pc:#x} continues a DMA or front-end stream on bank {access.bank}")
            stream, position = state
            offsets = [stream.offset(position + place) for place in range(len(access.elements))]
            if stream.mode == xbar.BITREV and stream is not operation.streams[name]:
                self.banks.foreign_bitrev.append((access.cycle, access.bank, len(offsets) == 1))
            if stream.mode == xbar.PAIRED and stream is not operation.streams[name]:
                self.banks.foreign_paired.append((access.cycle, access.bank, len(offsets) <= 2))
            if (
                len({offset % 4 for offset in offsets}) != len(offsets)
                or stream.mode == xbar.BITREV and len(offsets) > 1
                or stream.mode == xbar.PAIRED and len(offsets) > 2
            ):
                refused.add(id(access))
                continue
            for place, element in enumerate(access.elements):
                offset = offsets[place]
                if access.kind == "read":
                    reads[name][element] = offset
                else:
                    stores[(id(access), place)] = offset
            state[1] = position + len(access.elements)
        return reads, stores

    def stored(self, operation, access):
        return operation.cut is None or access.cycle <= operation.cut

    def execute(self, operation):
        cut = operation.cut
        banks = self.banks
        if operation.config_error:
            return

        read_offsets, store_offsets = self.stream_offsets(operation)

        # Counters of accepted steps
        for access in operation.reads + operation.stores:
            if cut is not None and access.cycle > cut or id(access) in self.sub_block_refusals:
                continue
            if self.ownership.owner(access.bank, access.cycle + ENTER_DELAY) != self.OWNER:
                continue
            banks.count(access.bank, len(access.elements), access.cycle + ENTER_DELAY, access.kind != "read")

        def used(step):
            return cut is None or operation.start + READ_OFFSET + step * operation.interval + DATA_DELAY <= cut

        streams = operation.streams
        codes = self.element_codes(operation)
        results = {}

        def load(name, n):
            stream = streams[name]
            return banks.read(stream.bank, read_offsets[name].get(n, stream.offset(n)))

        if operation.op == calu.OP_CORR:
            results = self.correlate(operation, codes, load, used)
        else:
            for access in operation.stores:
                if not used(access.step):
                    continue
                for n in access.elements:
                    b_word = load("B", n) if "B" in streams else 0
                    results[n] = calu.element(operation.op, operation.operand, codes(n)[0], load("A", n), b_word)

        for access in operation.stores:
            if not self.stored(operation, access):
                continue
            if self.ownership.owner(access.bank, access.cycle + ENTER_DELAY) != self.OWNER:
                continue
            for place, n in enumerate(access.elements):
                if n in results and (id(access), place) in store_offsets:
                    banks.write(access.bank, store_offsets[(id(access), place)], results[n])

        # The operation that made the refused step retires too when its
        # retire cycle is not after F+1.
        if cut is None or operation.retire <= cut + 1:
            self.retires.append((operation.retire, operation.entry.pc))

    def element_codes(self, operation):
        """Function of the element number giving the eight accumulator codes.

        Context chips are taken in every presented step's cycle, in order,
        because the contexts advance for every step that is presented.
        """
        code_word = operation.config[CFG_CODE]
        instruction = [(code_word >> (3 * index)) & 7 for index in range(calu.ACCUMULATORS)]
        if operation.code_source == CSRC_INSTR:
            return lambda n: instruction
        base = operation.config[CFG_CTXBASE] & 7
        conjugate = bool(operation.operand & CONJUGATE)
        chips = []
        for step, cycle, count in self.presented_steps(operation):
            chips.append(self.codegen.consume(cycle, count))

        def codes(n):
            step, lane = divmod(n, operation.per_step)
            step_chips = chips[step]
            result = []
            for index in range(calu.ACCUMULATORS):
                if operation.code_source == CSRC_CTX:
                    result.append(step_chips[index][lane])
                    continue
                chip = step_chips[(base + index) % 8][lane]
                if operation.code_source == CSRC_CTXB:
                    result.append(chip)
                    continue
                rotation = chip & calu.CODE_ROTATION
                if conjugate:
                    rotation = -rotation & calu.CODE_ROTATION
                own = instruction[index]
                zero = (own | chip) & calu.CODE_ZERO
                result.append(zero | ((own + rotation) & calu.CODE_ROTATION))
            return result

        return codes

    @staticmethod
    def presented_steps(operation):
        """(step, cycle, element count) of every step that reaches the ports."""
        steps = []
        if operation.config_error:
            return steps
        for step in range(operation.steps):
            cycle = operation.start + READ_OFFSET + step * operation.interval
            if operation.cut is not None and cycle > operation.cut:
                break
            count = min(operation.per_step, operation.length - step * operation.per_step)
            steps.append((step, cycle, count))
        return steps

    def context_steps(self, before):
        """(cycle, count) of the presented context steps before a cycle not yet taken by the data path."""
        steps = []
        for operation in self.operations[self.finished_upto:]:
            if operation.is_config or operation.finished or operation.dropped_at is not None:
                continue
            if operation.code_source == CSRC_INSTR:
                continue
            steps += [(cycle, count) for _, cycle, count in self.presented_steps(operation) if cycle < before]
        return steps

    def correlate(self, operation, codes, load, used):
        accumulators = self.accumulators
        mode = operation.load_mode
        post = operation.config[CFG_POST]
        period = post & 0x1FFF
        shift = (post >> 16) & 0x1F
        if operation.clear:
            accumulators.clear()
        dumps = {(n, index): cycle for n, index, cycle in operation.dumps}
        results = {}
        next_result = 0
        line = [0] * calu.LANES

        for n in range(operation.length):
            step = n // operation.per_step
            if not used(step):
                break
            accumulators.overflow = 0
            update_cycle = operation.start + UPDATE_OFFSET + step * operation.interval
            if mode == calu.LOAD_BCAST:
                line = line[1:] + [load("A", n)]
                element_codes = codes(n)
                for index in range(calu.ACCUMULATORS):
                    if n < 7 + 8 * index:
                        continue
                    code = element_codes[index]
                    for lane in range(calu.LANES):
                        accumulators.add(lane, index, calu.rotate(calu.unpack(line[lane]), code))
            else:
                lane = n % operation.per_step
                lanes = [(lane, load("A", n))]
                if mode == calu.LOAD_TWO:
                    lanes.append((4 + lane, load("B", n)))
                element_codes = codes(n)
                for lane, word in lanes:
                    sample = calu.unpack(word)
                    for index in range(calu.ACCUMULATORS):
                        accumulators.add(lane, index, calu.rotate(sample, element_codes[index]))
            if accumulators.overflow:
                self.overflow_events.append((update_cycle, accumulators.overflow))

            # Dumps after this element
            if period == 0 or "S" not in operation.streams:
                continue
            if mode == calu.LOAD_BCAST:
                for index in range(calu.ACCUMULATORS):
                    if (n, index) in dumps:
                        for lane in range(calu.LANES):
                            results[next_result] = calu.dump_word([accumulators.values[lane][index]], shift)
                            next_result += 1
                        accumulators.clear_one(range(calu.LANES), index)
            elif (n, None) in dumps:
                groups = [range(0, 4)] + ([range(4, 8)] if mode == calu.LOAD_TWO else [])
                for lanes in groups:
                    for index in range(calu.ACCUMULATORS):
                        parts = [accumulators.values[lane][index] for lane in lanes]
                        results[next_result] = calu.dump_word(parts, shift)
                        next_result += 1
                for lanes in groups:
                    for index in range(calu.ACCUMULATORS):
                        accumulators.clear_one(lanes, index)
        return results

    # ------------------------------------------------------------------------
    # Register views
    # ------------------------------------------------------------------------

    def pending_counts(self, cycle):
        """(bank, written, enter cycle, samples) of accepted steps of operations not yet settled."""
        self.resolve(cycle)
        for operation in self.operations[self.finished_upto:]:
            if operation.is_config or operation.finished or operation.dropped_at is not None or operation.config_error:
                continue
            for access in operation.reads + operation.stores:
                enter = access.cycle + ENTER_DELAY
                if enter >= cycle or operation.cut is not None and access.cycle > operation.cut:
                    continue
                if self.ownership.owner(access.bank, enter) == self.OWNER:
                    yield access.bank, access.kind != "read", enter, len(access.elements)

    def retired_before(self, cycle):
        """Retires before cycle, counting operations whose data waits behind an older one's last store.

        A fault not yet found has F >= cycle, so it cannot stop a retire
        before cycle, and the planned retire cycle stands.
        """
        count = sum(1 for when, _ in self.retires if when < cycle)
        for operation in self.operations[self.finished_upto:]:
            if operation.is_config or operation.finished or operation.dropped_at is not None:
                continue
            if operation.config_error or operation.retire is None or operation.retire >= cycle:
                continue
            if operation.cut is None or operation.retire <= operation.cut + 1:
                count += 1
        return count & MASK32

    def busy(self, cycle):
        """BUSY seen by a read in cycle.

        Queued entries and every operation that a fault in F keeps from
        retiring, the configuration error included, leave at the end of F.
        An operation that still retires in F + 1 stays busy up to it.
        """
        for operation in self.operations:
            if operation.entry.cycle >= cycle or operation.dropped_at is not None and operation.dropped_at < cycle:
                continue
            if operation.is_config:
                end = operation.start
            elif operation.cut is None:
                end = operation.retire
            elif operation.retire is None or operation.retire > operation.cut + 1:
                end = operation.cut
            else:
                end = operation.retire
            if cycle <= end:
                return True
        return False

    def overflow(self, cycle):
        """Sticky bits seen by a read in cycle; a set wins over a clear in one cycle."""
        events = [(when, 1, bits) for when, bits in self.overflow_events if when < cycle]
        events += [(when, 0, mask) for when, mask in self.overflow_clears if when < cycle]
        value = 0
        for _, is_set, bits in sorted(events):
            value = value | bits if is_set else value & ~bits
        return value & self.OVERFLOW_MASK


class VseqRegisters(RegisterDevice):
    """VALU page, and the common part of the VMAC page."""

    PAGE = VALU_PAGE

    def __init__(self, cluster):
        self.cluster = cluster

    def read(self, address, cycle):
        offset = address - REG_BASE - self.PAGE * PAGE_BYTES
        cluster = self.cluster
        cluster.resolve(cycle)
        if offset == VSEQ_STATUS:
            cluster.status_reads.add(cycle)
            fault = cluster.fault_at(cycle)
            value = int(cluster.busy(cycle)) << 1
            value |= min(cluster.level(cycle), 7) << 8
            if fault is not None:
                value |= 1 | (fault["cause"] << 4)
            return True, value
        if offset == VSEQ_FAULT_PC:
            fault = cluster.fault_at(cycle)
            return True, 0 if fault is None else fault["pc"]
        if offset == VSEQ_CTRL:
            return True, 0
        if offset == VSEQ_RETIRED:
            return True, cluster.retired_before(cycle)
        if offset == VSEQ_ACC_OVF:
            return True, cluster.overflow(cycle)
        return False, 0

    def write(self, address, value, cycle):
        offset = address - REG_BASE - self.PAGE * PAGE_BYTES
        if offset == VSEQ_CTRL:
            if value & 1:
                self.cluster.clear_fault(cycle)
            return True
        if offset == VSEQ_ACC_OVF:
            self.cluster.overflow_clears.append((cycle, value & self.cluster.OVERFLOW_MASK))
            return True
        return offset in (VSEQ_STATUS, VSEQ_FAULT_PC, VSEQ_RETIRED)
