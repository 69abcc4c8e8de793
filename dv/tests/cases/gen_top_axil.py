#!/usr/bin/env python3
# ============================================================================
# gen_top_axil.py  Host register checks from the model's register map
# ============================================================================

import argparse
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from mbp_model import iss  # noqa: E402

PAGE = {name: iss.REG_BASE + index * iss.PAGE_BYTES for index, name in enumerate(
    ["GLB", "EVT", "XBAR", "DMA", "VALU", "VMAC", "CGEN", "DFE", "MBX"])}

# ============================================================================
# Host view of the register map
# ============================================================================

# Writable bits of RW registers, by page and offset inside a repeated block
CGEN_MASKS = {0x00: 0x1FF_FFFF, 0x04: 0x1FF_FFFF, 0x08: 0x1FF_FFFF, 0x0C: 0x1FF_FFFF, 0x10: 0x1FF_FFFF,
              0x14: 0x1FF_FFFF, 0x18: 0x1FF_FFFF, 0x1C: 0x1FF_FFFF, 0x20: 0x1FFF_01FF, 0x24: 0x1FF_FFFF,
              0x28: 0x1FF_FFFF, 0x30: 0x1F}
DFE_MASKS = {0x00: 0xF, 0x04: 0x7F, 0x08: 0xF77, 0x0C: 0xFFF, 0x10: 0xFFFF_FFFF, 0x14: 0xFFFF, 0xE0: 0x1,
             0xE4: 0xFFFF_FFFF, 0xE8: 0xFFFF_FFFF}
DFE_GROUP_MASKS = {0x404: 0xF}
EVT_MASKS = {0x004: 0x3FFF, 0x008: 0x3FFF, 0x00C: 0xFFFF}
TRIGGER_MASKS = {0x0: 0x30, 0x4: 0xFFFF_FFFF, 0x8: 0xFFFF, 0xC: 0xFFFC}


def host_entry(address, access, reset):
    """(kind, reset, mask, gated) of one register as the host sees it."""
    page = (address - iss.REG_BASE) // iss.PAGE_BYTES
    offset = (address - iss.REG_BASE) % iss.PAGE_BYTES
    gated = page in (4, 5, 6) or (page == 1 and offset >= 0x100)
    mask = 0
    kind = access
    if access == iss.HOST_ONLY:
        kind = iss.WO if offset == 0x20 else iss.RW
    elif page == 8 and access == iss.RW:
        kind = "HRO"
    elif access == iss.NO_CTL_WRITE:
        kind, reset = "CTRL", 1
    if address == PAGE["VMAC"] + 0x28:
        kind = iss.W1C
    if address == PAGE["GLB"] + 0x00C:
        reset = 1

    if kind == iss.RW:
        if page == 1:
            mask = EVT_MASKS.get(offset) or TRIGGER_MASKS[offset % 16]
        elif page == 2:
            mask = 0xFFFF_FFFF
        elif page == 3:
            mask = 0xFFFF_FFF0
        elif page == 6:
            mask = CGEN_MASKS[offset % 64]
        elif page == 7:
            mask = DFE_GROUP_MASKS[offset] if offset >= 0x400 else DFE_MASKS.get(offset % 256, 0xFFFF)
        elif page == 8:
            mask = 0xFFFF_FFFF
    return kind, reset, mask, gated


# Offsets that name no register, and addresses outside the map
SLVERR_ADDRESSES = [
    PAGE["GLB"] + 0x014, PAGE["GLB"] + 0xFFC, PAGE["EVT"] + 0x028, PAGE["EVT"] + 0x200,
    PAGE["XBAR"] + 0x008, PAGE["XBAR"] + 0x080, PAGE["DMA"] + 0x018, PAGE["MBX"] + 0x028,
]
DFE_SLVERR_ADDRESSES = [PAGE["DFE"] + 0x024, PAGE["DFE"] + 0x0C0, PAGE["DFE"] + 0x0F4, PAGE["DFE"] + 0x324,
                        PAGE["DFE"] + 0x40C, PAGE["DFE"] + 0x500]
