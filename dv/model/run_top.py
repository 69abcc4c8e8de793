#!/usr/bin/env python3
# ============================================================================
# run_top.py  Predicted traces and memory images of a top-level program
# ============================================================================

import argparse
import bisect
import json
import os
import random
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mbp_model import cmac, demap, dfe, evt, iss, xbar  # noqa: E402
from mbp_model.cgen import CgenRegisters, CodeGenerator, ModelOrderError  # noqa: E402
from mbp_model.ctl_timing import Commit, Controller, ModelError  # noqa: E402
from mbp_model.dma import AxiLog, Dma, DmaModelError, SystemMemory, read_rows, ROW_BYTES  # noqa: E402
from mbp_model.glb import Global  # noqa: E402
from mbp_model.mbx import MBX_H2C_BELL, MBX_PAGE, Mailbox  # noqa: E402
from mbp_model.scenario import Scenario, number  # noqa: E402
from mbp_model.vmac import MacCluster, VmacRegisters  # noqa: E402
from mbp_model.vseq import CAUSE_REFUSED, ENTER_DELAY, AluCluster, UnsupportedError, VseqRegisters  # noqa: E402

MASK128 = (1 << 128) - 1
ABORT_CUT = -1
FINAL = 1 << 62

# ============================================================================
# Setup file
# ============================================================================


