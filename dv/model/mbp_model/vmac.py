# ============================================================================
# vmac.py  MAC cluster queue, step timing, result FIFO and VMAC page
# ============================================================================

import dataclasses
from fractions import Fraction

from . import cmac, demap, xbar
from .iss import MASK32, PAGE_BYTES, REG_BASE
from .vseq import (
    CFG_A0,
    CFG_A1,
    CFG_B0,
    CFG_B1,
    CFG_POST,
    CFG_S0,
    CFG_S1,
    DATA_DELAY,
    ENTER_DELAY,
    RATES,
    READ_OFFSET,
    Access,
    AluCluster,
    VseqRegisters,
    allowed_rate,
)

# ============================================================================
# Pipeline depths of the MAC cluster
# ============================================================================

UPDATE_OFFSET = 7
SEARCH_OFFSET = 8
ELEMENT_STORE_OFFSET = 9
DUMP_STORE_OFFSET = 11
CLEAR_OFFSET = 7
BFLY4_STORE_OFFSET = 11
DEMAP_STORE_OFFSET = 12

BFLY_RATE = Fraction(2)
BFLY4_ELEMENTS = 2
MAC_CFG_COUNT = 11
CFG_DEMAP_SCALE = 9
CFG_DEMAP_WEIGHT = 10
MAC_FAULT_EVENT = 1
MAC_FIFO_EVENT = 11

VMAC_PAGE = 5
VMAC_RES_MAX = 0x020
VMAC_RES_INDEX = 0x024
VMAC_RES_STATUS = 0x028
RES_OVERFLOW = 1 << 8

ACCUMULATING = (cmac.OP_CMAC, cmac.OP_MAG2)
STREAMS = {
    cmac.OP_CMAC: ("A", "B"),
    cmac.OP_CMUL: ("A", "B", "S"),
    cmac.OP_MAG2: ("A",),
    cmac.OP_SEARCH: ("A",),
    cmac.OP_BFLY: ("A", "B", "S"),
    cmac.OP_COPY: ("A", "S"),
    cmac.OP_BFLY4: ("A", "B", "S"),
    cmac.OP_DEMAP: ("A", "B", "S"),
}
ORDERED = (cmac.OP_BFLY4, cmac.OP_DEMAP)


# ============================================================================
# Operation plan
# ============================================================================


def element_rate(operation):
    """Largest rate that every element stream and the dump pacing (R = 1) allow."""
    op = operation.op
    streams = operation.streams
    if op == cmac.OP_BFLY:
        return BFLY_RATE
    period = operation.config[CFG_POST] & 0x1FFF
    names = [name for name in STREAMS[op] if name in streams]
    limit = allowed_rate([Fraction(streams[name].rate()) for name in names])
    store_rate = Fraction(streams["S"].rate()) if "S" in streams else None
    for candidate in RATES:
        if candidate > limit:
            continue
        if op in ACCUMULATING and period > 0:
            per_step = int(max(candidate, 1))
            if period % per_step or candidate / period > store_rate:
                continue
        return candidate
    raise ValueError("no element rate")