GATED_SLVERR_ADDRESSES = [PAGE["VALU"] + 0x014, PAGE["VALU"] + 0x020]
CGEN_SLVERR_ADDRESSES = [PAGE["CGEN"] + 0x034, PAGE["CGEN"] + 0x200]
DECERR_ADDRESSES = [0x1_2000, 0x1_FFFC, 0x2_9000, 0x2_F000, 0x3_0000, 0x3_FFFC]

# Build option that removes a page
OPTION_NONE, OPTION_DFE, OPTION_CGEN = "OPT_NONE", "OPT_DFE", "OPT_CGEN"

# ============================================================================
# Hooks file
# ============================================================================

KIND_CODES = {iss.RO: "REG_RO", iss.RW: "REG_RW", iss.W1C: "REG_W1C", iss.WO: "REG_WO", iss.RC: "REG_RC",
              "HRO": "REG_HRO", "CTRL": "REG_CTRL", "BUILD": "REG_BUILD"}


def page_offset(address):
    return (address - iss.REG_BASE) // iss.PAGE_BYTES, (address - iss.REG_BASE) % iss.PAGE_BYTES


def register_entries():
    """One table row per register: address, kind, reset, mask, write value of all ones, gated."""
    rows = []
    for address in sorted(iss.REGISTER_TABLE):
        access, reset = iss.REGISTER_TABLE[address]
        kind, reset, mask, gated = host_entry(address, access, reset)
        page, offset = page_offset(address)
        trigger_config = page == 1 and offset >= 0x100 and offset % 16 == 0
        ones = 0xFFFF_FFFE if trigger_config else 0xFFFF_FFFF
        if address == PAGE["GLB"] + 0x004:
            kind = "BUILD"
        option = {6: OPTION_CGEN, 7: OPTION_DFE}.get(page, OPTION_NONE)
        rows.append(
            f"      '{{18'h{address:05X}, {KIND_CODES[kind]}, 32'h{reset:08X}, 32'h{mask:08X}, 32'h{ones:08X}, "
            f"1'b{int(gated)}, {option}}}"
        )
    return rows


def error_lines(addresses, resp):
    return "\n".join(f"    check_error(18'h{address:05X}, {resp});" for address in addresses)


def absent_lines(addresses):
    return "\n".join(f"    check_absent(18'h{address:05X});" for address in addresses)


def hooks_text():
    text = TEMPLATE
    rows = register_entries()
    text = text.replace("@COUNT@", str(len(rows)))
    text = text.replace("@TABLE@", ",\n".join(rows))
    text = text.replace("@SLVERR@", error_lines(SLVERR_ADDRESSES, "RESP_SLVERR"))
    text = text.replace("@DFE_SLVERR@", error_lines(DFE_SLVERR_ADDRESSES, "RESP_SLVERR"))
    text = text.replace("@DFE_ZERO@", absent_lines(DFE_SLVERR_ADDRESSES))
    text = text.replace("@GATED_SLVERR@", error_lines(GATED_SLVERR_ADDRESSES, "RESP_SLVERR"))
    text = text.replace("@CGEN_SLVERR@", error_lines(CGEN_SLVERR_ADDRESSES, "RESP_SLVERR"))
    text = text.replace("@CGEN_ZERO@", absent_lines(CGEN_SLVERR_ADDRESSES))
    text = text.replace("@DECERR@", error_lines(DECERR_ADDRESSES, "RESP_DECERR"))
    return text


