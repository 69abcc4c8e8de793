# ============================================================================
# cgen.py  Code generator contexts, bit-true and cycle-exact
# ============================================================================

from .iss import PAGE_BYTES, REG_BASE, RegisterDevice

# ============================================================================
# Register map of one context
# ============================================================================

CGEN_PAGE = 6
CONTEXTS = 8
CONTEXT_BYTES = 64
WRITE_DELAY = 3

POLY_A, POLY_B, STATE_A, STATE_B = 0x00, 0x04, 0x08, 0x0C
MASK_AI, MASK_BI, MASK_AQ, MASK_BQ = 0x10, 0x14, 0x18, 0x1C
OVSF, JUMP_A, JUMP_B, JUMP_N, CFG = 0x20, 0x24, 0x28, 0x2C, 0x30

LFSR_MASK = (1 << 25) - 1
OVSF_FIELDS = 0x000F_01FF
COUNTER_SHIFT = 20
COUNTER_MODULO = 512
WRITABLE = {
    POLY_A: LFSR_MASK, POLY_B: LFSR_MASK, STATE_A: LFSR_MASK, STATE_B: LFSR_MASK,
    MASK_AI: LFSR_MASK, MASK_BI: LFSR_MASK, MASK_AQ: LFSR_MASK, MASK_BQ: LFSR_MASK,
    OVSF: OVSF_FIELDS | ((COUNTER_MODULO - 1) << COUNTER_SHIFT), JUMP_A: LFSR_MASK, JUMP_B: LFSR_MASK,
    JUMP_N: 0xFFFF_FFFF, CFG: 0x1F,
}

CFG_GOLD, CFG_OVSF, CFG_ZERO, CFG_FIB_A, CFG_FIB_B = 1, 2, 4, 8, 16
CODE_ZERO = 4

# Rotation of the chip (cI, cQ), with bit value 1 for a chip of -1
ROTATION = {(0, 0): 0, (1, 0): 1, (1, 1): 2, (0, 1): 3}


# ============================================================================
# LFSR arithmetic
# ============================================================================


def parity(value):
    return bin(value).count("1") & 1


def degree(poly):
    return (poly & LFSR_MASK).bit_length()


def low_part(poly):
    """q: bit 0 set, bit j the coefficient of x^j for j = 1 to d-1."""
    width = degree(poly)
    return ((poly << 1) | 1) & ((1 << width) - 1)


def galois_step(state, poly):
    width = degree(poly)
    if width == 0:
        return state
    shifted_out = (state >> (width - 1)) & 1
    state = (state << 1) & ((1 << width) - 1)
    return state ^ low_part(poly) if shifted_out else state


def fibonacci_step(state, poly):
    width = degree(poly)
    if width == 0:
        return state
    window = state & ((1 << width) - 1)
    return (window >> 1) | (parity(window & low_part(poly)) << (width - 1))


def advance(state, poly, fibonacci, count=1):
    step = fibonacci_step if fibonacci else galois_step
    for _ in range(count):
        state = step(state, poly)
    return state


def jump_rows(jump, poly):
    """G(r) = x^r J mod p(x) for r = 0 to d-1."""
    width = degree(poly)
    rows = [jump & ((1 << width) - 1)] if width else []
    while len(rows) < width:
        rows.append(galois_step(rows[-1], poly))
    return rows


def jump(state, poly, fibonacci, jump_value):
    width = degree(poly)
    if width == 0:
        return state
    rows = jump_rows(jump_value, poly)
    window = state & ((1 << width) - 1)
    if fibonacci:
        return sum(parity(row & window) << index for index, row in enumerate(rows))
    result = 0
    for index, row in enumerate(rows):
        if window >> index & 1:
            result ^= row
    return result


def x_power_mod(exponent, poly):
    """x^N mod p(x) as a jump register value, by square and multiply."""
    width = degree(poly)
    if width == 0:
        return 0

    def multiply(left, right):
        product = 0
        for index in range(width):
            if right >> index & 1:
                product ^= left
            left = galois_step(left, poly)
        return product

    result = 1
    base = galois_step(1, poly)
    while exponent:
        if exponent & 1:
            result = multiply(result, base)
        base = multiply(base, base)
        exponent >>= 1
    return result


def bit_reverse(value, width):
    result = 0
    for _ in range(width):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


# ============================================================================
# One context
# ============================================================================


