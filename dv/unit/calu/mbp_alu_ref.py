# ============================================================================
# mbp_alu_ref.py  ALU cluster reference model of timing and arithmetic
# ============================================================================

from collections import deque
from fractions import Fraction

BANK_SAMPLES = 4096
NUM_BANKS = 8
RATES = [Fraction(4), Fraction(2), Fraction(1), Fraction(1, 2),
         Fraction(1, 4), Fraction(1, 8), Fraction(1, 16)]

CORR, DESCR, ADD, SUB, MAX, MIN, THR = range(7)
ONE, TWO, OPND, BCAST = range(4)
LINEAR, CIRC, BITREV, RSVD = range(4)
CAUSE_REFUSED, CAUSE_CONFIG = 1, 2
NEVER = 1 << 40


# ============================================================================
# Sample arithmetic
# ============================================================================
def s16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def split(word):
    return s16(word >> 16), s16(word)


def pack(re, im):
    return ((re & 0xFFFF) << 16) | (im & 0xFFFF)


def sat(value, bits):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return min(max(value, low), high)


def neg16(value):
    return 32767 if value == -32768 else -value


def code_mul(code, re, im):
    if code & 4:
        return 0, 0
    return [(re, im), (neg16(im), re), (neg16(re), neg16(im)), (im, neg16(re))][code & 3]


def rot_exact(rot, re, im):
    return [(re, im), (-im, re), (-re, -im), (im, -re)][rot]


def round_shift(value, shift):
    if shift == 0:
        return value
    quotient = value >> shift
    rest = value - (quotient << shift)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and quotient & 1):
        quotient += 1
    return quotient


# ============================================================================
# Stream descriptors
# ============================================================================
class Desc:
    def __init__(self, word0, word1):
        self.offset = word0 & 0xFFF
        self.bank = (word0 >> 12) & 7
        self.mode = (word0 >> 16) & 3
        stride = (word0 >> 18) & 0xFFF
        self.stride = stride - 0x1000 if stride & 0x800 else stride
        self.cbase = word1 & 0xFFF
        self.clen = (word1 >> 16) & 0x1FFF
        self.span = (word1 >> 16) & 0xF

    def bad(self):
        if self.mode == RSVD:
            return True
        if self.mode == CIRC:
            return (self.cbase % 4 or self.clen % 4 or self.cbase + self.clen > BANK_SAMPLES
                    or not self.cbase <= self.offset < self.cbase + self.clen
                    or 4 * abs(self.stride) > self.clen)
        if self.mode == BITREV:
            return not 1 <= self.span <= 12
        return False

    def allow(self):
        if self.mode == BITREV or self.stride % 4 == 0:
            return 1
        return 4 if self.stride % 2 else 2

    def at(self, n):
        if self.mode == CIRC:
            return self.cbase + (self.offset - self.cbase + n * self.stride) % self.clen
        if self.mode == BITREV:
            low = n % (1 << self.span)
            rev = int(format(low, "0%db" % self.span)[::-1], 2)
            return (self.offset + rev + n - low) % BANK_SAMPLES
        return (self.offset + n * self.stride) % BANK_SAMPLES


def desc_words(bank, offset, stride=1, mode=LINEAR, cbase=0, clen=0, span=0):
    word0 = (offset & 0xFFF) | (bank << 12) | (mode << 16) | ((stride & 0xFFF) << 18)
    word1 = (cbase & 0xFFF) | (((span if mode == BITREV else clen) & 0x1FFF) << 16)
    return word0, word1


# ============================================================================
# Instructions
# ============================================================================
class Instr:
    def __init__(self, pc, vclass, func, mods=0, length=0, data=0, operand=0):
        self.pc, self.vclass, self.func = pc, vclass, func
        self.mods, self.length, self.data, self.operand = mods, length, data, operand

    def line(self):
        return "%d %d %d %d %x %x %x" % (self.vclass, self.func, self.mods, self.length,
                                         self.data, self.operand, self.pc)


def cfg(pc, index, data):
    return Instr(pc, 1, index, data=data & 0xFFFFFFFF)


def op(pc, func, length, mode=ONE, clr=0, operand=0):
    return Instr(pc, 0, func, mods=mode | (clr << 4), length=length, operand=operand)


