# ============================================================================
# scenario.py  Controller inputs from outside the controller
# ============================================================================

import bisect
import json
from dataclasses import dataclass, field

from .iss import ALU, MAC, VCLASS_CFG, BuildOptions

QUEUE_DEPTH = 4
DEFAULT_MAX_CYCLES = 2_000_000


def number(value):
    if isinstance(value, bool):
        raise ValueError(f"expected a number, found {value!r}")
    if isinstance(value, int):
        return value
    if isinstance(value, str):
        return int(value.replace("_", ""), 0)
    raise ValueError(f"expected a number, found {value!r}")


class Level:
    """A level input given as (cycle, value) changes, value before the first change."""

    def __init__(self, changes=(), initial=0):
        ordered = sorted((number(cycle), number(value)) for cycle, value in changes)
        self.cycles = [cycle for cycle, _ in ordered]
        self.values = [value for _, value in ordered]
        self.initial = initial

    def at(self, cycle):
        index = bisect.bisect_right(self.cycles, cycle)
        return self.values[index - 1] if index else self.initial

    def next_change(self, cycle):
        index = bisect.bisect_right(self.cycles, cycle)
        return self.cycles[index] if index < len(self.cycles) else None


@dataclass
class Job:
    due: int
    entry: int
    trigger: int = 0


@dataclass
class FaultWindow:
    set: int
    clear: int = None

    @property
    def fault_cycle(self):
        return self.set - 1

    def covers(self, cycle):
        return self.set <= cycle and (self.clear is None or cycle < self.clear)


# ============================================================================
# Cluster queue as the controller sees it
# ============================================================================


class ClusterPort:
    """Queue of one cluster; the cluster parts of the model subclass it.

    The controller asks about cycles in increasing order and pushes at the
    end of a cycle in which full() and faulted() were both false.
    """

    def full(self, cycle):
        raise NotImplementedError

    def faulted(self, cycle):
        raise NotImplementedError

    def push(self, entry):
        raise NotImplementedError

    def dropped(self, entry):
        """True when a fault in the push cycle kept entry out of the queue."""
        return entry.start is None and self.faulted(entry.cycle + 1)

    def next_change(self, cycle):
        """First cycle after cycle at which faulted() may change, or None."""
        return None


