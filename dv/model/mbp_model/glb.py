# ============================================================================
# glb.py  Global register page
# ============================================================================

from .iss import BuildOptions, PAGE_BYTES, REG_BASE, RegisterDevice

GLB_PAGE = 0
GLB_ID = 0x000
GLB_BUILD = 0x004
GLB_CTRL = 0x008
GLB_STATUS = 0x00C
GLB_VERSION = 0x010

GLB_ID_VALUE = 0x4D42_5001
GLB_VERSION_VALUE = 0x0000_0100
CORE_RST = 1
STATUS_CORE_RESET = 1
STATUS_ALU_FAULT = 2
STATUS_MAC_FAULT = 4
STATUS_DMA_BUSY = 8

RESP_OKAY, RESP_SLVERR = 0, 2


class Global(RegisterDevice):
    """Identification, build options, core reset and summary status."""

    def __init__(self, build=None, has_dfe=True, alu_faulted=None, mac_faulted=None, dma_busy=None):
        self.build = build or BuildOptions()
        self.has_dfe = has_dfe
        self.core_reset = True
        self.alu_faulted = alu_faulted or (lambda cycle: False)
        self.mac_faulted = mac_faulted or (lambda cycle: False)
        self.dma_busy = dma_busy or (lambda cycle: False)

    @staticmethod
    def offset(address):
        return address - REG_BASE - GLB_PAGE * PAGE_BYTES

    def build_word(self):
        return int(self.has_dfe) | int(self.build.has_cgen) << 1 | int(self.build.has_butterfly) << 2

    def value(self, offset, cycle):
        if offset == GLB_ID:
            return GLB_ID_VALUE
        if offset == GLB_BUILD:
            return self.build_word()
        if offset == GLB_VERSION:
            return GLB_VERSION_VALUE
        if offset == GLB_CTRL:
            return int(self.core_reset)
        if offset == GLB_STATUS:
            value = STATUS_CORE_RESET if self.core_reset else 0
            if self.alu_faulted(cycle):
                value |= STATUS_ALU_FAULT
            if self.mac_faulted(cycle):
                value |= STATUS_MAC_FAULT
            if self.dma_busy(cycle):
                value |= STATUS_DMA_BUSY
            return value
        return None

    # ------------------------------------------------------------------------
    # Controller side
    # ------------------------------------------------------------------------

    def read(self, address, cycle):
        value = self.value(self.offset(address), cycle)
        return (False, 0) if value is None else (True, value)

    def write(self, address, value, cycle):
        offset = self.offset(address)
        return offset in (GLB_ID, GLB_BUILD, GLB_STATUS, GLB_VERSION)

    # ------------------------------------------------------------------------
    # Host side
    # ------------------------------------------------------------------------

    def host_read(self, address, cycle):
        value = self.value(self.offset(address), cycle)
        return (RESP_SLVERR, 0) if value is None else (RESP_OKAY, value)

    def host_write(self, address, value, strobe, cycle):
        offset = self.offset(address)
        if self.value(offset, cycle) is None or strobe != 0xF:
            return RESP_SLVERR
        if offset == GLB_CTRL:
            self.core_reset = bool(value & CORE_RST)
        return RESP_OKAY