def sample_words(spec, test_seed=None):
    """Sample words of one generated block; a test seed gives every seed of a run its own samples."""
    count = number(spec["count"])
    kind = spec.get("kind", "random")
    seed = number(spec.get("seed", 1))
    generator = random.Random(seed if test_seed is None else f"{seed}:{test_seed}")
    words = []
    for index in range(count):
        if kind == "random":
            words.append(generator.getrandbits(32))
        elif kind == "small":
            in_phase = generator.randint(-2048, 2047)
            quadrature = generator.randint(-2048, 2047)
            words.append(((in_phase & 0xFFFF) << 16) | (quadrature & 0xFFFF))
        elif kind == "extreme":
            parts = [generator.choice((-32768, 32767, -32767, 0, 1, -1)) for _ in range(2)]
            words.append(((parts[0] & 0xFFFF) << 16) | (parts[1] & 0xFFFF))
        elif kind == "constant":
            words.append(number(spec["value"]) & 0xFFFF_FFFF)
        elif kind == "ramp":
            words.append(((index & 0xFFFF) << 16) | ((-index) & 0xFFFF))
        elif kind == "row_address":
            row = number(spec["address"]) + ROW_BYTES * (index // 4)
            words.append([row, ~row, row ^ 0x5A5A_0002, row ^ 0xA5A5_0003][index % 4] & 0xFFFF_FFFF)
        elif kind == "gauss":
            rms = float(spec["rms"])
            parts = [max(-32768, min(32767, round(generator.gauss(0.0, rms)))) for _ in range(2)]
            words.append(((parts[0] & 0xFFFF) << 16) | (parts[1] & 0xFFFF))
        else:
            raise ValueError(f"unknown sample kind {kind}")
    return words


def place_words(rows, address, words):
    if address % ROW_BYTES:
        raise ValueError(f"block at {address:#x} is not 16-byte aligned")
    for index, word in enumerate(words):
        byte = address + 4 * index
        row = byte // ROW_BYTES
        lane = (byte >> 2) & 3
        value = rows.get(row, 0) & ~(0xFFFF_FFFF << (32 * lane)) & MASK128
        rows[row] = value | ((word & 0xFFFF_FFFF) << (32 * lane))


def descriptor_row(spec):
    direction = {"load": 0, "save": 1}[spec.get("direction", "load")]
    words = [
        number(spec.get("next", 0)),
        number(spec["system"]),
        (number(spec["offset"]) & 0xFFF) | ((number(spec["bank"]) & 7) << 12) | ((number(spec["rows"]) & 0x7FF) << 16),
        direction | (int(bool(spec.get("interrupt", False))) << 1) | (int(bool(spec.get("last", False))) << 2),
    ]
    return sum((word & 0xFFFF_FFFF) << (32 * k) for k, word in enumerate(words))


def build_memory(setup, image_path, test_seed=None):
    rows = read_rows(image_path) if image_path else {}
    for block in setup.get("samples", []):
        place_words(rows, number(block["address"]), sample_words(block, test_seed))
    for block in setup.get("words", []):
        place_words(rows, number(block["address"]), [number(word) for word in block["values"]])
    for spec in setup.get("descriptors", []):
        address = number(spec["address"])
        if address % ROW_BYTES:
            raise ValueError(f"descriptor at {address:#x} is not 16-byte aligned")
        rows[address // ROW_BYTES] = descriptor_row(spec)
    memory = SystemMemory(rows)
    for error in setup.get("axi_errors", []):
        memory.errors[number(error["address"]) // ROW_BYTES] = {"slverr": 2, "decerr": 3}[error.get("resp", "slverr")]
    return memory


# ============================================================================
# Block model
# ============================================================================


class AbsentPage(iss.RegisterDevice):
    """A page removed by a build option: every offset reads zero and takes writes."""

    def read(self, address, cycle):
        return True, 0

    def write(self, address, value, cycle):
        return True


class MeasuredCommits:
    """Commit lines of the RTL, used only for the DMA registers that a load reads while the DMA is busy.

    A core reset restarts the cycle count, so the log is split into one
    segment per run where the cycle goes back.
    """

    def __init__(self, path):
        self.segments = []
        previous = None
        with open(path, encoding="ascii") as log:
            for line_number, line in enumerate(log, start=1):
                fields = line.split()
                if not fields:
                    continue
                if len(fields) != 5:
                    raise ValueError(f"{path}:{line_number}: expected PC INSN RD VALUE CYCLE")
                pc, insn, rd, cycle = int(fields[0], 16), int(fields[1], 16), int(fields[2]), int(fields[4])
                value = int(fields[3], 16) if set(fields[3].lower()) <= set("0123456789abcdef") else None
                if previous is None or cycle < previous:
                    self.segments.append({})
                self.segments[-1][cycle] = (pc, insn, rd, value)
                previous = cycle
        self.segment = 0

    def load_value(self, memory_cycle):
        """Value of the load whose memory stage is memory_cycle, or None."""
        if self.segment >= len(self.segments):
            return None
        commit = self.segments[self.segment].get(memory_cycle + 1)
        if commit is None or commit[1] & 0x7F != iss.OPC_LOAD:
            return None
        return commit[3]


class CoreResetSignal(Exception):
    """The program stored the word after which the host resets the core."""

    def __init__(self, cycle):
        super().__init__(f"core reset signal in cycle {cycle}")
        self.cycle = cycle


class SignalledMailbox(Mailbox):
    def __init__(self, raise_event, signal=None):
        super().__init__(raise_event)
        self.signal = signal

    def write(self, address, value, cycle):
        ok = super().write(address, value, cycle)
        if self.signal and (address, value) == self.signal:
            self.signal = None
            raise CoreResetSignal(cycle)
        return ok


class TopModel:
    def __init__(self, words, data, memory, max_cycles, measured=None, core_reset=None, build=None, antennas=(), write_responses=None):
        self.words = words
        self.build = build or iss.BuildOptions()
        self.max_cycles = max_cycles
        self.measured = measured
        self.core_reset = core_reset or {}
        self.registers = iss.SpecRegisters()
        self.ownership = xbar.Ownership()
        self.banks = xbar.Banks()

        # Front end and triggers
        self.events = evt.Events(before_status=lambda cycle: self.mac.advance_fifo(cycle))
        self.front_end = dfe.FrontEnd(self.ownership, self.banks, raise_event=self.raise_event, report=self.events.report)
        self.events.front_end = self.front_end
        self.front_end.before = self.settle_clusters
        self.schedules = []
        if len(antennas) > dfe.CHANNELS:
            raise dfe.FrontEndError(f"{len(antennas)} antenna entries for {dfe.CHANNELS} channels")
        for channel, spec in enumerate(antennas):
            beats = dfe.beat_schedule(spec) if spec else []
            self.schedules.append(beats)
            self.front_end.load_beats(channel, beats)

        # Clusters and code generator
        self.codegen = CodeGenerator()
        self.alu = AluCluster(self.ownership, self.banks, codegen=self.codegen)
        self.mac = MacCluster(self.ownership, self.banks, self.raise_event)
        self.earlier_macs = []
        self.join_clusters()

        self.dma = Dma(
            memory,
            self.ownership,
            self.banks,
            before_start=self.before_dma,
            load_probe=measured.load_value if measured else None,
            raise_event=self.raise_event,
        )
        self.dma.write_responses = write_responses
        signal = None
        if self.core_reset:
            signal = (number(self.core_reset["signal_address"]), number(self.core_reset["signal_value"]))
        self.mailbox = SignalledMailbox(self.raise_event, signal)
        self.glb = Global(
            build=self.build,
            alu_faulted=lambda cycle: self.alu.faulted(cycle),
            mac_faulted=lambda cycle: self.mac.faulted(cycle),
            dma_busy=lambda cycle: self.dma.busy(cycle, probe=False),
        )
        self.glb.core_reset = False

        # Register pages
        self.registers.attach(0, self.glb)
        self.registers.attach(1, self.events)
        xbar_page = xbar.XbarRegisters(self.ownership, self.banks)
        xbar_page.clusters = lambda: [self.alu, self.mac]
        xbar_page.before_count = lambda cycle: self.front_end.advance(cycle - 1)
        self.registers.attach(2, xbar_page)
        self.registers.attach(3, self.dma)
        self.registers.attach(4, VseqRegisters(self.alu))
        self.registers.attach(5, VmacRegisters(self.mac))
        self.attach_codegen()
        self.registers.attach(7, self.front_end)
        self.registers.attach(8, self.mailbox)
        self.controller = self.new_controller(data)
        self.runs = []

    def join_clusters(self):
        """Make the two clusters peers, each computing its steps after the front end's earlier writes."""
        self.alu.peers = [self.mac]
        self.mac.peers = [self.alu]
        for cluster in (self.alu, self.mac):
            cluster.execute = self.after_front_end(cluster.execute)

    def after_front_end(self, execute):
        # A step presented in cycle p enters its bank in p+1, after the front
        # end's writes that entered by p
        def run(operation):
            accesses = [access.cycle for access in operation.presented(operation.reads + operation.stores)]
            self.front_end.advance(max(accesses + [operation.start]), settle=False)
            execute(operation)

        return run

    def resolve_clusters(self, cycle):
        self.alu.resolve(cycle)
        self.mac.resolve(cycle)

    def settle_clusters(self, cycle):
        self.resolve_clusters(cycle + 1)

    def before_dma(self, cycle):
        self.resolve_clusters(cycle)
        self.front_end.advance(cycle)

    def attach_codegen(self):
        """The CGEN page, or a page of zeros in a build without the code generator."""
        self.registers.attach(6, CgenRegisters(self.codegen, self.alu) if self.build.has_cgen else AbsentPage())

    def new_controller(self, data):
        clusters = {iss.ALU: self.alu, iss.MAC: self.mac}
        scenario = Scenario(max_cycles=self.max_cycles, build=self.build)
        scenario.irq_ext = evt.ExternalLine(self.events)
        scenario.irq_allow = evt.GuardLevel(self.events)
        controller = Controller(self.words, data, scenario, device=self.registers, clusters=clusters)
        controller.job_source = self.events
        return controller

    def raise_event(self, bit, cycle):
        self.events.raise_event(bit, cycle)

    def run(self):
        try:
            while True:
                try:
                    self.controller.run()
                    break
                except CoreResetSignal as signal:
                    self.reset_core(signal.cycle)
        finally:
            if self.controller.end_cycle is not None:
                self.front_end.advance(self.controller.end_cycle)
            for cluster in (self.alu, self.mac):
                cluster.resolve(FINAL)
                cluster.finish(FINAL, final=True)
            self.mac.advance_fifo(FINAL)
            self.runs.append((self.controller.commits, self.alu.retires, self.mac.retires))

    def reset_core(self, cycle):
        """Hold the run at the signal store, then restart the core with memories and DMA kept.

        Operations still in flight are cut by the reset, which comes later
        than the signal, so the program must keep them from retiring soon.
        """
        controller = self.controller
        hart = controller.hart
        insn = hart.itcm[(hart.pc - iss.ITCM_BASE) >> 2]
        controller.commits.append(Commit(hart.pc, insn, 0, 0, cycle + 1))
        for cluster in (self.alu, self.mac):
            cluster.resolve(cycle)
            cluster.operations = [operation for operation in cluster.operations if operation.finished]
        self.runs.append((controller.commits, list(self.alu.retires), list(self.mac.retires)))

        self.ownership.core_reset(cycle)
        self.ownership.rebase(cycle)
        self.banks.rebase(cycle)
        if self.dma.busy(cycle, probe=False):
            raise DmaModelError("a core reset while the DMA is busy is outside the model")
        self.dma.start_cycle = self.dma.end_cycle = None
        for index, value in enumerate(self.core_reset.get("mailbox_h2c", [])):
            self.mailbox.h2c[index] = number(value)

        self.codegen = CodeGenerator()
        self.alu = AluCluster(self.ownership, self.banks, codegen=self.codegen)
        self.earlier_macs.append(self.mac)
        self.mac = MacCluster(self.ownership, self.banks, self.raise_event)
        self.join_clusters()
        self.registers.attach(4, VseqRegisters(self.alu))
        self.registers.attach(5, VmacRegisters(self.mac))
        self.attach_codegen()
        if self.measured:
            self.measured.segment += 1
        self.controller = self.new_controller(bytes(hart.dtcm))


# ============================================================================
# Outputs
# ============================================================================


def write_banks(banks, folder):
    os.makedirs(folder, exist_ok=True)
    for bank in range(xbar.BANKS):
        with open(os.path.join(folder, f"bank{bank}.hex"), "w", encoding="ascii") as image:
            previous = None
            for offset, word in enumerate(banks.image(bank)):
                if word is None:
                    continue
                if previous != offset - 1:
                    image.write(f"@{offset:03x}\n")
                image.write(f"{word:08x}\n")
                previous = offset


def load_program(args):
    if args.elf:
        return iss.read_elf(args.elf)
    words = iss.read_hex_words(args.itcm)
    data = iss.words_to_bytes(iss.read_hex_words(args.dtcm)) if args.dtcm else b""
    return words, data


def main():
    parser = argparse.ArgumentParser(description="Predict the commit trace, retire cycles and memory images of a program.")
    program = parser.add_mutually_exclusive_group(required=True)
    program.add_argument("--elf", help="linked program")
    program.add_argument("--itcm", help="ITCM image, $readmemh words")
    parser.add_argument("--dtcm", help="DTCM image, $readmemh words")
    parser.add_argument("--setup", help="JSON file of system memory contents, descriptor lists and error rows")
    parser.add_argument("--sysmem", help="system memory image to read when no setup file is given")
    parser.add_argument("--sample-seed", type=int, help="test seed mixed into the seed of every generated sample block")
    parser.add_argument("--sysmem-in", help="write the system memory image the testbench loads")
    parser.add_argument("--sysmem-expect", help="write the expected final system memory image")
    parser.add_argument("--images-only", action="store_true", help="write the input images and stop before the run")
    parser.add_argument("--measured-commits", help="RTL commit log; only its DMA register loads while busy are used")
    parser.add_argument("--out", help="predicted commit trace")
    parser.add_argument("--retire-alu", help="predicted ALU retire lines (CYCLE PC)")
    parser.add_argument("--retire-mac", help="predicted MAC retire lines (CYCLE PC)")
    parser.add_argument("--banks", help="folder for the expected bank images")
    parser.add_argument("--events", help="traps, interrupts, job starts and DMA lists")
    parser.add_argument("--irq-rises", help="cycles in which an interrupt source of the controller rises, with its cause")
    parser.add_argument("--compare-commits", help="RTL commit log to compare with --out")
    parser.add_argument("--compare-retire-alu", help="RTL ALU retire log to compare with --retire-alu")
    parser.add_argument("--compare-retire-mac", help="RTL MAC retire log to compare with --retire-mac")
    parser.add_argument("--antennas", help="folder for the antenna beat schedules and channel reset windows")
    parser.add_argument("--write-responses", help="testbench log of AXI write response cycles, for DMA_DONE")
    parser.add_argument("--h2c-bells", help="testbench log of the register bus cycles in which the host rings MBX_H2C_BELL")
    parser.add_argument("--axi-log", help="testbench log of AXI handshakes and idle cycles, for the rows an abort lets through")
    parser.add_argument("--abort-delay", type=int, default=ABORT_CUT,
                        help="cycles from an ABORT write to the cut of its transfers (the specification's is -1)")
    parser.add_argument("--compare-sysmem", help="final system memory image of the testbench to compare")
    parser.add_argument("--compare-antennas", help="testbench log of accepted antenna beats to compare")
    parser.add_argument("--jobs", action="store_true", help="compare every job start and end with the RTL commit log")
    parser.add_argument("--filter-check", action="store_true", help="compare the filter outputs with a floating-point filter")
    parser.add_argument("--resampler-check", action="store_true",
                        help="compare the resampler outputs with the exact cubic and a floating-point filter and cubic")
    parser.add_argument("--compare-stores", help="prefix of the testbench's buffer write logs, one per channel")
    parser.add_argument("--fe-stores", help="write the front-end buffer writes, one file per channel with this prefix")
    parser.add_argument("--compare-irq", help="testbench log of irq_o edges and of the first host write to the EVT page")
    parser.add_argument("--expect", action="append", default=[], help="NAME=COUNT: a case the run must contain")
    parser.add_argument("--limit", action="append", default=[], help="NAME=COUNT: a case the run may contain at most")
    args = parser.parse_args()
    if (
        args.compare_commits
        and not args.out
        or args.compare_retire_alu
        and not args.retire_alu
        or args.compare_retire_mac
        and not args.retire_mac
    ):
        parser.error("a comparison needs the predicted file it compares with (--out, --retire-alu, --retire-mac)")

    try:
        words, data = load_program(args)
        setup = {}
        if args.setup:
            with open(args.setup, encoding="utf-8") as handle:
                setup = json.load(handle)
        memory = build_memory(setup, args.sysmem, args.sample_seed)
        measured = MeasuredCommits(args.measured_commits) if args.measured_commits else None
        max_cycles = number(setup.get("max_cycles", 2_000_000))
        write_responses = read_cycles(args.write_responses) if args.write_responses else None
        h2c_bells = read_cycles(args.h2c_bells) if args.h2c_bells else []
        axi_log = AxiLog(args.axi_log) if args.axi_log else None
    except (OSError, ValueError, KeyError) as error:
        print(f"run_top: {error}", file=sys.stderr)
        return 2

    if args.sysmem_in:
        memory.write_image(args.sysmem_in)
    if args.images_only:
        return 0

    build = iss.BuildOptions(**{key: bool(value) for key, value in setup.get("build", {}).items()})
    try:
        model = TopModel(words, data, memory, max_cycles, measured, setup.get("core_reset"), build, setup.get("antennas", []), write_responses)
    except dfe.FrontEndError as error:
        print(f"run_top: {error}", file=sys.stderr)
        return 2
    if args.antennas:
        write_antennas(model, args.antennas)
    for cycle in h2c_bells:
        model.mailbox.host_write(iss.REG_BASE + MBX_PAGE * iss.PAGE_BYTES + MBX_H2C_BELL, 1, 0xF, cycle)
    model.dma.axi_log = axi_log
    model.dma.abort_delay = args.abort_delay
    status = 0
    try:
        model.run()
    except (ModelError, iss.ProgramError, DmaModelError, UnsupportedError, ModelOrderError, dfe.FrontEndError) as error:
        print(f"run_top: {error}", file=sys.stderr)
        status = 1
    if args.antennas:
        write_antennas(model, args.antennas)

    controller = model.controller
    if args.out:
        write_runs(args.out, [[commit.line() for commit in run[0]] for run in model.runs])
    if args.retire_alu:
        write_runs(args.retire_alu, [[f"{cycle} {pc:08x}" for cycle, pc in sorted(run[1])] for run in model.runs])
    if args.retire_mac:
        write_runs(args.retire_mac, [[f"{cycle} {pc:08x}" for cycle, pc in sorted(run[2])] for run in model.runs])
    if args.banks:
        write_banks(model.banks, args.banks)
    if args.sysmem_expect:
        memory.write_image(args.sysmem_expect)
    if args.compare_sysmem:
        status = max(status, compare_sysmem(memory, args.compare_sysmem))
    for line in model.dma.mismatches:
        print(f"dma mismatch: {line}")
        status = max(status, 1)
    if args.events:
        with open(args.events, "w", encoding="ascii") as events:
            for event in controller.events:
                events.write(event.line() + "\n")
            for entry in model.dma.lists:
                events.write(f"{entry['cycle']} dma {entry['head']:08x} cause {entry['cause']} descriptors {entry['descriptors']}\n")
    if args.irq_rises and controller.end_cycle is not None:
        with open(args.irq_rises, "w", encoding="ascii") as rises:
            for cycle, cause in interrupt_rises(model, controller.end_cycle):
                rises.write(f"{cycle} {cause:08x}\n")

    retires = sum(len(run[1]) for run in model.runs)
    mac_retires = sum(len(run[2]) for run in model.runs)
    if status == 0 and controller.end_value != 1:
        print(f"run_top: the program ends with fail code {controller.end_value:#x}", file=sys.stderr)
        status = 1
    elif status == 0:
        print(
            f"run_top: {len(model.runs)} runs, {len(controller.commits)} instructions in the last, "
            f"{retires} ALU and {mac_retires} MAC retires, end in cycle {controller.end_cycle}"
        )

    # Front-end and job checks
    if args.fe_stores:
        for channel in reported(model):
            with open(f"{args.fe_stores}.{channel.number}", "w", encoding="ascii") as handle:
                for cycle, index, bank, offset, word in channel.stores:
                    handle.write(f"{cycle} {index:x} {bank} {offset} {word:08x}\n")
    if args.compare_antennas:
        status = max(status, compare_antennas(model, args.compare_antennas))
    if args.compare_stores:
        status = max(status, compare_stores(model, args.compare_stores))
    if args.jobs and args.compare_commits:
        status = max(status, compare_jobs(model, args.compare_commits))
    if args.filter_check:
        status = max(status, filter_check(model))
    if args.resampler_check:
        status = max(status, resampler_check(model))
    if args.compare_irq:
        status = max(status, compare_irq(model, args.compare_irq))
    status = max(status, check_expectations(model, args.expect, args.limit))

    # Comparisons with the RTL logs, one run at a time
    here = os.path.dirname(os.path.abspath(__file__))
    comparisons = []
    if args.compare_commits:
        comparisons.append(("compare_trace.py", args.out, args.compare_commits, []))
    if args.compare_retire_alu:
        comparisons.append(("compare_retire.py", args.retire_alu, args.compare_retire_alu, ["--label", "alu"]))
    if args.compare_retire_mac:
        comparisons.append(("compare_retire.py", args.retire_mac, args.compare_retire_mac, ["--label", "mac"]))
    for script, expected, measured_path, options in comparisons:
        try:
            pairs = split_runs(expected, measured_path, len(model.runs))
        except (OSError, ValueError) as error:
            print(f"run_top: {error}", file=sys.stderr)
            status = max(status, 2)
            continue
        for expected_run, measured_run in pairs:
            result = subprocess.run([sys.executable, os.path.join(here, script), expected_run, measured_run] + options, check=False)
            if result.returncode != 0:
                status = max(status, 1)
    return status


# ============================================================================
# DMA abort
# ============================================================================


def interrupt_rises(model, end):
    """Rising edges of mip.MEIP, ahead of the guard and the job hold, and of both fault levels."""
    sources = (
        (iss.INT_EXTERNAL, model.events.pending_level),
        (iss.INT_ALU_FAULT, model.alu.faulted),
        (iss.INT_MAC_FAULT, model.mac.faulted),
    )
    rises = []
    for cause, level in sources:
        previous = False
        for cycle in range(end + 1):
            now = bool(level(cycle))
            if now and not previous:
                rises.append((cycle, cause))
            previous = now
    return sorted(rises)


def compare_sysmem(memory, path):
    """Final system memory of the model against the testbench's image, row by row."""
    try:
        got = read_rows(path)
    except (OSError, ValueError) as error:
        print(f"sysmem: cannot read {path}: {error}")
        return 2
    if not got:
        print(f"sysmem: {path} holds no rows")
        return 2
    bad = 0
    for index in sorted(set(got) | set(memory.rows)):
        expected, seen = memory.rows.get(index), got.get(index)
        if expected != seen:
            bad += 1
            if bad <= 20:
                left = "no row" if expected is None else f"{expected:032x}"
                right = "no row" if seen is None else f"{seen:032x}"
                print(f"sysmem: row at {index * ROW_BYTES:#010x} expected {left}, got {right}")
    print(f"sysmem: {len(memory.rows)} rows expected, {len(got)} in the image, {bad} differ")
    return 1 if bad else 0


# ============================================================================
# Front end and jobs
# ============================================================================


def read_cycles(path):
    with open(path, encoding="ascii") as handle:
        return [int(line.split()[0]) for line in handle if line.strip()]


def write_antennas(model, folder):
    """Beat schedules for the testbench and the windows in which each channel is in reset."""
    os.makedirs(folder, exist_ok=True)
    for channel, beats in enumerate(model.schedules):
        dfe.write_schedule(os.path.join(folder, f"ant{channel}.sched"), beats)
    with open(os.path.join(folder, "reset_windows.txt"), "w", encoding="ascii") as handle:
        for channel in reported(model):
            for first, last in channel.reset_windows:
                handle.write(f"{channel.number} {first} {last}\n")
            if channel.reset_since is not None:
                handle.write(f"{channel.number} {channel.reset_since} -1\n")


def reported(model):
    """Channels that the checks report: 0 and 1, and any higher one that the setup or the program uses."""
    return [model.front_end.channels[number] for number in model.front_end.used_channels()]


def compare_antennas(model, path):
    """Every beat the testbench saw accepted must be one the model accepts, and the reverse."""
    measured = {number: [] for number in range(dfe.CHANNELS)}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 3:
                measured[int(fields[0])].append((int(fields[1]), int(fields[2], 16)))
    mismatches = 0
    end = model.controller.end_cycle or 0
    shown = reported(model)
    for channel in model.front_end.channels:
        expected = [beat for beat in channel.accepted if beat[0] <= end]
        got = [beat for beat in measured[channel.number] if beat[0] <= end]
        missing = sorted(set(expected) - set(got))
        extra = sorted(set(got) - set(expected))
        for cycle, word in missing[:20]:
            print(f"antenna {channel.number}: beat {word:08x} in cycle {cycle} should be accepted")
        for cycle, word in extra[:20]:
            print(f"antenna {channel.number}: beat {word:08x} in cycle {cycle} accepted, the model refuses it")
        mismatches += len(missing) + len(extra)
        if channel in shown or missing or extra:
            print(f"antenna {channel.number}: {len(expected)} beats accepted, {len(channel.refused)} refused, "
                  f"{len(channel.lost_inputs)} inputs and {len(channel.lost_outputs)} outputs lost, {len(channel.stores)} stored")
    print(f"antennas: {mismatches} mismatches")
    return 1 if mismatches else 0


def compare_stores(model, prefix):
    """Buffer writes of each channel: cycle, index, bank, offset and sample, in order."""
    import glob

    mismatches = 0
    end = model.controller.end_cycle or 0
    shown = reported(model)
    for channel in model.front_end.channels:
        paths = sorted(glob.glob(f"{prefix}.*chan{channel.number}*"))

        # A channel that the run never uses may have no log
        if not paths and channel not in shown and not channel.stores:
            continue
        if len(paths) != 1:
            print(f"stores: channel {channel.number} has {len(paths)} logs with prefix {prefix}")
            mismatches += 1
            continue
        with open(paths[0], encoding="ascii") as handle:
            got = [tuple(line.split()) for line in handle if line.strip()]
        got = [(int(c), int(i, 16), int(b), int(o), int(w, 16)) for c, i, b, o, w in got if int(c) <= end]
        expected = [store for store in channel.stores if store[0] <= end]
        bad = 0
        for position in range(max(len(got), len(expected))):
            left = expected[position] if position < len(expected) else None
            right = got[position] if position < len(got) else None
            if left != right:
                bad += 1
                if bad <= 20:
                    print(f"store {position} of channel {channel.number}: expected {left}, got {right}")
        print(f"stores: channel {channel.number}, {len(expected)} expected, {len(got)} logged, {bad} mismatches")
        mismatches += bad
    return 1 if mismatches else 0


def measured_jobs(path, entries):
    """(execute cycle of the entry instruction, execute cycle of the next WFI) of each job in the RTL log."""
    jobs = []
    with open(path, encoding="ascii") as log:
        for line in log:
            fields = line.split()
            if len(fields) != 5:
                continue
            pc, insn, cycle = int(fields[0], 16), int(fields[1], 16), int(fields[4])
            if pc in entries and (not jobs or jobs[-1][1] is not None):
                jobs.append([cycle - 2, None])
            elif insn == iss.INSN_WFI and jobs and jobs[-1][1] is None:
                jobs[-1][1] = cycle - 2
    return jobs


def compare_jobs(model, path):
    """Start and length of every job against the RTL log; a job is matched to
    the first entry commit from its expected cycle on, before the next job's."""
    starts = model.events.starts
    log = model.controller.job_log
    entries = {start.entry for start in starts}
    measured = measured_jobs(path, entries)
    mismatches = []
    delays = {}
    on_time_delays = []
    position = 0
    for number, (start, job) in enumerate(zip(starts, log)):
        expected_execute = job["execute"]
        limit = log[number + 1]["execute"] if number + 1 < len(log) else 1 << 62
        while position < len(measured) and measured[position][0] < expected_execute:
            mismatches.append(f"RTL job at cycle {measured[position][0]} before job {number} (expected {expected_execute})")
            position += 1
        got_execute = got_wfi = None
        if position < len(measured) and measured[position][0] < limit:
            got_execute, got_wfi = measured[position]
            position += 1
        delay = None if got_execute is None else got_execute - start.sample
        delays[delay] = delays.get(delay, 0) + 1
        if start.start == start.due and delay is not None:
            on_time_delays.append(delay)
        expected_length = None if job.get("wfi") is None else job["wfi"] - expected_execute
        got_length = None if got_wfi is None or got_execute is None else got_wfi - got_execute
        if got_execute != expected_execute or got_length != expected_length:
            mismatches.append(
                f"job {number} trigger {start.trigger} index {start.index:#x} sample cycle {start.sample}: "
                f"first instruction in execute {got_execute}, expected {expected_execute}; "
                f"job length {got_length}, expected {expected_length}")
    on_time = [start for start in starts if start.start == start.due]
    print(f"jobs: {len(starts)} started in the model, {len(on_time)} on time, {len(measured)} in the RTL log, "
          f"{sum(start.missed for start in starts)} missed, {len(model.events.stale_arms)} stale arms")
    print("jobs: first instruction in execute after the trigger sample (RTL): "
          + ", ".join(f"{delay} cycles {count} times" for delay, count in sorted(delays.items(), key=lambda item: (item[0] is None, item[0] or 0))))
    if on_time_delays:
        print(f"jobs: jobs due on time start {min(on_time_delays)} to {max(on_time_delays)} cycles after the sample, "
              f"jitter {max(on_time_delays) - min(on_time_delays)}")
    for line in mismatches:
        print(f"job mismatch: {line}")
    print(f"jobs: {len(mismatches)} mismatches")
    return 1 if mismatches else 0


def compare_irq(model, path):
    """Edges of irq_o against the model up to the first host write to the EVT page, which the model does not see."""
    logged = []
    host = None
    try:
        with open(path, encoding="ascii") as log:
            for line in log:
                fields = line.split()
                if len(fields) != 2:
                    continue
                if fields[0] == "host":
                    host = int(fields[1]) if host is None else host
                elif fields[0] in ("rise", "fall"):
                    logged.append((int(fields[1]), fields[0]))
    except OSError as error:
        print(f"irq: cannot read {path}: {error}")
        return 2
    end = model.controller.end_cycle if host is None else host
    expected = []
    level = False
    for cycle in range(1, end + 1):
        now = model.events.irq_host(cycle)
        if now != level:
            expected.append((cycle, "rise" if now else "fall"))
            level = now
    got = [edge for edge in logged if edge[0] <= end]
    print(f"irq: {len(expected)} edges of irq_o expected up to cycle {end}, {len(got)} logged")
    for position in range(max(len(expected), len(got))):
        left = expected[position] if position < len(expected) else None
        right = got[position] if position < len(got) else None
        if left != right:
            print(f"irq: edge {position} expected {left}, got {right}")
            return 1
    if not expected:
        print("irq: no edge to compare")
        return 1
    return 0


def float_filter():
    """Floating-point filter of the front-end checks and its name."""
    try:
        from scipy.signal import lfilter

        def reference(impulse, samples):
            return lfilter([weight / 32768.0 for weight in impulse], [1.0], samples)

        return reference, "scipy.signal.lfilter"
    except ImportError:
        import numpy

        def reference(impulse, samples):
            return numpy.convolve(samples, [weight / 32768.0 for weight in impulse])[: len(samples)]

        return reference, "a float64 NumPy convolution (SciPy is not installed)"


def filter_check(model):
    """Filter outputs against a floating-point filter, 0.5 LSB for outputs that do not saturate.

    With the resampler on, the filter outputs ahead of it are checked.
    """
    reference, name = float_filter()
    failures = 0
    runs = 0
    for channel in model.front_end.channels:
        for record in channel.records:
            outputs = record["outputs"] or [(k, None, word) for k, word in record["filtered"]]
            if not outputs:
                continue
            runs += 1
            history = record["history"]
            worst = 0.0
            checked = saturated = 0
            for part in (0, 1):
                floats = reference(record["impulse"], [float(sample[part]) for sample in history])
                for k, _, word in outputs:
                    value = dfe.split(word)[part]
                    exact = floats[k * record["decimation"]]
                    if abs(exact) >= 32767.5:
                        saturated += 1
                        continue
                    checked += 1
                    worst = max(worst, abs(value - exact))
            bad = worst > 0.5 + 1e-9
            failures += bad
            kind = "filter outputs ahead of the resampler" if record["resampler"] else "outputs"
            print(f"filter channel {channel.number} from cycle {record['start']}: {record['taps']} taps, decimation "
                  f"{record['decimation']}, {len(outputs)} {kind}, {checked} parts within "
                  f"{worst:.4f} LSB of {name}, {saturated} saturated{' FAIL' if bad else ''}")
    if not runs:
        print("filter: no filter output to check FAIL")
        return 1
    return 1 if failures else 0


# Bounds of the resampler outputs against the exact cubic of the model's
# filter outputs, and against a floating-point filter and cubic
CUBIC_BOUND = 1.65
FLOAT_BOUND = 2.3


def exact_cubic(points, fraction):
    """Cubic Lagrange interpolation through points at -1, 0, 1, 2, at fraction / 2^32, as a Fraction."""
    from fractions import Fraction

    a, b, c, d = points
    mu = Fraction(fraction, 1 << dfe.FRACTION_BITS)
    return (-a * mu * (mu - 1) * (mu - 2) / 6 + b * (mu + 1) * (mu - 1) * (mu - 2) / 2
            - c * (mu + 1) * mu * (mu - 2) / 2 + d * (mu + 1) * mu * (mu - 1) / 6)


def float_cubic(points, fraction):
    a, b, c, d = points
    mu = fraction / float(1 << dfe.FRACTION_BITS)
    return (-a * mu * (mu - 1) * (mu - 2) / 6 + b * (mu + 1) * (mu - 1) * (mu - 2) / 2
            - c * (mu + 1) * mu * (mu - 2) / 2 + d * (mu + 1) * mu * (mu - 1) / 6)


def resampler_check(model):
    """Resampler outputs of every run with the resampler on, against the exact and a floating-point cubic."""
    reference, name = float_filter()
    failures = 0
    runs = 0
    for channel in model.front_end.channels:
        stored = {store[1] for store in channel.stores}
        lost = {index for _, index in channel.lost_outputs}
        for record in channel.records:
            if not record["resampler"]:
                continue
            runs += 1
            outputs = record["resampled"]
            filtered = [dfe.split(word) for _, word in record["filtered"]]
            history = record["history"]
            floats = [reference(record["impulse"], [float(sample[part]) for sample in history]) for part in (0, 1)]
            worst_exact = worst_float = 0.0
            checked = saturated = 0
            for _, _, tau, _, word in outputs:
                position = tau >> dfe.FRACTION_BITS
                fraction = tau & dfe.MASK32
                span = range(position - 1, position + 3)
                for part in (0, 1):
                    value = dfe.split(word)[part]
                    points = [filtered[j][part] if j >= 0 else 0 for j in span]
                    floating = [float(floats[part][j * record["decimation"]]) if j >= 0 else 0.0 for j in span]
                    exact = exact_cubic(points, fraction)
                    if abs(exact) >= 32767.5 or any(abs(point) >= 32767.5 for point in floating):
                        saturated += 1
                        continue
                    checked += 1
                    worst_exact = max(worst_exact, float(abs(value - exact)))
                    worst_float = max(worst_float, abs(value - float_cubic(floating, fraction)))
            bad = worst_exact >= CUBIC_BOUND or worst_float >= FLOAT_BOUND
            failures += bad
            indices = [index for _, index, _, _, _ in outputs]
            steps = []
            for _, _, _, ratio, _ in outputs:
                if not steps or steps[-1] != ratio - dfe.HALF_RATIO:
                    steps.append(ratio - dfe.HALF_RATIO)
            shown = ", ".join(f"{step:#010x}" for step in steps[:4]) + (" ..." if len(steps) > 4 else "")
            print(f"resampler channel {channel.number} from cycle {record['start']}: decimation {record['decimation']}, "
                  f"TAU0 {record['tau0']:#010x}, STEP {shown or 'unused'}, "
                  f"{len(record['filtered'])} filter outputs, {len(outputs)} outputs, "
                  f"{sum(index in stored for index in indices)} stored, {sum(index in lost for index in indices)} lost, "
                  f"{checked} parts within {worst_exact:.4f} LSB of the exact cubic and {worst_float:.4f} LSB of "
                  f"{name} and a floating-point cubic, {saturated} saturated{' FAIL' if bad else ''}")
    for channel in model.front_end.channels:
        done = [record for record in channel.records if record["resampler"]]
        if done:
            total = sum(len(record["resampled"]) for record in done)
            print(f"resampler channel {channel.number}: {total} outputs in {len(done)} run{'s' if len(done) > 1 else ''}")
    if not runs:
        print("resampler: no channel ran with the resampler on FAIL")
        return 1
    return 1 if failures else 0


# Cycles from a retire to the memory stage of the store that a poll of
# VSEQ_RETIRED releases at the earliest: the load sees the count in the next
# cycle and its branch is in execute 3 cycles after the load.
POLL_REACTION = 5


def handover_counts(model):
    """Banks taken from the MAC cluster at the earliest a poll allows after the last operation storing into them.

    The operation right behind the storing one either retires before it
    (overtaken, counted against the first and against the second retire) or
    in the same cycle. A bank that goes to the ALU cluster at that cycle is
    counted again by the cycle in which the cluster's first read enters it:
    in the cycle the change takes effect, or in the next one.
    """
    operations = [item for item in model.mac.operations
                  if not item.is_config and not item.config_error and item.start is not None and item.retire is not None
                  and (item.cut is None or item.retire <= item.cut + 1)]
    storing = [[] for _ in range(xbar.BANKS)]
    for number, item in enumerate(operations):
        for bank in sorted({access.bank for access in item.presented(item.stores)}):
            storing[bank].append((item.start, number))
    alu_reads = [[] for _ in range(xbar.BANKS)]
    for item in model.alu.operations:
        if item.is_config or item.start is None:
            continue
        for access in item.presented(item.reads):
            alu_reads[access.bank].append(access.cycle + ENTER_DELAY)
    counts = {"handover_overtaken_first": 0, "handover_overtaken_both": 0, "handover_same_retire": 0,
              "handover_alu_read_at_change": 0, "handover_alu_read_next": 0}
    for bank in range(xbar.BANKS):
        starts = [start for start, _ in storing[bank]]
        entries = sorted(alu_reads[bank])
        changes = model.ownership.changes[bank]
        for (_, before), (effective, after) in zip(changes, changes[1:]):
            if before != xbar.MAC or after == xbar.MAC:
                continue
            made = effective - xbar.OWN_DELAY
            place = bisect.bisect_left(starts, made)
            if place == 0 or storing[bank][place - 1][1] + 1 >= len(operations):
                continue
            number = storing[bank][place - 1][1]
            older, younger = operations[number], operations[number + 1]
            earliest = False
            if younger.retire < older.retire:
                first = made == younger.retire + POLL_REACTION
                both = made == older.retire + POLL_REACTION
                counts["handover_overtaken_first"] += first
                counts["handover_overtaken_both"] += both
                earliest = first or both
            elif younger.retire == older.retire:
                earliest = made == older.retire + POLL_REACTION
                counts["handover_same_retire"] += earliest
            if not earliest or after != xbar.ALU:
                continue
            place = bisect.bisect_left(entries, effective)
            if place < len(entries):
                counts["handover_alu_read_at_change"] += entries[place] == effective
                counts["handover_alu_read_next"] += entries[place] == effective + 1
    return counts


# Cycles around a fault cycle F that a status window must read, and the
# cycles a push dropped in F leaves out (its own trap takes them)
BUSY_WINDOW = range(-2, 4)
BUSY_WINDOW_DROPPED = (-2, -1, 0, 5, 6)


def busy_window_counts(model):
    """Faults whose VSEQ_STATUS was read in every cycle around F, by cluster, cause and entries dropped."""
    counts = {}
    for name, cluster in (("alu", model.alu), ("mac", model.mac)):
        for kind in ("refused", "config"):
            for queued in ("0", "1", "several"):
                counts[f"busy_window_{name}_{kind}_{queued}"] = 0
        counts[f"busy_window_{name}_dropped_push"] = 0
        for fault in cluster.faults:
            cut = fault["cut"]
            operations = [item for item in cluster.operations if not item.is_config]
            dropped_push = any(item.entry.cycle == cut and item.dropped_at == cut for item in cluster.operations)
            queued = sum(1 for item in operations if item.dropped_at == cut and item.entry.cycle < cut)
            window = BUSY_WINDOW_DROPPED if dropped_push else BUSY_WINDOW
            if not all(cut + offset in cluster.status_reads for offset in window):
                continue
            if dropped_push:
                counts[f"busy_window_{name}_dropped_push"] += 1
                continue
            kind = "refused" if fault["cause"] == CAUSE_REFUSED else "config"
            counts[f"busy_window_{name}_{kind}_{queued if queued < 2 else 'several'}"] += 1
            faulting = [item for item in operations if item.faulting and item.cut == cut]
            if any(item.retire is not None and item.retire <= cut for item in faulting):
                counts[f"busy_window_{name}_retired_first"] = counts.get(f"busy_window_{name}_retired_first", 0) + 1
            if any(item.retire == cut + 1 and item.dropped_at is None for item in operations):
                counts[f"busy_window_{name}_retire_next"] = counts.get(f"busy_window_{name}_retire_next", 0) + 1
            if name == "mac" and any(item.op == cmac.OP_BFLY4 for item in faulting):
                counts[f"busy_window_mac_bfly4_{kind}"] = counts.get(f"busy_window_mac_bfly4_{kind}", 0) + 1
            if name == "mac" and any(item.op == cmac.OP_DEMAP for item in faulting):
                counts[f"busy_window_mac_demap_{kind}"] = counts.get(f"busy_window_mac_demap_{kind}", 0) + 1
    return counts


def demap_counts(model):
    """DEMAP cases over every core reset segment, and whether the run holds a DEMAP at all."""
    names = ["demap_" + name for name in demap.CONST_NAMES.values()]
    names += ["demap_weight_b", "demap_weight_const", "demap_rate_4", "demap_rate_2", "demap_rate_1", "demap_empty_steps",
              "demap_config", "demap_held", "demap_held_dropped", "demap_cut", "demap_cut_retired"]
    counts = dict.fromkeys(names, 0)
    seen = False
    for cluster in model.earlier_macs + [model.mac]:
        for item in cluster.operations:
            if item.is_config:
                continue
            if item.held_behind == cmac.OP_DEMAP:
                counts["demap_held" if item.dropped_at is None else "demap_held_dropped"] += 1
            if item.op != cmac.OP_DEMAP:
                continue
            seen = True
            if item.dropped_at is not None or item.start is None:
                continue
            if item.config_error:
                counts["demap_config"] += 1
                continue
            counts["demap_" + demap.CONST_NAMES[demap.constellation(item.operand)]] += 1
            counts["demap_weight_b" if "B" in item.streams else "demap_weight_const"] += 1
            counts[f"demap_rate_{item.per_step}"] += 1
            counts["demap_empty_steps"] += len(item.store_slots) - len(item.stores)
            if item.cut is not None and item.retire > item.cut:
                counts["demap_cut_retired" if item.retire == item.cut + 1 else "demap_cut"] += 1
    return counts, seen


START_IRQ_WINDOW = range(-4, 9)
REPLAY_SPAN = 200


def start_irq_counts(model):
    """Rises of the external interrupt line near a write that starts a stopped
    channel (an enable, or a release from reset with ENABLE set), counted as
    start_irq-4 to start_irq+8 by their cycle less the write's memory stage,
    and as start_irq<delay>_late when the channel's next job starts late.

    A rise before the write is taken on the write or on one of the three
    instructions ahead of it, so the write is made again after the handler.
    Such a rise is counted at the distance the write would have had, which
    assumes no bubble between the two instructions."""
    counts = {}
    for delay in START_IRQ_WINDOW:
        counts[f"start_irq{delay:+d}"] = counts[f"start_irq{delay:+d}_late"] = 0
    events = model.events
    commits = {commit.cycle: commit for commit in model.controller.commits}
    taken = {}
    for event in model.controller.events:
        if event.kind == "interrupt" and event.detail.startswith(f"cause {iss.INT_EXTERNAL:08x}"):
            taken.setdefault(event.pc, []).append(event.cycle)

    for channel in model.front_end.channels:
        number = channel.number
        disabled = model.front_end.disabled_history[number]
        writes = [cycle for cycle, running in model.front_end.enable_writes[number] if running]
        writes += [last for _, last in channel.reset_windows if not disabled.at(last + 1)]
        for write in sorted(writes):
            jobs = [start for start in events.starts
                    if start.sample > write and events.triggers[start.trigger].channel_history.at(start.fire) == number]
            job = min(jobs, key=lambda start: start.sample) if jobs else None
            rises = [delay for delay in START_IRQ_WINDOW
                     if delay >= 0 and events.pending_level(write + delay) and not events.pending_level(write + delay - 1)]

            # Rises taken ahead of the write, found by the PC that took them
            store = commits.get(write + 1)
            for ahead in range(4) if store is not None else ():
                for cycle in taken.get(store.pc - 4 * ahead, []):
                    if write - REPLAY_SPAN < cycle < write and not events.pending_level(cycle - 1):
                        rises.append(-1 - ahead)

            for delay in rises:
                name = f"start_irq{delay:+d}"
                counts[name] += 1
                if job is not None and job.start != job.due:
                    counts[name + "_late"] += 1
    return counts


def check_expectations(model, expectations, limits=()):
    """Cases that the run must contain, counted in the model."""
    starts = model.events.starts
    log = model.controller.job_log
    counts = {
        "jobs": len(starts),
        "late": sum(start.start != start.due for start in starts),
        "late_alone": sum(start.start != start.due for number, start in enumerate(starts)
                          if number == 0 or (starts[number - 1].sample, starts[number - 1].index) != (start.sample, start.index)),
        "missed": sum(start.missed for start in starts),
        "stale": len(model.events.stale_arms),
        "wfi_at_fire": sum(1 for start, job in zip(starts[1:], log) if job.get("wfi") == start.fire),
        "shared_sample": sum(1 for first, second in zip(starts, starts[1:]) if (first.sample, first.index) == (second.sample, second.index)),
        "input_lost": sum(len(channel.lost_inputs) for channel in model.front_end.channels),
        "output_lost": sum(len(channel.lost_outputs) for channel in model.front_end.channels),
        "wrap": sum(1 for start in starts if start.index < 0x1000) if any(start.index > (1 << 48) - 0x1000 for start in starts) else 0,
        "interrupts": sum(1 for event in model.controller.events if event.kind == "interrupt"),
        "resumes": len(model.controller.resumes),
        "resume_in_wait": sum(1 for wfi, cycle, _ in model.controller.resumes if cycle > wfi + 1),
        "resume_fault": sum(1 for _, _, cause in model.controller.resumes if cause != iss.INT_EXTERNAL),
        "circular_wrap": sum(1 for operation in model.alu.operations if not operation.is_config and "A" in operation.streams
                             and operation.streams["A"].mode == xbar.CIRC
                             and operation.streams["A"].start - operation.streams["A"].base + operation.length > operation.streams["A"].length),
        "bitrev_continued": sum(1 for _, _, accepted in model.banks.foreign_bitrev if accepted),
        "bitrev_continue_refused": sum(1 for _, _, accepted in model.banks.foreign_bitrev if not accepted),
        "abort_in_flight": sum(1 for entry in model.dma.lists if entry.get("in_flight")),
        "abort_between": sum(1 for entry in model.dma.lists if entry.get("between")),
        "paired_continued": sum(1 for _, _, accepted in model.banks.foreign_paired if accepted),
        "paired_continue_refused": sum(1 for _, _, accepted in model.banks.foreign_paired if not accepted),
        "reset_edge_beat": sum(1 for channel in model.front_end.channels for first, last in channel.reset_windows
                               if first > 0 and any(cycle == last + 1 for cycle, _ in channel.accepted)),
    }
    counts.update(handover_counts(model))
    counts.update(busy_window_counts(model))
    demap_cases, demap_seen = demap_counts(model)
    counts.update(demap_cases)
    stored = {}
    stored_cycles = set()
    for channel in model.front_end.channels:
        for cycle, index, *_ in channel.stores:
            stored[(channel.number, index)] = cycle
            stored_cycles.add((channel.number, cycle))
    for cycle, _, channel, index, _ in model.events.arms:
        delay = cycle - stored.get((channel, index), cycle + 1000)
        if -2 <= delay <= 2:
            name = "arm_at_store" if delay == 0 else f"arm_store{delay:+d}"
            counts[name] = counts.get(name, 0) + 1
    for cycle, _, channel, index, next_index in model.events.arms:
        ahead = (index - next_index) & dfe.INDEX_MASK
        if abs(ahead - evt.HALF_RANGE) <= 1:
            name = "arm_window" if ahead == evt.HALF_RANGE else f"arm_window{ahead - evt.HALF_RANGE:+d}"
            counts[name] = counts.get(name, 0) + 1
    for channel in reported(model):
        disabled = model.front_end.disabled_history[channel.number]
        counts[f"disabled_stores_{channel.number}"] = sum(1 for store in channel.stores if disabled.at(store[0]))
        counts[f"disabled_refused_{channel.number}"] = sum(1 for cycle, _ in channel.refused if disabled.at(cycle))
        offered = {cycle for cycle, _ in channel.accepted} | {cycle for cycle, _ in channel.refused}
        for cycle, running in model.front_end.enable_writes[channel.number]:
            for delay in (0, 1, 2):
                if cycle + delay in offered:
                    name = f"{'enable' if running else 'disable'}_beat+{delay}"
                    counts[name] = counts.get(name, 0) + 1
    held = sorted(cycle for cycle in model.events.guard_blocks if model.events.pending_level(cycle))
    counts["guard_held"] = sum(1 for number, cycle in enumerate(held) if number == 0 or held[number - 1] != cycle - 1)
    disabled = model.front_end.disabled_history
    held_disabled = [cycle for cycle in held
                     if disabled[model.events.guard_channels[cycle]].at(cycle - evt.GUARD_FRONT_DELAY)]
    counts["guard_held_disabled"] = sum(1 for number, cycle in enumerate(held_disabled)
                                        if number == 0 or held_disabled[number - 1] != cycle - 1)
    counts.update(start_irq_counts(model))
    half = sorted(cycle for cycle in model.events.guard_half if model.events.pending_level(cycle))
    counts["guard_half"] = sum(1 for number, cycle in enumerate(half) if number == 0 or half[number - 1] != cycle - 1)
    counts["start_at_decision"] = 0
    for number, first in enumerate(starts):
        later = [start for start in starts[number + 1:] if start.trigger == first.trigger]
        if first.start is None or not later:
            continue
        channel = model.events.triggers[first.trigger].channel_history.at(first.start)
        rearmed = any(number == first.trigger and first.fire <= cycle < first.start for cycle, number, *_ in model.events.arms)
        if rearmed and (channel, first.start - evt.FIRE_DELAY) in stored_cycles and later[0].fire > first.start:
            counts["start_at_decision"] += 1
    counts["rearm_pending"] = sum(1 for cycle, number, *_ in model.events.arms
                                  if any(start.trigger == number and start.fire <= cycle < start.start for start in starts))
    counts["fire_window"] = sum(1 for start in starts if (start.index - start.target) & dfe.INDEX_MASK == evt.HALF_RANGE - 1)
    status = 0
    for expectation in expectations:
        name, _, least = expectation.partition("=")
        value = counts.get(name)
        if value is None or value < int(least or 1):
            print(f"run_top: expected at least {least or 1} of {name}, the run has {value}")
            status = 1
    for limit in limits:
        name, _, most = limit.partition("=")
        value = counts.get(name)
        if value is None or value > int(most or 0):
            print(f"run_top: expected at most {most or 0} of {name}, the run has {value}")
            status = 1
    # A run without a DEMAP prints no DEMAP cases, so its line stays as before
    shown = {name: value for name, value in counts.items() if demap_seen or name not in demap_cases}
    print("cases: " + ", ".join(f"{name} {value}" for name, value in shown.items()))
    return status


def write_runs(path, runs):
    """One file for every run, and the whole sequence in path itself."""
    with open(path, "w", encoding="ascii") as whole:
        for lines in runs:
            whole.writelines(line + "\n" for line in lines)
    if len(runs) > 1:
        for index, lines in enumerate(runs):
            with open(f"{path}.run{index}", "w", encoding="ascii") as part:
                part.writelines(line + "\n" for line in lines)


def split_runs(expected, measured, runs):
    """Pairs of files to compare; a core reset restarts the measured cycle count."""
    if runs == 1:
        return [(expected, measured)]
    segments = []
    previous = None
    with open(measured, encoding="ascii") as log:
        for line in log:
            fields = line.split()
            if not fields:
                continue
            cycle = int(fields[-1] if len(fields) == 5 else fields[0])
            if previous is None or cycle < previous:
                segments.append([])
            segments[-1].append(line)
            previous = cycle
    if len(segments) != runs:
        raise ValueError(f"{measured}: {len(segments)} runs between core resets, the model has {runs}")
    pairs = []
    for index, lines in enumerate(segments):
        path = f"{measured}.run{index}"
        with open(path, "w", encoding="ascii") as part:
            part.writelines(lines)
        pairs.append((f"{expected}.run{index}", path))
    return pairs


if __name__ == "__main__":
    sys.exit(main())