class StubCluster(ClusterPort):
    """Cluster that starts each entry a fixed number of cycles after the last one."""

    def __init__(self, name, op_cycles=16, cfg_cycles=1, elements_per_cycle=0, faults=()):
        self.name = name
        self.op_cycles = op_cycles
        self.cfg_cycles = cfg_cycles
        self.elements_per_cycle = elements_per_cycle
        self.faults = list(faults)
        self.entries = []
        self.last_start = None
        self.last_busy = 0

    def busy(self, entry):
        if entry.vclass == VCLASS_CFG:
            return self.cfg_cycles
        if self.elements_per_cycle == 0:
            return self.op_cycles
        return self.op_cycles + -(-entry.rs1_value // self.elements_per_cycle)

    def dropped_at(self, pushed, start):
        for window in self.faults:
            if pushed <= window.fault_cycle <= start:
                return window.set
        return None

    def push(self, entry):
        start = entry.cycle + 1
        if self.last_start is not None:
            start = max(start, self.last_start + self.last_busy)
        dropped = self.dropped_at(entry.cycle, start)
        self.entries.append((entry.cycle, start, dropped))
        if dropped is None:
            self.last_start = start
            self.last_busy = self.busy(entry)
        entry.start = None if dropped is not None else start

    def level(self, cycle):
        count = 0
        for pushed, start, dropped in self.entries:
            if pushed < cycle <= start and (dropped is None or cycle < dropped):
                count += 1
        return count

    def full(self, cycle):
        return self.level(cycle) >= QUEUE_DEPTH

    def faulted(self, cycle):
        return any(window.covers(cycle) for window in self.faults)

    def next_change(self, cycle):
        edges = [edge for window in self.faults for edge in (window.set, window.clear) if edge is not None and edge > cycle]
        return min(edges) if edges else None


# ============================================================================
# Scenario file
# ============================================================================


@dataclass
class Scenario:
    jobs: list = field(default_factory=list)
    irq_ext: Level = field(default_factory=Level)
    irq_allow: Level = field(default_factory=lambda: Level(initial=1))
    register_reads: dict = field(default_factory=dict)
    register_faults: dict = field(default_factory=dict)
    queues: dict = field(default_factory=dict)
    faults: dict = field(default_factory=dict)
    build: BuildOptions = field(default_factory=BuildOptions)
    max_cycles: int = DEFAULT_MAX_CYCLES

    def queue_settings(self, name):
        settings = self.queues.get(name, {})
        return (
            number(settings.get("op_cycles", 16)),
            number(settings.get("cfg_cycles", 1)),
            number(settings.get("elements_per_cycle", 0)),
        )

    def clusters(self):
        ports = {}
        for name in (ALU, MAC):
            op_cycles, cfg_cycles, elements_per_cycle = self.queue_settings(name)
            ports[name] = StubCluster(name, op_cycles, cfg_cycles, elements_per_cycle, self.faults.get(name, []))
        return ports

    def write_stimulus(self, path):
        """Flat form of the scenario, one event a line, for a testbench to read with $fscanf."""
        lines = []
        for name in (ALU, MAC):
            lines.append(f"queue {name} " + " ".join(str(value) for value in self.queue_settings(name)))
        for job in self.jobs:
            lines.append(f"job {job.due} {job.entry:08x} {job.trigger}")
        for label, level in (("irq_ext", self.irq_ext), ("irq_allow", self.irq_allow)):
            for cycle, value in zip(level.cycles, level.values):
                lines.append(f"{label} {cycle} {value}")
        for name in (ALU, MAC):
            for window in self.faults.get(name, []):
                lines.append(f"fault {name} {window.set} {-1 if window.clear is None else window.clear}")
        for address, values in sorted(self.register_reads.items()):
            for value in values:
                lines.append(f"reg {address:08x} {value & 0xFFFF_FFFF:08x}")
        for address, kinds in sorted(self.register_faults.items()):
            for kind in sorted(kinds):
                lines.append(f"regfault {address:08x} {kind}")
        lines.append("end")
        with open(path, "w", encoding="ascii") as stimulus:
            stimulus.write("\n".join(lines) + "\n")


KNOWN_KEYS = {"jobs", "irq_ext", "irq_allow", "registers", "register_faults", "queues", "faults", "build", "max_cycles", "comment"}


def load_scenario(path=None):
    if path is None:
        return Scenario()
    with open(path, encoding="utf-8") as handle:
        data = json.load(handle)
    unknown = set(data) - KNOWN_KEYS
    if unknown:
        raise ValueError(f"{path}: unknown keys {sorted(unknown)}")

    scenario = Scenario()
    scenario.jobs = sorted(
        (Job(number(job["due"]), number(job["entry"]), number(job.get("trigger", 0))) for job in data.get("jobs", [])),
        key=lambda job: (job.due, job.trigger),
    )
    scenario.irq_ext = Level(data.get("irq_ext", []), initial=0)
    scenario.irq_allow = Level(data.get("irq_allow", []), initial=1)

    for address, values in data.get("registers", {}).items():
        values = values if isinstance(values, list) else [values]
        if not values:
            raise ValueError(f"{path}: register {address} has no read value")
        scenario.register_reads[number(address)] = [number(value) for value in values]
    for fault in data.get("register_faults", []):
        access = fault.get("access", "both")
        if access not in ("read", "write", "both"):
            raise ValueError(f"{path}: register fault access must be read, write or both")
        kinds = {"read", "write"} if access == "both" else {access}
        scenario.register_faults.setdefault(number(fault["address"]), set()).update(kinds)

    for name, settings in data.get("queues", {}).items():
        if name not in (ALU, MAC):
            raise ValueError(f"{path}: unknown cluster {name}")
        scenario.queues[name] = settings
    for fault in data.get("faults", []):
        name = fault["cluster"]
        if name not in (ALU, MAC):
            raise ValueError(f"{path}: unknown cluster {name}")
        if ("set" in fault) == ("fault" in fault):
            raise ValueError(f"{path}: a fault window needs exactly one of set and fault")
        level_set = number(fault["set"]) if "set" in fault else number(fault["fault"]) + 1
        clear = fault.get("clear")
        window = FaultWindow(level_set, None if clear is None else number(clear))
        scenario.faults.setdefault(name, []).append(window)

    build = data.get("build", {})
    scenario.build = BuildOptions(
        has_cgen=bool(build.get("has_cgen", True)),
        has_butterfly=bool(build.get("has_butterfly", True)),
    )
    scenario.max_cycles = number(data.get("max_cycles", DEFAULT_MAX_CYCLES))
    return scenario