class Context:
    """Registers that the chips use, as in effect for the next step."""

    def __init__(self):
        self.registers = {offset: 0 for offset in WRITABLE if offset != JUMP_N}
        self.state_a = 0
        self.state_b = 0
        self.counter = 0

    def copy(self):
        other = Context()
        other.registers = dict(self.registers)
        other.state_a, other.state_b, other.counter = self.state_a, self.state_b, self.counter
        return other

    def chip(self, state_a, state_b, counter):
        registers = self.registers
        config = registers[CFG]
        state_a &= (1 << degree(registers[POLY_A])) - 1
        state_b &= (1 << degree(registers[POLY_B])) - 1
        if config & CFG_GOLD:
            chip_i = parity(state_a & registers[MASK_AI]) ^ parity(state_b & registers[MASK_BI])
            chip_q = parity(state_a & registers[MASK_AQ]) ^ parity(state_b & registers[MASK_BQ])
        else:
            chip_i = chip_q = 0
        if config & CFG_OVSF:
            ovsf = registers[OVSF]
            log2_sf = (ovsf >> 16) & 0xF
            spread = bit_reverse(counter & ((1 << log2_sf) - 1), log2_sf)
            orthogonal = parity(ovsf & 0x1FF & spread)
            chip_i ^= orthogonal
            chip_q ^= orthogonal
        return ROTATION[(chip_i, chip_q)] | (CODE_ZERO if config & CFG_ZERO else 0)

    def take(self, count):
        """Codes of the next count chips; the context advances past them."""
        config = self.registers[CFG]
        codes = []
        for _ in range(count):
            codes.append(self.chip(self.state_a, self.state_b, self.counter))
            self.state_a = advance(self.state_a, self.registers[POLY_A], config & CFG_FIB_A)
            self.state_b = advance(self.state_b, self.registers[POLY_B], config & CFG_FIB_B)
            self.counter = (self.counter + 1) % COUNTER_MODULO
        return codes

    def apply(self, event):
        offset, value, captured = event
        if offset == STATE_A:
            self.state_a = value
        elif offset == STATE_B:
            self.state_b = value
        elif offset == OVSF:
            self.registers[OVSF] = value & OVSF_FIELDS
            self.counter = (value >> COUNTER_SHIFT) % COUNTER_MODULO
        elif offset == JUMP_N:
            config = self.registers[CFG]
            self.state_a = jump(self.state_a, self.registers[POLY_A], config & CFG_FIB_A, captured[0])
            self.state_b = jump(self.state_b, self.registers[POLY_B], config & CFG_FIB_B, captured[1])
            self.counter = (self.counter + value) % COUNTER_MODULO
        else:
            self.registers[offset] = value


# ============================================================================
# Eight contexts with their write pipeline
# ============================================================================


class ModelOrderError(Exception):
    """A register access arrived after the model had already used later steps."""


class CodeGenerator:
    """Writes take effect for steps presented from m+3; steps consume in cycle order."""

    def __init__(self):
        self.contexts = [Context() for _ in range(CONTEXTS)]
        self.written = [{offset: 0 for offset in WRITABLE} for _ in range(CONTEXTS)]
        self.pending = []
        self.last_step = -1
        self.consumed = 0

    def write(self, context, offset, value, cycle):
        if cycle + WRITE_DELAY <= self.last_step:
            raise ModelOrderError(f"CGEN write in cycle {cycle} after a step in cycle {self.last_step}")
        value &= WRITABLE[offset]
        written = self.written[context]
        captured = (written[JUMP_A], written[JUMP_B])
        if offset != JUMP_N:
            written[offset] = value
        self.pending.append((cycle + WRITE_DELAY, context, (offset, value, captured)))

    @staticmethod
    def _settle(contexts, pending, cycle):
        """Apply the writes in effect for a step presented in cycle; return the rest."""
        index = 0
        while index < len(pending) and pending[index][0] <= cycle:
            _, context, event = pending[index]
            contexts[context].apply(event)
            index += 1
        return pending[index:]

    def consume(self, cycle, count):
        """Chips 0 to count-1 of every context for a step presented in cycle."""
        if cycle < self.last_step:
            raise ModelOrderError(f"step in cycle {cycle} after a step in cycle {self.last_step}")
        self.pending = self._settle(self.contexts, self.pending, cycle)
        self.last_step = cycle
        self.consumed += count
        return [context.take(count) for context in self.contexts]

    def peek(self, cycle, steps):
        """Contexts as a step presented in cycle would find them, after the unsettled steps before it."""
        if cycle <= self.last_step:
            raise ModelOrderError(f"CGEN read in cycle {cycle} after a step in cycle {self.last_step}")
        contexts = [context.copy() for context in self.contexts]
        pending = list(self.pending)
        for step_cycle, count in sorted(steps):
            if step_cycle >= cycle:
                break
            pending = self._settle(contexts, pending, step_cycle)
            for context in contexts:
                context.take(count)
        self._settle(contexts, pending, cycle)
        return contexts

    def read(self, context, offset, cycle, steps):
        if offset == JUMP_N:
            return 0
        if offset in (STATE_A, STATE_B, OVSF):
            current = self.peek(cycle, steps)[context]
            if offset == STATE_A:
                return current.state_a
            if offset == STATE_B:
                return current.state_b
            return (self.written[context][OVSF] & OVSF_FIELDS) | (current.counter << COUNTER_SHIFT)
        return self.written[context][offset]


class CgenRegisters(RegisterDevice):
    """CGEN page; reads settle the ALU cluster's steps before the read cycle."""

    def __init__(self, generator, cluster):
        self.generator = generator
        self.cluster = cluster

    @staticmethod
    def decode(address):
        offset = address - REG_BASE - CGEN_PAGE * PAGE_BYTES
        context, register = divmod(offset, CONTEXT_BYTES)
        if context >= CONTEXTS or register not in WRITABLE:
            return None
        return context, register

    def read(self, address, cycle):
        decoded = self.decode(address)
        if decoded is None:
            return False, 0
        self.cluster.resolve(cycle)
        steps = self.cluster.context_steps(cycle)
        return True, self.generator.read(decoded[0], decoded[1], cycle, steps)

    def write(self, address, value, cycle):
        decoded = self.decode(address)
        if decoded is None:
            return False
        self.generator.write(decoded[0], decoded[1], value, cycle)
        return True