TEMPLATE = """// ============================================================================
// top_axil_regs.svh  Host register checks, made by gen_top_axil.py
// ============================================================================

  typedef enum logic [2:0] {
    REG_RO,
    REG_RW,
    REG_W1C,
    REG_WO,
    REG_RC,
    REG_HRO,
    REG_CTRL,
    REG_BUILD
  } reg_kind_e;

  typedef enum logic [1:0] {
    OPT_NONE,
    OPT_DFE,
    OPT_CGEN
  } reg_option_e;

  typedef struct packed {
    logic [17:0] addr;
    reg_kind_e   kind;
    logic [31:0] reset_value;
    logic [31:0] mask;
    logic [31:0] ones;
    logic        gated;
    reg_option_e option;
  } reg_entry_t;

  // Gated registers answer SLVERR while the core is in reset
  localparam int unsigned REGISTER_COUNT = @COUNT@;
  localparam reg_entry_t REGISTERS[REGISTER_COUNT] = '{
@TABLE@
  };

  localparam logic [17:0] REG_EVT_IRQ_STATUS = 18'h2_1000;
  localparam logic [17:0] REG_XBAR_OWN_CMD = 18'h2_2000;
  localparam logic [17:0] REG_XBAR_OWN_TABLE = 18'h2_2004;
  localparam logic [17:0] REG_MBX_H2C_MSG0 = 18'h2_8000;
  localparam logic [17:0] REG_MBX_C2H_MSG1 = 18'h2_8014;
  localparam logic [17:0] REG_MBX_H2C_BELL = 18'h2_8020;
  localparam logic [17:0] REG_MBX_C2H_BELL = 18'h2_8024;
  localparam logic [17:0] REG_GLB_CTRL = 18'h2_0008;
  localparam logic [17:0] REG_GLB_STATUS = 18'h2_000C;
  localparam logic [17:0] REG_DTCM_WORD = 18'h1_1000;
  localparam logic [31:0] BURST_LAST = 32'd24;
  localparam int unsigned BURST_READS = 150;
  localparam int unsigned HARD_RESET_CYCLES = 8;

  // ==========================================================================
  // Build options
  // ==========================================================================

  function automatic logic [31:0] build_value();
    build_value = '0;
    build_value[BUILD_HAS_DFE] = HAS_DFE;
    build_value[BUILD_HAS_CGEN] = HAS_CGEN;
    build_value[BUILD_HAS_BUTTERFLY] = HAS_BUTTERFLY;
  endfunction

  function automatic bit page_built(input reg_option_e option);
    case (option)
      OPT_DFE: page_built = HAS_DFE;
      OPT_CGEN: page_built = HAS_CGEN;
      default: page_built = 1'b1;
    endcase
  endfunction

  // A page removed by its build option reads as zero and ignores writes.
  // The absent CGEN page keeps the core reset gate of its slot.
  function automatic reg_entry_t as_built(input reg_entry_t entry);
    as_built = entry;
    if (entry.kind == REG_BUILD) begin
      as_built.kind = REG_RO;
      as_built.reset_value = build_value();
    end
    if (!page_built(entry.option)) begin
      as_built.kind = REG_RO;
      as_built.reset_value = '0;
      as_built.mask = '0;
    end
  endfunction

  // ==========================================================================
  // Checks of one register
  // ==========================================================================

  // Registers of the VALU, VMAC and CGEN pages and the triggers answer
  // SLVERR during a core reset, and a write then must change nothing.
  task automatic check_register_in_reset(input logic [17:0] addr, input reg_kind_e kind,
                                         input logic [31:0] reset_value, input logic [31:0] mask,
                                         input logic [31:0] ones, input bit gated);
    logic [31:0] data;
    if (gated) begin
      host.read(addr, data, RESP_SLVERR);
      host.write(addr, 32'hFFFF_FFFF, 4'hF, RESP_SLVERR);
      return;
    end
    check_register(addr, kind, reset_value, mask, ones, gated);
  endtask

  // The ARM bit of a trigger is never written, because an armed trigger
  // would wait for a sample.
  task automatic check_register(input logic [17:0] addr, input reg_kind_e kind,
                                input logic [31:0] reset_value, input logic [31:0] mask,
                                input logic [31:0] ones, input bit gated);
    host.read_check(addr, reset_value);
    case (kind)
      REG_RO, REG_HRO: begin
        host.write(addr, ~reset_value);
        host.read_check(addr, reset_value);
      end
      REG_RW: begin
        host.write(addr, ones);
        host.read_check(addr, mask);
        host.write(addr, 32'h0);
        host.read_check(addr, 32'h0);
        host.write(addr, reset_value);
        host.read_check(addr, reset_value);
      end
      REG_W1C: begin
        host.write(addr, 32'hFFFF_FFFF);
        host.read_check(addr, reset_value);
      end
      REG_CTRL: begin
        host.write(addr, reset_value);
        host.read_check(addr, reset_value);
      end
      default: ;
    endcase
  endtask

  task automatic check_error(input logic [17:0] addr, input logic [1:0] resp);
    logic [31:0] data;
    host.read(addr, data, resp);
    host.write(addr, 32'h0, 4'hF, resp);
  endtask

  task automatic check_absent(input logic [17:0] addr);
    host.write(addr, 32'hFFFF_FFFF);
    host.read_check(addr, 32'h0);
  endtask

  // ==========================================================================
  // Core in reset
  // ==========================================================================

  task automatic check_map_in_reset();
    reg_entry_t entry;
    for (int unsigned index = 0; index < REGISTER_COUNT; index++) begin
      entry = as_built(REGISTERS[index]);
      check_register_in_reset(entry.addr, entry.kind, entry.reset_value, entry.mask, entry.ones,
                              entry.gated);
    end
  endtask

  task automatic check_commands_in_reset();
    logic [31:0] data;

    // Ownership commands
    host.write(REG_XBAR_OWN_CMD, 32'h0000_3070);
    clkrst.wait_cycles(4);
    host.read_check(REG_XBAR_OWN_TABLE, 32'h3000_0000, 32'hF000_0000);
    host.write(REG_XBAR_OWN_CMD, 32'h0000_1070, 4'hF, RESP_SLVERR);
    host.write(REG_XBAR_OWN_CMD, 32'h0000_3172, 4'hF, RESP_SLVERR);
    host.write(REG_XBAR_OWN_CMD, 32'h0000_0371);
    clkrst.wait_cycles(4);
    host.read_check(REG_XBAR_OWN_TABLE, 32'h0000_0000);

    // Doorbells
    host.write(REG_MBX_H2C_BELL, 32'h1);
    host.read_check(REG_EVT_IRQ_STATUS, 32'h0000_0200);
    host.write(REG_EVT_IRQ_STATUS, 32'h0000_0200);
    host.read_check(REG_EVT_IRQ_STATUS, 32'h0);
    host.write(REG_MBX_C2H_BELL, 32'h1);
    host.read_check(REG_EVT_IRQ_STATUS, 32'h0);

    // Strobes
    host.write(REG_MBX_H2C_MSG0, 32'h1234_5678, 4'h7, RESP_SLVERR);
    host.read_check(REG_MBX_H2C_MSG0, 32'h0);
    host.write(REG_DTCM_WORD, 32'h0102_0304);
    host.write(REG_DTCM_WORD, 32'hAABB_CCDD, 4'h2);
    host.read_check(REG_DTCM_WORD, 32'h0102_CC04);

    // Unmapped offsets and regions
@SLVERR@
@DECERR@
    if (HAS_DFE) begin
@DFE_SLVERR@
    end else begin
@DFE_ZERO@
    end
  endtask

  // ==========================================================================
  // Core running
  // ==========================================================================

  // The controller stores 1 to BURST_LAST to MBX_C2H_MSG1 in back-to-back
  // cycles, so a host read can only be served between bursts.
  task automatic check_shared_register();
    logic [31:0] data;
    int unsigned served = 0;
    for (int unsigned index = 0; index < BURST_READS; index++) begin
      host.read(REG_MBX_C2H_MSG1, data);
      if (data == BURST_LAST) served++;
      else if (data != 32'h0) begin
        note_error($sformatf("MBX_C2H_MSG1 read 0x%h in cycle %0d, inside a controller burst", data,
                             host.last_r_cycle));
      end
      host.write(REG_MBX_C2H_MSG1, 32'hDEAD_0000 | index);
    end
    if (served == 0) note_error("no host read of MBX_C2H_MSG1 overlapped the controller bursts");
  endtask

  task automatic check_map_running();
    logic [31:0] data;
    reg_entry_t  entry;
    host.read_check(REG_GLB_CTRL, 32'h0);
    host.read_check(REG_GLB_STATUS, 32'h0, 32'h7);
    host.read(REG_DTCM_WORD, data, RESP_SLVERR);
    host.write(REG_DTCM_WORD, 32'h0, 4'hF, RESP_SLVERR);
    host.read(18'h0_0000, data, RESP_SLVERR);
    for (int unsigned index = 0; index < REGISTER_COUNT; index++) begin
      entry = as_built(REGISTERS[index]);
      if (entry.gated) begin
        check_register(entry.addr, entry.kind, entry.reset_value, entry.mask, entry.ones,
                       entry.gated);
      end
    end
@GATED_SLVERR@
    if (HAS_CGEN) begin
@CGEN_SLVERR@
    end else begin
@CGEN_ZERO@
    end
  endtask

  // ==========================================================================
  // Hard reset in the middle of host traffic
  // ==========================================================================

  task automatic check_hard_reset();
    longint unsigned reset_cycle;
    logic [31:0] data;
    logic [ 1:0] resp;

    host.write(REG_MBX_H2C_MSG0 + 18'h4, 32'h5A5A_0001);
    reset_cycle = cycle + 40;
    fork
      clkrst.reset_at(reset_cycle, HARD_RESET_CYCLES);
    join_none
    for (int unsigned index = 0; cycle < reset_cycle; index++) begin
      host.try_write(REG_MBX_H2C_MSG0 + 18'h8, index, 4'hF, resp);
      host.try_read(REG_MBX_H2C_MSG0 + 18'h4, data, resp);
    end

    // First cycle after the reset
    host.read_at(reset_cycle + HARD_RESET_CYCLES, REG_MBX_H2C_MSG0 + 18'h4, data);
    if (data !== 32'h0) note_error($sformatf("MBX_H2C_MSG1 0x%h after a hard reset", data));
    host.read_check(REG_GLB_CTRL, 32'h1);
    host.read_check(REG_GLB_STATUS, 32'h1);
    host.read_check(REG_XBAR_OWN_TABLE, 32'h0);
  endtask

  // ==========================================================================
  // Hooks
  // ==========================================================================

  task automatic hook_configure();
  endtask

  task automatic hook_before_release();
    check_map_in_reset();
    check_commands_in_reset();
  endtask

  task automatic hook_running();
    check_shared_register();
    check_map_running();
    wait (program_done);
  endtask

  task automatic hook_after_end();
    check_hard_reset();
  endtask
"""


def main():
    parser = argparse.ArgumentParser(description="Write the host register checks of the top-level AXI4-Lite test.")
    parser.add_argument("--out", default=os.path.join(HERE, "top_axil_regs.svh"))
    args = parser.parse_args()
    with open(args.out, "w", encoding="ascii") as hooks:
        hooks.write(hooks_text())

    # The project keeps SystemVerilog in the formatter's layout
    formatter = shutil.which("verible-verilog-format")
    if formatter is None:
        print("gen_top_axil: verible-verilog-format is not on PATH", file=sys.stderr)
        return 1
    return subprocess.run([formatter, "--inplace", args.out], check=False).returncode


if __name__ == "__main__":
    sys.exit(main())