# ============================================================================
# Cluster model
# ============================================================================
class Cluster:
    def __init__(self, memory, owned=0xFF, revoke=None):
        self.memory = [list(bank) for bank in memory]
        self.initial = [list(bank) for bank in memory]
        self.owned = owned
        self.revoke = revoke or {}
        self.cfg = [0] * 9
        self.acc = [[[0, 0] for _ in range(8)] for _ in range(8)]
        self.ovf_events = []
        self.stores = []
        self.retires = []
        self.steps = []
        self.fault_cycle = NEVER
        self.fault_pc = 0
        self.fault_cause = 0
        self.fault_is_store = False
        self.last_presented = [-1] * NUM_BANKS
        self.last_store = -1
        self.last_read = -1
        self.last_event = 0

    def bank_owned(self, bank, cycle):
        if not (self.owned >> bank) & 1:
            return False
        return cycle < self.revoke.get(bank, NEVER)

    def note_fault(self, cycle, pc, cause, is_store=False):
        if cycle < self.fault_cycle or (cycle == self.fault_cycle and is_store
                                        and not self.fault_is_store):
            self.fault_cycle, self.fault_pc, self.fault_cause = cycle, pc, cause
            self.fault_is_store = is_store

    # ------------------------------------------------------------------------
    # Rate rule and plan of one operation
    # ------------------------------------------------------------------------
    def plan(self, ins):
        words = self.cfg
        desc_a, desc_b, desc_s = (Desc(words[0], words[1]), Desc(words[2], words[3]),
                                  Desc(words[4], words[5]))
        period = words[6] & 0x1FFF
        mode = ins.mods & 3
        corr = ins.func == CORR
        plan = dict(a=desc_a, b=desc_b, s=desc_s, period=period, shift=(words[6] >> 16) & 31,
                    mode=mode, corr=corr, two=corr and mode == TWO, bcast=corr and mode == BCAST,
                    use_b=(corr and mode == TWO) or mode == OPND, elem=not corr,
                    dumps=corr and period > 0)
        plan["use_s"] = plan["elem"] or plan["dumps"]
        banks = [desc_a.bank] + ([desc_b.bank] if plan["use_b"] else [])
        streams = [desc_a] + ([desc_b] if plan["use_b"] else [])
        if plan["use_s"]:
            streams.append(desc_s)
        bank_list = banks + ([desc_s.bank] if plan["use_s"] else [])
        plan["error"] = (any(d.bad() for d in streams) or len(set(bank_list)) < len(bank_list)
                         or period > BANK_SAMPLES
                         or (plan["bcast"] and (period % 8 or period < 64)))
        results = 16 if plan["two"] else 8
        limits = [desc_a.allow()]
        if plan["use_b"]:
            limits.append(desc_b.allow())
        if plan["elem"]:
            limits.append(desc_s.allow())
        if plan["bcast"]:
            limits.append(1)
        c = desc_s.allow()
        for rate in RATES:
            if any(rate > limit for limit in limits):
                continue
            elements = int(rate) if rate >= 1 else 1
            if plan["dumps"] and not plan["bcast"]:
                if period % elements or rate * results / period > c:
                    continue
            break
        plan["e"] = elements
        plan["k"] = 1 if rate >= 1 else int(1 / rate)
        plan["c"] = c
        plan["results"] = results
        plan["read_banks"] = banks
        length = ins.length
        plan["steps"] = [(g, min(elements, length - g * elements))
                         for g in range((length + elements - 1) // elements)]
        # Dump points, each a step and, in BCAST, its accumulator
        dumps = []
        if plan["dumps"] and not plan["bcast"]:
            for g, count in plan["steps"]:
                if count == elements and ((g + 1) * elements) % period == 0:
                    dumps.append((g, None))
        if plan["dumps"] and plan["bcast"]:
            for n in range(length):
                for j in range(8):
                    lag = n - 6 - 8 * j
                    if lag > 0 and lag % period == 0:
                        dumps.append((n, j))
        plan["dump_points"] = dumps
        k = plan["k"]
        first = NEVER
        if plan["elem"]:
            first = 7
        elif dumps:
            first = 10 + dumps[0][0] * k
        plan["first_store"] = first
        return plan

    def can_start(self, plan, cycle):
        if cycle <= self.last_read:
            return False
        for bank in plan["read_banks"]:
            if self.last_presented[bank] > cycle:
                return False
        if plan["first_store"] != NEVER:
            store_cycle = cycle + plan["first_store"]
            if plan["use_s"] and self.last_presented[plan["s"].bank] >= store_cycle:
                return False
            if self.last_store >= store_cycle:
                return False
        return True

    # ------------------------------------------------------------------------
    # Execution of one operation from its start cycle
    # ------------------------------------------------------------------------
    def execute(self, ins, plan, start):
        k, e = plan["k"], plan["e"]
        desc_a, desc_b, desc_s = plan["a"], plan["b"], plan["s"]
        codes = [(self.cfg[7] >> (3 * j)) & 7 for j in range(8)]
        mem = self.memory
        stores = []
        last_step = plan["steps"][-1][0]
        last_read = start + 1 + last_step * k
        self.last_read = last_read
        for bank in plan["read_banks"]:
            self.last_presented[bank] = max(self.last_presented[bank], last_read)
        dump_steps = dict(plan["dump_points"])
        first_dump = plan["dump_points"][0][0] if plan["dump_points"] else None
        for g, count in plan["steps"]:
            present = start + 1 + g * k
            self.steps.append(dict(
                cycle=present - 1, pc=ins.pc, op=ins.func, mode=plan["mode"], count=count,
                first=int(g == 0), last=int(g == last_step), clear=int(g == 0 and ins.mods >> 4 & 1),
                use_b=int(plan["use_b"]), store=int(plan["elem"]), dump=int(g in dump_steps),
                dump_open=int(g == first_dump), dump_acc=dump_steps.get(g) or 0,
                acc_en=sum(1 << j for j in range(8) if not plan["bcast"] or g >= 7 + 8 * j),
                log_c={1: 0, 2: 1, 4: 2}[plan["c"]], shift=plan["shift"], code=self.cfg[7] & 0xFFFFFF,
                operand=ins.operand & 0x1FFFF, words=self.cfg[0:6]))
            for bank in plan["read_banks"]:
                if not self.bank_owned(bank, present + 1):
                    self.note_fault(present + 2, ins.pc, CAUSE_REFUSED)

        def read(desc, n):
            return split(mem[desc.bank][desc.at(n)])

        def store(cycle, values):
            stores.append((cycle, values))

        if plan["elem"]:
            rot = ins.operand & 3
            threshold = ins.operand & 0x1FFFF
            for g, count in plan["steps"]:
                results = []
                for i in range(count):
                    n = g * e + i
                    a_re, a_im = read(desc_a, n)
                    if ins.func == DESCR:
                        out = code_mul(codes[0], a_re, a_im)
                    elif ins.func == THR:
                        out = (a_re, a_im) if abs(a_re) + abs(a_im) >= threshold else (0, 0)
                    else:
                        b_re, b_im = read(desc_b, n)
                        if ins.func in (ADD, SUB):
                            r_re, r_im = rot_exact(rot, b_re, b_im)
                            sign = 1 if ins.func == ADD else -1
                            out = (sat(a_re + sign * r_re, 16), sat(a_im + sign * r_im, 16))
                        elif ins.func == MAX:
                            out = (max(a_re, b_re), max(a_im, b_im))
                        else:
                            out = (min(a_re, b_re), min(a_im, b_im))
                    results.append(pack(*out))
                store(start + 7 + g * k, results)
        else:
            update_last = start + 6 + last_step * k
            if ins.mods & 0x10:
                self.acc = [[[0, 0] for _ in range(8)] for _ in range(8)]
            dump_after = dict(plan["dump_points"])
            dumped = 0

            def accumulate(lane, j, re, im, cycle):
                acc = self.acc[lane][j]
                for part, value in ((0, re), (1, im)):
                    total = acc[part] + value
                    if total != sat(total, 32):
                        self.ovf_events.append((cycle, j))
                    acc[part] = sat(total, 32)

            def dump(cycle, entries, clear):
                values = []
                for re, im in entries:
                    values.append(pack(sat(round_shift(re, plan["shift"]), 16),
                                       sat(round_shift(im, plan["shift"]), 16)))
                for lane, j in clear:
                    self.acc[lane][j] = [0, 0]
                groups = [values[i:i + plan["c"]] for i in range(0, len(values), plan["c"])]
                for t, group in enumerate(groups):
                    store(cycle + t, group)

            if plan["bcast"]:
                for n in range(ins.length):
                    cycle = start + 6 + n * k
                    sample = read(desc_a, n)
                    line = [read(desc_a, n - 7 + lane) if n - 7 + lane >= 0 else (0, 0)
                            for lane in range(8)]
                    line[7] = sample
                    for j in range(8):
                        if n >= 7 + 8 * j:
                            for lane in range(8):
                                accumulate(lane, j, *code_mul(codes[j], *line[lane]), cycle)
                    if n in dump_after:
                        j = dump_after[n]
                        entries = [tuple(self.acc[lane][j]) for lane in range(8)]
                        dump(start + 10 + n * k, entries, [(lane, j) for lane in range(8)])
            else:
                for g, count in plan["steps"]:
                    cycle = start + 6 + g * k
                    for i in range(count):
                        n = g * e + i
                        a = read(desc_a, n)
                        for j in range(8):
                            accumulate(i, j, *code_mul(codes[j], *a), cycle)
                        if plan["two"]:
                            b = read(desc_b, n)
                            for j in range(8):
                                accumulate(4 + i, j, *code_mul(codes[j], *b), cycle)
                    if g in dump_after:
                        lanes = [range(0, 4)] + ([range(4, 8)] if plan["two"] else [])
                        entries, clear = [], []
                        for group in lanes:
                            for j in range(8):
                                entries.append((sum(self.acc[l][j][0] for l in group),
                                                sum(self.acc[l][j][1] for l in group)))
                                clear += [(l, j) for l in group]
                        dump(start + 10 + g * k, entries, clear)

        # Stores take S stream elements in order, one step per cycle
        element = 0
        last_store = -1
        for cycle, values in stores:
            offsets = [desc_s.at(element + i) for i in range(len(values))]
            element += len(values)
            if not self.bank_owned(desc_s.bank, cycle + 1):
                self.note_fault(cycle + 2, ins.pc, CAUSE_REFUSED, True)
            else:
                for offset, value in zip(offsets, values):
                    mem[desc_s.bank][offset] = value
                    self.stores.append((cycle, desc_s.bank, offset, value))
            last_store = cycle
        if stores:
            self.last_presented[desc_s.bank] = max(self.last_presented[desc_s.bank], last_store)
            self.last_store = max(self.last_store, last_store)
        retire = last_store + 1 if plan["elem"] else max(update_last, last_store + 1)
        self.retires.append((retire, ins.pc))
        self.last_event = max(self.last_event, retire, last_store + 4)

    # ------------------------------------------------------------------------
    # Queue and start, cycle by cycle
    # ------------------------------------------------------------------------
    def run(self, program):
        # The program is a list of (earliest push cycle, instruction)
        queue = deque()
        pending = deque(program)
        cycle = 0
        self.starts = []
        self.pushes = []
        plan = None
        while True:
            level = len(queue)
            faulted = cycle > self.fault_cycle
            if not faulted and queue and cycle != self.fault_cycle:
                head = queue[0]
                if head.vclass == 1:
                    self.cfg[head.func] = head.data
                    queue.popleft()
                    self.starts.append((cycle, head.pc))
                else:
                    # The configuration cannot change while an operation waits
                    if plan is None or plan["instr"] is not head:
                        plan = self.plan(head)
                        plan["instr"] = head
                    if self.can_start(plan, cycle):
                        queue.popleft()
                        self.starts.append((cycle, head.pc))
                        if plan["error"]:
                            self.note_fault(cycle, head.pc, CAUSE_CONFIG)
                        else:
                            self.execute(head, plan, cycle)
            if pending and not faulted and cycle >= pending[0][0] and level < 4:
                ins = pending.popleft()[1]
                self.pushes.append((cycle, ins.pc))
                if cycle != self.fault_cycle:
                    queue.append(ins)
            if cycle == self.fault_cycle:
                queue.clear()
            if faulted or (not pending and not queue):
                break
            cycle += 1
        self.end_cycle = max(cycle, self.last_event) + 12
        return self.end_cycle

    # ------------------------------------------------------------------------
    # Results as seen at the end of the run
    # ------------------------------------------------------------------------
    def final_memory(self):
        image = [list(bank) for bank in self.initial]
        for cycle, bank, offset, value in self.stores:
            if cycle <= self.fault_cycle:
                image[bank][offset] = value
        return image

    # Retires of the cycle after a fault still count, and data that reached
    # the lanes by the fault cycle still updates the accumulators
    def final_retires(self):
        return sorted((c, pc) for c, pc in self.retires if c <= self.fault_cycle + 1)

    def final_ovf(self):
        bits = 0
        for cycle, j in self.ovf_events:
            if cycle <= self.fault_cycle + 2:
                bits |= 1 << j
        return bits
