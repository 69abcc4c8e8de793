# ============================================================================
# mbx.py  Mailbox register page
# ============================================================================

from .iss import MASK32, PAGE_BYTES, REG_BASE, RegisterDevice

MBX_PAGE = 8
MBX_H2C_MSG = 0x00
MBX_C2H_MSG = 0x10
MBX_H2C_BELL = 0x20
MBX_C2H_BELL = 0x24
MBX_WORDS = 4

IRQ_H2C_BELL = 9
IRQ_C2H_BELL = 10

RESP_OKAY, RESP_SLVERR = 0, 2


class Mailbox(RegisterDevice):
    """Message words and doorbells, as seen by the controller and the host."""

    def __init__(self, raise_event=None):
        self.h2c = [0] * MBX_WORDS
        self.c2h = [0] * MBX_WORDS
        self.raise_event = raise_event or (lambda bit, cycle: None)

    @staticmethod
    def offset(address):
        return address - REG_BASE - MBX_PAGE * PAGE_BYTES

    def value(self, offset):
        if MBX_H2C_MSG <= offset < MBX_H2C_MSG + 4 * MBX_WORDS and offset % 4 == 0:
            return self.h2c[(offset - MBX_H2C_MSG) // 4]
        if MBX_C2H_MSG <= offset < MBX_C2H_MSG + 4 * MBX_WORDS and offset % 4 == 0:
            return self.c2h[(offset - MBX_C2H_MSG) // 4]
        if offset in (MBX_H2C_BELL, MBX_C2H_BELL):
            return 0
        return None

    # ------------------------------------------------------------------------
    # Controller side
    # ------------------------------------------------------------------------

    def read(self, address, cycle):
        value = self.value(self.offset(address))
        return (False, 0) if value is None else (True, value)

    def write(self, address, value, cycle):
        offset = self.offset(address)
        if self.value(offset) is None:
            return False
        if MBX_C2H_MSG <= offset < MBX_C2H_MSG + 4 * MBX_WORDS:
            self.c2h[(offset - MBX_C2H_MSG) // 4] = value & MASK32
        elif offset == MBX_C2H_BELL:
            self.raise_event(IRQ_C2H_BELL, cycle)
        return True

    # ------------------------------------------------------------------------
    # Host side
    # ------------------------------------------------------------------------

    def host_read(self, address, cycle):
        value = self.value(self.offset(address))
        return (RESP_SLVERR, 0) if value is None else (RESP_OKAY, value)

    def host_write(self, address, value, strobe, cycle):
        offset = self.offset(address)
        if self.value(offset) is None or strobe != 0xF:
            return RESP_SLVERR
        if MBX_H2C_MSG <= offset < MBX_H2C_MSG + 4 * MBX_WORDS:
            self.h2c[(offset - MBX_H2C_MSG) // 4] = value & MASK32
        elif offset == MBX_H2C_BELL:
            self.raise_event(IRQ_H2C_BELL, cycle)
        return RESP_OKAY