def plan(operation, start):
    """Place every step, store, update and the retire of an operation starting in cycle start."""
    operation.start = start
    if operation.config_error:
        return
    if operation.op == cmac.OP_BFLY4:
        plan_bfly4(operation, start)
        return
    if operation.op == cmac.OP_DEMAP:
        plan_demap(operation, start)
        return
    op = operation.op
    streams = operation.streams
    period = operation.config[CFG_POST] & 0x1FFF
    rate = element_rate(operation)
    operation.rate = rate
    per_step = int(max(rate, 1))
    interval = 1 if rate >= 1 else int(1 / rate)
    operation.per_step, operation.interval = per_step, interval
    length = operation.length
    operation.steps = -(-length // per_step)

    # Read steps, updates and element results
    operation.search_updates = []
    for step in range(operation.steps):
        first = step * per_step
        elements = list(range(first, min(length, first + per_step)))
        presented = start + READ_OFFSET + step * interval
        for name in ("A", "B"):
            if name in streams:
                operation.reads.append(Access(presented, name, streams[name].bank, elements, "read", step))
        if op in ACCUMULATING:
            operation.updates.append((start + UPDATE_OFFSET + step * interval, step, elements))
        elif op == cmac.OP_SEARCH:
            operation.search_updates.append(start + SEARCH_OFFSET + step * interval)
        elif op == cmac.OP_BFLY:
            results = [index for n in elements for index in (2 * n, 2 * n + 1)]
            operation.stores.append(
                Access(start + ELEMENT_STORE_OFFSET + step * interval, "S", streams["S"].bank, results, "element", step)
            )
        else:
            operation.stores.append(
                Access(start + ELEMENT_STORE_OFFSET + step * interval, "S", streams["S"].bank, elements, "element", step)
            )

    # One dump result after every full period
    if op in ACCUMULATING and period > 0:
        for n in range(period - 1, length, period):
            step = n // per_step
            cycle = start + DUMP_STORE_OFFSET + step * interval
            operation.dumps.append((n, None, cycle))
            operation.stores.append(Access(cycle, "S", streams["S"].bank, [len(operation.dumps) - 1], "dump", step))

    # Retire cycle
    if op == cmac.OP_SEARCH:
        operation.retire = operation.search_updates[-1]
        return
    ends = [access.cycle + ENTER_DELAY for access in operation.stores]
    ends += [cycle for cycle, _, _ in operation.updates]
    operation.retire = max(ends) if ends else operation.last_read() + DATA_DELAY


def plan_bfly4(operation, start):
    """L read steps of two paired elements at A and B, and one S step of four results per butterfly."""
    streams = operation.streams
    butterflies = operation.length
    operation.rate = Fraction(1)
    operation.per_step, operation.interval = BFLY4_ELEMENTS, 1
    operation.steps = butterflies
    for step in range(butterflies):
        elements = [BFLY4_ELEMENTS * step, BFLY4_ELEMENTS * step + 1]
        for name in ("A", "B"):
            operation.reads.append(Access(start + READ_OFFSET + step, name, streams[name].bank, elements, "read", step))
    for n in range(butterflies):
        operation.stores.append(
            Access(start + BFLY4_STORE_OFFSET + n, "S", streams["S"].bank, list(range(4 * n, 4 * n + 4)), "element", n)
        )
    operation.retire = operation.stores[-1].cycle + ENTER_DELAY


def demap_rate(operation):
    """Largest rate that A and a weight-supplying B allow, at most 2 at 64QAM."""
    streams = operation.streams
    limit = allowed_rate([Fraction(streams[name].rate()) for name in ("A", "B") if name in streams])
    if demap.constellation(operation.operand) == demap.QAM64:
        limit = min(limit, Fraction(demap.QAM64_RATE))
    return max(candidate for candidate in RATES if candidate <= limit)


def plan_demap(operation, start):
    """Read steps of e symbols, and an S step of the words each step completes.

    Every step holds the S bank and the S port in s + 12 + g k for the start
    rules, also a step that completes no word.
    """
    streams = operation.streams
    rate = demap_rate(operation)
    operation.rate = rate
    per_step = int(max(rate, 1))
    interval = 1 if rate >= 1 else int(1 / rate)
    operation.per_step, operation.interval = per_step, interval
    length = operation.length
    operation.steps = -(-length // per_step)
    words = demap.step_words(length, demap.constellation(operation.operand), per_step)
    slots = []
    for step in range(operation.steps):
        first = step * per_step
        symbols = list(range(first, min(length, first + per_step)))
        presented = start + READ_OFFSET + step * interval
        for name in ("A", "B"):
            if name in streams:
                operation.reads.append(Access(presented, name, streams[name].bank, symbols, "read", step))
        slot = start + DEMAP_STORE_OFFSET + step * interval
        slots.append(slot)
        if words[step]:
            operation.stores.append(Access(slot, "S", streams["S"].bank, words[step], "element", step))
    operation.store_slots = slots
    operation.retire = operation.stores[-1].cycle + ENTER_DELAY


# ============================================================================
# MAC cluster
# ============================================================================


class MacCluster(AluCluster):
    OWNER = xbar.MAC
    CFG_COUNT = MAC_CFG_COUNT
    OVERFLOW_MASK = 0xF
    FAULT_EVENT = MAC_FAULT_EVENT

    def __init__(self, ownership, banks, raise_event=None):
        super().__init__(ownership, banks, raise_event)
        self.accumulators = cmac.Accumulators()
        self.fifo = cmac.ResultFifo()
        self.pushes = []
        self.fifo_upto = 0
        self.fifo_overflow_events = []
        self.fifo_overflow_clears = []

    def plan(self, operation, start):
        plan(operation, start)

    @staticmethod
    def previous_end(previous, operation):
        """A BFLY4's last butterfly holds the lanes one cycle after its last read step, except for a BFLY4."""
        if previous.op == cmac.OP_BFLY4 and operation.op != cmac.OP_BFLY4 and not previous.config_error:
            return previous.last_read() + 1
        return previous.last_read()

    def retire_order(self, operation, earlier, start):
        """Rule 5: hold an operation back until its retire is at or after that of every earlier BFLY4 or DEMAP."""
        pending = [
            (item.retire, item.op)
            for item in earlier
            if item.op in ORDERED and not item.config_error and item.retire is not None
        ]
        if not pending:
            return start
        trial = dataclasses.replace(operation, reads=[], stores=[], dumps=[], updates=[], store_slots=[], start=None)
        self.plan(trial, 0)
        latest = max(retire for retire, _ in pending)
        if latest - trial.retire > start:
            binding = {op for retire, op in pending if retire == latest}
            operation.held_behind = cmac.OP_DEMAP if cmac.OP_DEMAP in binding else cmac.OP_BFLY4
        return max(start, latest - trial.retire)

    def decode(self, operation):
        entry = operation.entry
        config = operation.config
        op = entry.func
        operation.op = op
        operation.conj = bool(entry.mods & cmac.MOD_CONJ)
        operation.clear = bool(entry.mods & cmac.MOD_CLR) and op in ACCUMULATING
        operation.length = entry.rs1_value
        operation.operand = entry.rs2_value
        period = config[CFG_POST] & 0x1FFF
        names = list(STREAMS[op])
        if op in ACCUMULATING and period > 0:
            names.append("S")
        if op == cmac.OP_DEMAP and not demap.weight_from_b(operation.operand):
            names.remove("B")
        words = {"A": (CFG_A0, CFG_A1), "B": (CFG_B0, CFG_B1), "S": (CFG_S0, CFG_S1)}
        for name in names:
            first, second = words[name]
            operation.streams[name] = xbar.Stream(config[first], config[second])

        try:
            for name, stream in operation.streams.items():
                stream.check(paired=op == cmac.OP_BFLY4 and name in ("A", "B"))
            banks = [stream.bank for stream in operation.streams.values()]
            if len(set(banks)) != len(banks):
                raise xbar.DescriptorError("two streams on one bank")
            if period > 4096:
                raise xbar.DescriptorError("dump period above 4096")
            if op == cmac.OP_BFLY:
                if operation.operand & 0xF > cmac.STAGE_MAX:
                    raise xbar.DescriptorError("butterfly stage above 9")
                streams = operation.streams
                if min(streams["A"].rate(), streams["B"].rate()) < 2 or streams["S"].rate() < 4:
                    raise xbar.DescriptorError("butterfly stream rates")
            if op == cmac.OP_BFLY4:
                streams = operation.streams
                if streams["A"].mode != xbar.PAIRED or streams["B"].mode != xbar.PAIRED:
                    raise xbar.DescriptorError("BFLY4 without paired A and B streams")
                if streams["A"].distance != streams["B"].distance:
                    raise xbar.DescriptorError("BFLY4 pair distances differ")
                if streams["S"].rate() < 4:
                    raise xbar.DescriptorError("BFLY4 store stream rate")
                if operation.length % 2:
                    raise xbar.DescriptorError("odd number of radix-4 butterflies")
                if operation.operand & 0xF > cmac.STAGE4_MAX:
                    raise xbar.DescriptorError("radix-4 stage above 8")
            if op == cmac.OP_DEMAP:
                amplitude, _ = demap.scale_fields(config[CFG_DEMAP_SCALE])
                if amplitude == 0:
                    raise xbar.DescriptorError("demapper amplitude 0")
                store = operation.streams["S"]
                if store.mode not in (xbar.LINEAR, xbar.CIRC) or store.stride != 1:
                    raise xbar.DescriptorError("demapper S stream not unit stride")
        except xbar.DescriptorError as error:
            operation.config_error = str(error)

    # ------------------------------------------------------------------------
    # Data path
    # ------------------------------------------------------------------------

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

        def load(name, n):
            stream = streams[name]
            return banks.read(stream.bank, read_offsets[name].get(n, stream.offset(n)))

        op = operation.op
        results = {}
        if op == cmac.OP_BFLY4:
            results = self.bfly4(operation, load)
        elif op == cmac.OP_DEMAP:
            results = self.demap(operation, load)
        elif op in ACCUMULATING:
            results = self.accumulate(operation, load, used)
        elif op == cmac.OP_SEARCH:
            self.search(operation, load, used)
        else:
            for access in operation.stores:
                if not used(access.step):
                    continue
                step_elements = range(access.step * operation.per_step, min(operation.length, (access.step + 1) * operation.per_step))
                for n in step_elements:
                    if op == cmac.OP_CMUL:
                        results[n] = cmac.cmul(load("A", n), load("B", n), operation.conj)
                    elif op == cmac.OP_COPY:
                        results[n] = cmac.copy(load("A", n))
                    else:
                        stage = operation.operand & 0xF
                        first = (operation.operand >> 16) & 0x1FF
                        k = cmac.twiddle_index(stage, first, n)
                        results[2 * n], results[2 * n + 1] = cmac.butterfly(load("A", n), load("B", n), k, operation.conj)

        for access in operation.stores:
            if not self.stored(operation, access):
                continue
            if self.ownership.owner(access.bank, access.cycle + ENTER_DELAY) != self.OWNER:
                continue
            for place, index in enumerate(access.elements):
                if index in results and (id(access), place) in store_offsets:
                    banks.write(access.bank, store_offsets[(id(access), place)], results[index])

        if cut is None or operation.retire <= cut + 1:
            self.retires.append((operation.retire, operation.entry.pc))

    def bfly4(self, operation, load):
        """Results of the butterflies whose store is presented; A and B hold x0, x1 and x2, x3 in pairs."""
        stage = operation.operand & 0xF
        first = (operation.operand >> 16) & 0x1FF
        results = {}
        for access in operation.stores:
            if not self.stored(operation, access):
                continue
            n = access.step
            pair, second = divmod(n, 2)
            near, far = 4 * pair + second, 4 * pair + 2 + second
            quad = [load("A", near), load("A", far), load("B", near), load("B", far)]
            words = cmac.butterfly4(quad, cmac.twiddle_index4(stage, first, n), operation.conj)
            for place, word in enumerate(words):
                results[4 * n + place] = word
        return results

    def demap(self, operation, load):
        """Words of the S steps presented up to the cut, so a word not yet stored loses its bytes."""
        const = demap.constellation(operation.operand)
        scale = operation.config[CFG_DEMAP_SCALE]
        from_b = demap.weight_from_b(operation.operand)
        fixed = demap.constant_weight(operation.config[CFG_DEMAP_WEIGHT])
        cache = {}

        def symbol_bytes(n):
            if n >= operation.length:
                return None
            if n not in cache:
                weight = cmac.unpack(load("B", n))[0] if from_b else fixed
                cache[n] = demap.symbol_llrs(const, scale, weight, load("A", n))
            return cache[n]

        results = {}
        for access in operation.stores:
            if not self.stored(operation, access):
                continue
            for index in access.elements:
                results[index] = demap.word_value(index, const, symbol_bytes)
        return results

    def accumulate(self, operation, load, used):
        accumulators = self.accumulators
        post = operation.config[CFG_POST]
        period = post & 0x1FFF
        shift = (post >> 16) & 0x1F
        product_shift = operation.operand & 7
        if operation.clear:
            accumulators.clear()
        results = {}
        for n in range(operation.length):
            step = n // operation.per_step
            if not used(step):
                break
            a = cmac.unpack(load("A", n))
            if operation.op == cmac.OP_CMAC:
                term = cmac.cmac_term(a, cmac.unpack(load("B", n)), operation.conj, product_shift)
            else:
                term = cmac.mag2_term(a, product_shift)
            accumulators.overflow = 0
            accumulators.add(n % operation.per_step, term)
            if accumulators.overflow:
                update_cycle = operation.start + UPDATE_OFFSET + step * operation.interval
                self.overflow_events.append((update_cycle, accumulators.overflow))
            if period and (n + 1) % period == 0:
                results[len(results)] = accumulators.dump(shift)
        return results

    def search(self, operation, load, used):
        best, index = 0, 0
        for n in range(operation.length):
            if not used(n // operation.per_step):
                break
            value = cmac.magnitude(cmac.unpack(load("A", n)))
            if value > best:
                best, index = value, n
        if operation.cut is None or operation.retire <= operation.cut + 1:
            self.pushes.append((operation.retire, best, index))

    # ------------------------------------------------------------------------
    # Result FIFO
    # ------------------------------------------------------------------------

    def advance_fifo(self, cycle):
        """Apply the pushes made before cycle; a pop in a cycle comes before that cycle's push."""
        self.resolve(cycle)
        while self.fifo_upto < len(self.pushes) and self.pushes[self.fifo_upto][0] < cycle:
            when, best, index = self.pushes[self.fifo_upto]
            if not self.fifo.push(best, index):
                self.fifo_overflow_events.append(when)
                if self.raise_event:
                    self.raise_event(MAC_FIFO_EVENT, when)
            self.fifo_upto += 1

    def fifo_overflow(self, cycle):
        sets = [when for when in self.fifo_overflow_events if when < cycle]
        clears = [when for when in self.fifo_overflow_clears if when < cycle]
        return bool(sets) and (not clears or max(sets) >= max(clears))


class VmacRegisters(VseqRegisters):
    """VMAC page."""

    PAGE = VMAC_PAGE

    def read(self, address, cycle):
        offset = address - REG_BASE - self.PAGE * PAGE_BYTES
        cluster = self.cluster
        if offset in (VMAC_RES_MAX, VMAC_RES_INDEX, VMAC_RES_STATUS):
            cluster.advance_fifo(cycle)
            if offset == VMAC_RES_MAX:
                return True, cluster.fifo.peek()[0] & MASK32
            if offset == VMAC_RES_INDEX:
                return True, cluster.fifo.pop()[1]
            value = cluster.fifo.level() | (RES_OVERFLOW if cluster.fifo_overflow(cycle) else 0)
            return True, value
        return super().read(address, cycle)

    def write(self, address, value, cycle):
        offset = address - REG_BASE - self.PAGE * PAGE_BYTES
        if offset in (VMAC_RES_MAX, VMAC_RES_INDEX):
            return True
        if offset == VMAC_RES_STATUS:
            if value & RES_OVERFLOW:
                self.cluster.fifo_overflow_clears.append(cycle)
            return True
        return super().write(address, value, cycle)
