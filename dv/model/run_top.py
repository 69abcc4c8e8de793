#!/usr/bin/env python3
# ============================================================================
# run_top.py  Predicted traces and memory images of a top-level program
# ============================================================================

import argparse
import json
import os
import random
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mbp_model import cmac, iss, xbar  # noqa: E402
from mbp_model.cgen import CgenRegisters, CodeGenerator, ModelOrderError  # noqa: E402
from mbp_model.ctl_timing import Commit, Controller, ModelError  # noqa: E402
from mbp_model.evt import EventPage, ExternalLine  # noqa: E402
from mbp_model.dma import Dma, DmaModelError, SystemMemory, read_rows, ROW_BYTES  # noqa: E402
from mbp_model.glb import Global  # noqa: E402
from mbp_model.mbx import Mailbox  # noqa: E402
from mbp_model.scenario import Scenario, number  # noqa: E402
from mbp_model.vmac import MacCluster, VmacRegisters  # noqa: E402
from mbp_model.vseq import AluCluster, UnsupportedError, VseqRegisters  # noqa: E402

EVT_IRQ_STATUS = iss.REG_BASE + 1 * iss.PAGE_BYTES
MASK128 = (1 << 128) - 1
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
    def __init__(self, words, data, memory, max_cycles, measured=None, core_reset=None, build=None):
        self.words = words
        self.build = build or iss.BuildOptions()
        self.max_cycles = max_cycles
        self.measured = measured
        self.core_reset = core_reset or {}
        self.registers = iss.SpecRegisters()
        self.ownership = xbar.Ownership()
        self.banks = xbar.Banks()
        self.evt = EventPage(self.registers, before_read=lambda cycle: self.mac.advance_fifo(cycle))
        self.codegen = CodeGenerator()
        self.alu = AluCluster(self.ownership, self.banks, codegen=self.codegen)
        self.mac = MacCluster(self.ownership, self.banks, self.evt.raise_timed)
        self.join_clusters()
        self.dma = Dma(
            memory,
            self.ownership,
            self.banks,
            before_start=self.resolve_clusters,
            load_probe=measured.load_value if measured else None,
            raise_event=self.raise_event,
        )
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
        self.registers.attach(0, self.glb)
        self.registers.attach(1, self.evt)
        xbar_page = xbar.XbarRegisters(self.ownership, self.banks)
        xbar_page.clusters = lambda: [self.alu, self.mac]
        self.registers.attach(2, xbar_page)
        self.registers.attach(3, self.dma)
        self.registers.attach(4, VseqRegisters(self.alu))
        self.registers.attach(5, VmacRegisters(self.mac))
        self.attach_codegen()
        self.registers.attach(8, self.mailbox)
        self.controller = self.new_controller(data)
        self.runs = []

    def join_clusters(self):
        self.alu.peers = [self.mac]
        self.mac.peers = [self.alu]

    def mac_event_cycles(self, cycle):
        """Cycles of known MAC faults and of SEARCH pushes still to come."""
        cycles = [fault["visible"] for fault in self.mac.faults]
        cycles += [when for when, _, _ in self.mac.pushes[self.mac.fifo_upto:]]
        cycles += [operation.retire for operation in self.mac.operations if not operation.is_config and operation.op == cmac.OP_SEARCH and operation.retire]
        return cycles

    def resolve_clusters(self, cycle):
        self.alu.resolve(cycle)
        self.mac.resolve(cycle)

    def attach_codegen(self):
        """The CGEN page, or a page of zeros in a build without the code generator."""
        self.registers.attach(6, CgenRegisters(self.codegen, self.alu) if self.build.has_cgen else AbsentPage())

    def new_controller(self, data):
        clusters = {iss.ALU: self.alu, iss.MAC: self.mac}
        scenario = Scenario(max_cycles=self.max_cycles, build=self.build)
        scenario.irq_ext = ExternalLine(self.evt, lambda cycle: self.mac.advance_fifo(cycle), self.mac_event_cycles)
        return Controller(self.words, data, scenario, device=self.registers, clusters=clusters)

    def raise_event(self, bit, cycle):
        self.registers.values[EVT_IRQ_STATUS] |= 1 << bit

    def run(self):
        try:
            while True:
                try:
                    self.controller.run()
                    break
                except CoreResetSignal as signal:
                    self.reset_core(signal.cycle)
        finally:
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
        self.mac = MacCluster(self.ownership, self.banks, self.evt.raise_timed)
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
    parser.add_argument("--measured-commits", help="RTL commit log; only its DMA register loads while busy are used")
    parser.add_argument("--out", help="predicted commit trace")
    parser.add_argument("--retire-alu", help="predicted ALU retire lines (CYCLE PC)")
    parser.add_argument("--retire-mac", help="predicted MAC retire lines (CYCLE PC)")
    parser.add_argument("--banks", help="folder for the expected bank images")
    parser.add_argument("--events", help="traps, interrupts, job starts and DMA lists")
    parser.add_argument("--compare-commits", help="RTL commit log to compare with --out")
    parser.add_argument("--compare-retire-alu", help="RTL ALU retire log to compare with --retire-alu")
    parser.add_argument("--compare-retire-mac", help="RTL MAC retire log to compare with --retire-mac")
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
    except (OSError, ValueError, KeyError) as error:
        print(f"run_top: {error}", file=sys.stderr)
        return 2

    if args.sysmem_in:
        memory.write_image(args.sysmem_in)

    build = iss.BuildOptions(**{key: bool(value) for key, value in setup.get("build", {}).items()})
    model = TopModel(words, data, memory, max_cycles, measured, setup.get("core_reset"), build)
    status = 0
    try:
        model.run()
    except (ModelError, iss.ProgramError, DmaModelError, UnsupportedError, ModelOrderError) as error:
        print(f"run_top: {error}", file=sys.stderr)
        status = 1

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
    if args.events:
        with open(args.events, "w", encoding="ascii") as events:
            for event in controller.events:
                events.write(event.line() + "\n")
            for entry in model.dma.lists:
                events.write(f"{entry['cycle']} dma {entry['head']:08x} cause {entry['cause']} descriptors {entry['descriptors']}\n")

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
