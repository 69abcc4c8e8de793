# ============================================================================
# ctl_timing.py  Cycle model of the controller pipeline
# ============================================================================

from dataclasses import dataclass

from . import iss
from .iss import MASK32, Trap
from .scenario import Scenario

# ============================================================================
# Pipeline constants
# ============================================================================

FIRST_EXECUTE = 3
EXECUTE_TO_WRITEBACK = 2
REDIRECT_DELAY = 3
TRAP_DELAY = 4
INTERRUPT_DELAY = 4
RESUME_DELAY = 4
LOAD_USE_DISTANCE = 2
REGISTER_LOAD_USE_DISTANCE = 3
JUMP_LOAD_USE_DISTANCE = 3
DIVIDE_CYCLES = 34
JOB_FETCH_TO_EXECUTE = 3
WFI_TO_JOB_FETCH = 1


@dataclass
class Commit:
    pc: int
    insn: int
    rd: int
    value: int
    cycle: int

    def line(self):
        return f"{self.pc:08x} {self.insn:08x} {self.rd} {self.value:08x} {self.cycle}"


@dataclass
class Event:
    cycle: int
    kind: str
    pc: int
    detail: str

    def line(self):
        return f"{self.cycle} {self.kind} {self.pc:08x} {self.detail}"


class ModelError(Exception):
    pass


