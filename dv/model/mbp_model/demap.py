# ============================================================================
# demap.py  Soft-bit demapper arithmetic and byte packing, bit-true
# ============================================================================

from .calu import round_shift, s16, unpack

# ============================================================================
# Operand and configuration fields
# ============================================================================

BPSK, QPSK, QAM16, QAM64 = range(4)
CONST_NAMES = {BPSK: "bpsk", QPSK: "qpsk", QAM16: "qam16", QAM64: "qam64"}
BITS = {BPSK: 1, QPSK: 2, QAM16: 4, QAM64: 6}
CONST_MASK = 3
WEIGHT_CONST = 1 << 2

AMP_MASK = 0x7FFF
SHIFT_LSB = 16
SHIFT_MASK = 0x1F
LLR_LIMIT = 127
BYTES_PER_WORD = 4
QAM64_RATE = 2


def constellation(operand):
    return operand & CONST_MASK


def weight_from_b(operand):
    return not operand & WEIGHT_CONST


def scale_fields(word):
    """(a, sh) of DEMAP_SCALE."""
    return word & AMP_MASK, (word >> SHIFT_LSB) & SHIFT_MASK


def constant_weight(word):
    return s16(word)


# ============================================================================
# Terms and LLRs
# ============================================================================


def sign(value):
    return -1 if value < 0 else 1


def g_term(value, amp):
    if abs(value) <= 2 * amp:
        return value
    return 2 * value - 2 * amp * sign(value)


def f_term(y, amp):
    if y <= 2 * amp:
        return y
    if y <= 4 * amp:
        return 2 * y - 2 * amp
    if y <= 6 * amp:
        return 3 * y - 6 * amp
    return 4 * y - 12 * amp


def h_term(y, amp):
    if y <= 2 * amp:
        return 6 * amp - 2 * y
    if y <= 6 * amp:
        return 4 * amp - y
    return 10 * amp - 2 * y


def k_term(y, amp):
    return y - 2 * amp if y <= 4 * amp else 6 * amp - y


def terms(const, amp, in_phase, quadrature):
    """Integer terms T of bits 0 to Q-1 of one symbol."""
    if const == BPSK:
        return [in_phase + quadrature]
    if const == QPSK:
        return [in_phase, quadrature]
    y_i, y_q = abs(in_phase), abs(quadrature)
    if const == QAM16:
        return [g_term(in_phase, amp), g_term(quadrature, amp), 2 * amp - y_i, 2 * amp - y_q]
    return [
        sign(in_phase) * f_term(y_i, amp),
        sign(quadrature) * f_term(y_q, amp),
        h_term(y_i, amp),
        h_term(y_q, amp),
        k_term(y_i, amp),
        k_term(y_q, amp),
    ]


def values(const, amp, weight, in_phase, quadrature):
    """Exact max-log values V = w' T, where a negative weight counts as zero."""
    clipped = max(weight, 0)
    return [clipped * term for term in terms(const, amp, in_phase, quadrature)]


def llr(value, shift):
    return max(-LLR_LIMIT, min(LLR_LIMIT, round_shift(value, shift)))


def llrs(const, amp, shift, weight, in_phase, quadrature):
    return [llr(value, shift) for value in values(const, amp, weight, in_phase, quadrature)]


def symbol_llrs(const, scale_word, weight, a_word):
    """LLRs of the symbol in sample word a_word."""
    amp, shift = scale_fields(scale_word)
    in_phase, quadrature = unpack(a_word)
    return llrs(const, amp, shift, weight, in_phase, quadrature)


# ============================================================================
# Byte packing
# ============================================================================


def word_count(length, const):
    """W = ceil(LQ / 4) words of an operation of L symbols."""
    return -(-length * BITS[const] // BYTES_PER_WORD)


def pack(llr_bytes):
    """S words of a byte stream, the last one padded with zero bytes."""
    words = []
    for first in range(0, len(llr_bytes), BYTES_PER_WORD):
        word = 0
        for place, value in enumerate(llr_bytes[first : first + BYTES_PER_WORD]):
            word |= (value & 0xFF) << (8 * place)
        words.append(word)
    return words


def step_words(length, const, per_step):
    """Word indices that each step of per_step symbols completes.

    Step g completes the words floor(B(g) / 4) to floor(B(g+1) / 4) - 1,
    and the last step also the padded last word.
    """
    bits = BITS[const]
    steps = -(-length // per_step)
    result = []
    for step in range(steps):
        first = bits * min(length, step * per_step) // BYTES_PER_WORD
        if step == steps - 1:
            end = word_count(length, const)
        else:
            end = bits * min(length, (step + 1) * per_step) // BYTES_PER_WORD
        result.append(list(range(first, end)))
    return result


def word_value(index, const, symbol_bytes):
    """Word index, from a function that gives the LLR bytes of a symbol or None past the last symbol."""
    bits = BITS[const]
    word = 0
    for place in range(BYTES_PER_WORD):
        byte = BYTES_PER_WORD * index + place
        values_of_symbol = symbol_bytes(byte // bits)
        if values_of_symbol is None:
            break
        word |= (values_of_symbol[byte % bits] & 0xFF) << (8 * place)
    return word


def demap(const, scale_word, weights, a_words):
    """S words of a whole DEMAP over sample words, with one weight per symbol."""
    llr_bytes = []
    for weight, a_word in zip(weights, a_words):
        llr_bytes.extend(symbol_llrs(const, scale_word, weight, a_word))
    return pack(llr_bytes)