class Controller:
    """Runs the ISS one instruction at a time and places each in its cycles."""

    def __init__(self, itcm_words, dtcm_bytes, scenario=None, device=None, clusters=None):
        self.scenario = scenario or Scenario()
        if device is None:
            device = iss.SpecRegisters(self.scenario.register_reads, self.scenario.register_faults)
        self.hart = iss.Hart(itcm_words, dtcm_bytes, device, self.scenario.build)
        self.clusters = clusters or self.scenario.clusters()
        self.jobs = list(self.scenario.jobs)
        self.job_source = None
        self.job_log = []
        self.in_job = False
        self.front = FIRST_EXECUTE
        self.ready = [0] * 32
        self.jump_ready = [0] * 32
        self.commits = []
        self.events = []
        self.pushes = []
        self.end_value = None
        self.end_cycle = None
        self.trap_cycle = None
        self.resumes = []

    # ------------------------------------------------------------------------
    # Inputs in one cycle
    # ------------------------------------------------------------------------

    def mip_inputs(self, cycle):
        bits = 0
        if self.scenario.irq_ext.at(cycle):
            bits |= iss.MIE_MEIE
        if self.clusters[iss.ALU].faulted(cycle):
            bits |= iss.MIE_ALU_FAULT
        if self.clusters[iss.MAC].faulted(cycle):
            bits |= iss.MIE_MAC_FAULT
        return bits

    def interrupt_at(self, cycle, waiting=False):
        """Cause of the interrupt taken in cycle, or None.

        While waiting, mstatus.MIE is left out, because an interrupt that
        mie enables ends the wait also without a trap.
        """
        bits = self.mip_inputs(cycle)
        if self.in_job or not self.scenario.irq_allow.at(cycle):
            bits &= ~iss.MIE_MEIE
        self.hart.mip_inputs = bits
        cause = self.hart.interrupt_enabled() if waiting else self.hart.interrupt_pending()
        self.hart.mip_inputs = self.mip_inputs(cycle)
        return cause

    def wake(self, cycle, cause, wfi_cycle):
        """End a wait: the interrupt is taken, or with MIE clear the WFI's successor runs."""
        if self.hart.mstatus_mie:
            self.trap(cycle, cause, 0, self.hart.pc, INTERRUPT_DELAY, "interrupt")
            return
        self.front = cycle + RESUME_DELAY
        self.resumes.append((wfi_cycle, cycle, cause))
        self.events.append(Event(cycle, "resume", self.hart.pc, f"cause {cause:08x}"))

    # ------------------------------------------------------------------------
    # Trap entry
    # ------------------------------------------------------------------------

    def trap(self, cycle, cause, tval, epc, handler_delay, kind):
        self.hart.take_trap(cause, tval, epc)
        self.front = cycle + handler_delay
        self.events.append(Event(cycle, kind, epc, f"cause {cause:08x} tval {tval & MASK32:08x}"))

    # ------------------------------------------------------------------------
    # Run
    # ------------------------------------------------------------------------

    def run(self):
        limit = self.scenario.max_cycles
        while self.end_cycle is None:
            if self.front > limit:
                raise ModelError(f"no end of program within {limit} cycles")
            self.step()
        return self.commits

    def step(self):
        hart = self.hart
        decoded = hart.fetch(hart.pc)
        ready = self.jump_ready if decoded.opcode in (iss.OPC_BRANCH, iss.OPC_JALR) else self.ready
        execute = max([self.front] + [ready[reg] for reg in decoded.sources])

        # A divide in execute completes first, also when the interrupt comes
        # in its first cycle, so the next instruction takes it
        cause = None if self.divide(decoded) else self.interrupt_at(execute)
        if cause is not None:
            self.trap(execute, cause, 0, decoded.pc, INTERRUPT_DELAY, "interrupt")
            return

        vector = decoded.opcode in (iss.OPC_CUSTOM0, iss.OPC_CUSTOM1) and not decoded.illegal and not decoded.fetch_fault
        self.trap_cycle = execute
        try:
            if vector:
                last, outcome = self.issue_vector(decoded, execute)
                if outcome is None:
                    return
            else:
                hart.mip_inputs = self.mip_inputs(execute)
                outcome = hart.execute(decoded, execute)
                last = execute + DIVIDE_CYCLES - 1 if outcome.kind == "div" else execute
        except Trap as trap:
            self.trap(self.trap_cycle, trap.cause, trap.tval, decoded.pc, TRAP_DELAY, "exception")
            return

        self.commits.append(Commit(decoded.pc, decoded.insn, outcome.rd, outcome.value, last + EXECUTE_TO_WRITEBACK))
        if outcome.rd:
            self.ready[outcome.rd] = last + self.use_distance(outcome)
            self.jump_ready[outcome.rd] = last + self.use_distance(outcome, jump=True)
        self.front = last + (REDIRECT_DELAY if outcome.redirect else 1)

        if outcome.kind == "store" and outcome.address == iss.MBX_C2H_MSG0_ADDR and outcome.data:
            self.end_value = outcome.data
            self.end_cycle = last + EXECUTE_TO_WRITEBACK
        elif outcome.kind == "wfi":
            self.wait(last)

    @staticmethod
    def divide(decoded):
        return (
            decoded.opcode == iss.OPC_OP and decoded.funct7 == 0x01 and decoded.funct3 >= 4
            and not decoded.illegal and not decoded.fetch_fault
        )

    @staticmethod
    def use_distance(outcome, jump=False):
        """Cycles from the last execute cycle to the first that can use rd.

        A branch or JALR reads a DTCM load only from the register file.
        """
        if outcome.kind == "load" and iss.REG_BASE <= outcome.address < iss.REG_BASE + iss.REG_BYTES:
            return REGISTER_LOAD_USE_DISTANCE
        if outcome.kind == "load" and jump:
            return JUMP_LOAD_USE_DISTANCE
        if outcome.kind in ("load", "mul"):
            return LOAD_USE_DISTANCE
        return 1

    # ------------------------------------------------------------------------
    # Vector issue
    # ------------------------------------------------------------------------

    def issue_vector(self, decoded, execute):
        """Hold a vector instruction in execute until its queue takes it.

        Returns (last execute cycle, outcome), or (None, None) when an
        interrupt took it during the wait.
        """
        port = self.clusters[iss.ALU if decoded.opcode == iss.OPC_CUSTOM0 else iss.MAC]
        cycle = execute
        self.hart.vector_instruction(decoded, faulted=False)
        while True:
            if cycle > execute:
                cause = self.interrupt_at(cycle)
                if cause is not None:
                    self.trap(cycle, cause, 0, decoded.pc, INTERRUPT_DELAY, "interrupt")
                    return None, None
            self.trap_cycle = cycle
            entry = self.hart.vector_instruction(decoded, faulted=port.faulted(cycle))
            if not port.full(cycle):
                break
            cycle += 1
            if cycle > self.scenario.max_cycles:
                raise ModelError(f"vector instruction at {decoded.pc:#x} waits past the cycle limit")
        entry.cycle = cycle
        port.push(entry)
        self.pushes.append(entry)

        # A push in the fault cycle is lost and traps in its memory stage, so
        # the instruction does not retire and keeps its loop count.
        if port.dropped(entry):
            raise Trap(iss.EXC_ILLEGAL, decoded.insn)
        return cycle, self.hart.retire_vector(decoded)

    # ------------------------------------------------------------------------
    # WFI and job starts
    # ------------------------------------------------------------------------

    def wait(self, wfi_cycle):
        """Wait after a WFI for a job start or an interrupt."""
        self.in_job = False
        if self.job_source is not None:
            self.wait_for_source(wfi_cycle)
            return
        job = self.jobs[0] if self.jobs else None
        start = max(job.due, wfi_cycle + WFI_TO_JOB_FETCH) if job else None
        limit = self.scenario.max_cycles
        cycle = wfi_cycle + 1
        while start is None or cycle < start:
            if cycle > limit:
                raise ModelError(f"WFI at cycle {wfi_cycle} waits past the cycle limit")
            cause = self.interrupt_at(cycle, waiting=True)
            if cause is not None:
                self.wake(cycle, cause, wfi_cycle)
                return
            cycle = self.next_input_change(cycle, start)

        self.jobs.pop(0)
        self.in_job = True
        self.hart.pc = job.entry & ~3 & MASK32
        self.front = start + JOB_FETCH_TO_EXECUTE
        late = start - job.due
        self.events.append(Event(start, "job", job.entry, f"trigger {job.trigger} late {late}"))

    def wait_for_source(self, wfi_cycle):
        """Wait cycle by cycle on a trigger model; a job start wins over an interrupt."""
        source = self.job_source
        source.job_ended(wfi_cycle)
        if self.job_log and "wfi" not in self.job_log[-1]:
            self.job_log[-1]["wfi"] = wfi_cycle
        limit = self.scenario.max_cycles
        cycle = wfi_cycle + 1
        while True:
            if cycle > limit:
                raise ModelError(f"WFI at cycle {wfi_cycle} waits past the cycle limit")
            job = source.start_at(cycle)
            if job is not None:
                break
            cause = self.interrupt_at(cycle, waiting=True)
            if cause is not None:
                self.wake(cycle, cause, wfi_cycle)
                return
            cycle += 1

        self.in_job = True
        self.hart.pc = job.entry & ~3 & MASK32
        self.front = cycle + JOB_FETCH_TO_EXECUTE
        late = cycle - job.due
        self.events.append(Event(cycle, "job", job.entry, f"trigger {job.trigger} late {late}"))
        self.job_log.append({"trigger": job.trigger, "due": job.due, "start": cycle, "late": late,
                             "execute": self.front, "waited_from": wfi_cycle + 1})

    def next_input_change(self, cycle, start):
        """Next cycle at which an interrupt could become due."""
        candidates = [self.scenario.irq_ext.next_change(cycle), self.scenario.irq_allow.next_change(cycle)]
        candidates += [port.next_change(cycle) for port in self.clusters.values()]
        candidates = [candidate for candidate in candidates if candidate is not None]
        if start is not None:
            candidates.append(start)
        if not candidates:
            raise ModelError(f"the controller waits in WFI from cycle {cycle} with nothing to wake it")
        return min(candidates)
