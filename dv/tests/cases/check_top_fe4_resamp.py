#!/usr/bin/env python3
# ============================================================================
# check_top_fe4_resamp.py  Resampler outputs against a floating-point cubic
# ============================================================================

import argparse
import json
import math
import struct
import sys
from fractions import Fraction

import numpy
from scipy.signal import lfilter

from check_top_fe4_logs import elf_symbols, model_options, read_stores, run_model

INDEX_MASK = (1 << 48) - 1
FRACTION_ONE = 1 << 32
FULL_SCALE = 32768.0
SATURATION = 32767.5

# The Interface Specification, section Resampler: bound of an output part
# that does not saturate against lfilter and a floating-point cubic
BOUND = 2.3

# Run table entries as the programs lay them out
PLAN_WORDS = 46
PLAN_FIELDS = ("channel", "log2_decim", "taps", "buffer", "base", "count_lo", "count_hi", "flags", "tau0", "steps")
RUN_COUNT = 1
RUN_RESAMPLE = 2
COEFFICIENTS = 32

# Outputs after a candidate ratio change that must fit the candidate
CHANGE_WINDOW = 12

# Accepted level of the tone after the filter, in dBFS
TONE_LEVEL = (-6.5, -5.5)


class CheckError(Exception):
    """An input that cannot be read or a run that cannot be matched."""


# ============================================================================
# Inputs
# ============================================================================


def read_plan(path):
    symbols, sections = elf_symbols(path)
    if "fe4_plan" not in symbols or "fe4_plan_end" not in symbols:
        raise CheckError(f"{path}: no fe4_plan table")
    start, end = symbols["fe4_plan"], symbols["fe4_plan_end"]
    for address, contents in sections:
        if address <= start and end <= address + len(contents):
            words = struct.unpack_from(f"<{(end - start) // 4}I", contents, start - address)
            break
    else:
        raise CheckError(f"{path}: fe4_plan lies outside the loaded sections")
    if len(words) % PLAN_WORDS:
        raise CheckError(f"{path}: fe4_plan holds {len(words)} words, not a whole number of entries")

    entries = []
    for first in range(0, len(words), PLAN_WORDS):
        chunk = words[first:first + PLAN_WORDS]
        entry = dict(zip(PLAN_FIELDS, chunk))
        entry["steps"] = list(chunk[10:10 + entry["steps"]])
        coefficients = [value - (1 << 32) if value & 0x8000_0000 else value for value in chunk[14:14 + COEFFICIENTS]]
        taps = entry["taps"]
        half = (taps + 1) // 2
        entry["impulse"] = [coefficients[t] if t < half else coefficients[taps - 1 - t] for t in range(taps)]
        entry["decimation"] = 1 << entry["log2_decim"]
        entry["count"] = entry["count_lo"] | (entry["count_hi"] & 0xFFFF) << 32
        entries.append(entry)
    return entries


def split_word(word):
    parts = []
    for value in ((word >> 16) & 0xFFFF, word & 0xFFFF):
        parts.append(value - 0x10000 if value & 0x8000 else value)
    return parts


def read_antenna_log(path):
    beats = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 3:
                beats.setdefault(int(fields[0]), []).append((int(fields[1]), int(fields[2], 16)))
    for channel in beats:
        beats[channel].sort()
    return beats


# ============================================================================
# Runs
# ============================================================================


def split_runs(beats, period):
    """Accepted beats cut into channel runs; a reset refuses at least one beat."""
    runs = []
    for cycle, word in beats:
        if not runs or cycle - runs[-1][-1][0] > period:
            runs.append([])
        runs[-1].append((cycle, word))
    return runs


def filter_outputs(entry, inputs):
    """y(i) of the floating-point filter for I and Q."""
    weights = [weight / FULL_SCALE for weight in entry["impulse"]]
    parts = numpy.array([split_word(word) for _, word in inputs], dtype=float)
    decimation = entry["decimation"]
    return [lfilter(weights, [1.0], parts[:, part])[::decimation] for part in (0, 1)]


def lagrange(values, mu):
    a, b, c, d = values
    return (-a * mu * (mu - 1) * (mu - 2) / 6 + b * (mu + 1) * (mu - 1) * (mu - 2) / 2
            - c * (mu + 1) * mu * (mu - 2) / 2 + d * (mu + 1) * mu * (mu - 1) / 6)


class Run:
    def __init__(self, channel, number, entry, inputs, stores):
        self.channel = channel
        self.number = number
        self.entry = entry
        self.inputs = inputs
        self.filtered = filter_outputs(entry, inputs)
        self.first_index = stores[0][1] if stores else None
        self.outputs = {}
        for _, index, _, _, word in stores:
            k = (index - self.first_index) & INDEX_MASK
            if k in self.outputs:
                raise CheckError(f"channel {channel} run {number}: index {index:#x} stored twice")
            self.outputs[k] = split_word(word)
        self.last = max(self.outputs) if self.outputs else -1
        self.taus = {}
        self.changes = []
        self.worst = 0.0
        self.checked = 0
        self.saturated = 0
        self.failures = []

    def neighbours(self, tau):
        """y(i-1) to y(i+2) of I and Q and mu, or None past the filter outputs."""
        whole = math.floor(tau)
        mu = float(tau - whole)
        values = []
        for part in (0, 1):
            series = self.filtered[part]
            if whole + 2 >= len(series):
                return None, mu
            values.append([series[i] if i >= 0 else 0.0 for i in range(whole - 1, whole + 3)])
        return values, mu

    def error(self, k, tau):
        """Largest part error of output k at tau, or None when it saturates or has no output."""
        if k not in self.outputs:
            return None
        values, mu = self.neighbours(tau)
        if values is None:
            return math.inf
        worst = 0.0
        for part in (0, 1):
            exact = lagrange(values[part], mu)
            if max(abs(value) for value in values[part]) > SATURATION or abs(exact) > SATURATION:
                return None
            worst = max(worst, abs(self.outputs[k][part] - exact))
        return worst

    def fits(self, k, tau, ratio):
        """Outputs k+1 to k+CHANGE_WINDOW within the bound when the ratio from tau(k) is ratio."""
        seen = 0
        for step in range(1, CHANGE_WINDOW + 1):
            error = self.error(k + step, tau + step * ratio)
            if error is None:
                continue
            if error > BOUND:
                return False
            seen += 1
        return seen > 0

    def check(self):
        ratios = [Fraction(1, 2) + Fraction(step, FRACTION_ONE) for step in self.entry["steps"]]
        current = 0
        tau = Fraction(self.entry["tau0"], FRACTION_ONE)
        for k in range(self.last + 1):
            self.taus[k] = tau
            error = self.error(k, tau)
            if error is None:
                self.saturated += k in self.outputs
            else:
                self.checked += 1
                self.worst = max(self.worst, error)
                if error > BOUND and len(self.failures) < 10:
                    self.failures.append(f"output {k} at tau {float(tau):.6f}: {self.outputs[k]} is {error:.3f} LSB off")

            # A ratio write found: tau(k+1) is the first time at the new ratio
            if current + 1 < len(ratios) and self.fits(k, tau, ratios[current + 1]) and not self.fits(k, tau, ratios[current]):
                current += 1
                self.changes.append(k)
            tau += ratios[current]
        if current + 1 < len(ratios):
            self.failures.append(f"{len(ratios) - 1 - current} of the ratio writes not found in the outputs")
        if self.entry["flags"] & RUN_COUNT and self.first_index != self.entry["count"]:
            self.failures.append(f"first output index {self.first_index:#x}, DFE_COUNT was {self.entry['count']:#x}")
        missing = self.last + 1 - len(self.outputs)
        if missing:
            self.failures.append(f"{missing} outputs missing between index {self.first_index:#x} and the last")
        if self.checked == 0:
            self.failures.append("no output to check")

    def tone(self, frequency):
        """SNR in dB of the outputs against the fitted tone at tau(k), and the tone level in dBFS."""
        warm = math.ceil((self.entry["taps"] - 1) / self.entry["decimation"]) + 1
        phase = 2.0 * math.pi * frequency * self.entry["decimation"]
        ideal = []
        measured = []
        for k, tau in sorted(self.taus.items()):
            if tau < warm or k not in self.outputs:
                continue
            ideal.append(complex(math.cos(phase * float(tau)), math.sin(phase * float(tau))))
            measured.append(complex(*self.outputs[k]))
        if len(ideal) < 100:
            raise CheckError(f"channel {self.channel} run {self.number}: {len(ideal)} tone outputs")
        ideal = numpy.array(ideal)
        measured = numpy.array(measured)
        gain = numpy.vdot(ideal, measured) / numpy.vdot(ideal, ideal)
        signal = numpy.sum(numpy.abs(gain * ideal) ** 2)
        noise = numpy.sum(numpy.abs(measured - gain * ideal) ** 2)
        return 10.0 * math.log10(signal / noise), 20.0 * math.log10(abs(gain) / FULL_SCALE), len(ideal)


# ============================================================================
# Checks
# ============================================================================


def build_runs(plan, setup, beats, prefix):
    antennas = setup.get("antennas", [])
    runs = []
    for channel in range(4):
        entries = [entry for entry in plan if entry["channel"] == channel]
        if not entries:
            continue
        spec = antennas[channel] if channel < len(antennas) else {}
        if spec.get("gaps") or spec.get("bursts"):
            raise CheckError(f"antenna {channel}: gaps and bursts would split a run")
        pieces = split_runs(beats.get(channel, []), int(spec.get("period", 6)))
        if len(pieces) != len(entries):
            raise CheckError(f"channel {channel}: {len(pieces)} runs in the antenna log, the program has {len(entries)}")
        stores = read_stores(prefix, channel)
        for number, (entry, inputs) in enumerate(zip(entries, pieces)):
            if not entry["flags"] & RUN_RESAMPLE:
                continue
            end = pieces[number + 1][0][0] if number + 1 < len(pieces) else 1 << 62
            owned = [store for store in stores if inputs[0][0] <= store[0] < end]
            runs.append(Run(channel, number, entry, inputs, owned))
    return runs


def check_lockstep(runs, channels):
    """Equal words at every index and ratio changes at the same index on channels released together."""
    failures = []
    by_channel = {}
    for run in runs:
        by_channel.setdefault(run.channel, []).append(run)
    reference = by_channel.get(channels[0], [])
    for channel in channels[1:]:
        others = by_channel.get(channel, [])
        if len(others) != len(reference):
            failures.append(f"lockstep: channel {channel} has {len(others)} runs, channel {channels[0]} {len(reference)}")
            continue
        for first, other in zip(reference, others):
            if first.first_index != other.first_index:
                failures.append(f"lockstep: channel {channel} starts at index {other.first_index:#x}, "
                                f"channel {channels[0]} at {first.first_index:#x}")
            # The halt may store one last output of a lower channel that a
            # higher one still held in its output FIFO, so the tails can differ
            end = min(first.last, other.last)
            differ = sorted(k for k in set(first.outputs) | set(other.outputs)
                            if k <= end and first.outputs.get(k) != other.outputs.get(k))
            if differ:
                failures.append(f"lockstep: channel {channel} run {other.number} differs from channel {channels[0]} "
                                f"at {len(differ)} outputs, first k = {differ[0]}")
            if first.changes != other.changes:
                failures.append(f"lockstep: ratio changes after outputs {other.changes} on channel {channel}, "
                                f"{first.changes} on channel {channels[0]}")
    if not failures:
        print(f"lockstep: channels {', '.join(map(str, channels))} store equal samples at every index "
              f"and change their ratio after the same outputs")
    return failures


def main():
    parser = argparse.ArgumentParser(description="Check stored resampler outputs against lfilter and a cubic at the exact times.")
    parser.add_argument("--elf", required=True, help="linked program with its fe4_plan table")
    parser.add_argument("--setup", required=True, help="setup file with the antenna entries")
    parser.add_argument("--antennas", required=True, help="testbench log of accepted antenna beats")
    parser.add_argument("--stores", required=True, help="prefix of the testbench's buffer write logs")
    parser.add_argument("--tone", action="append", default=[],
                        help="CHANNEL:RUN[:DB] measures the SNR of that run's tone, at least DB when given")
    parser.add_argument("--lockstep", action="append", default=[], help="CH,CH,...: channels that must store equal outputs")
    parser.add_argument("model", nargs=argparse.REMAINDER, help="-- then the arguments of run_top.py")
    args = parser.parse_args()

    # The model's comparisons first, so its mismatches head the log
    status = run_model(model_options(args.model))

    try:
        plan = read_plan(args.elf)
        with open(args.setup, encoding="utf-8") as handle:
            setup = json.load(handle)
        beats = read_antenna_log(args.antennas)
        runs = build_runs(plan, setup, beats, args.stores)
    except (OSError, ValueError, CheckError) as error:
        print(f"check_top_fe4_resamp: {error}")
        return max(status, 2)
    if not runs:
        print("check_top_fe4_resamp: no run with the resampler on")
        return max(status, 2)

    failures = []
    worst = 0.0
    for run in runs:
        run.check()
        worst = max(worst, run.worst)
        steps = ", ".join(f"{step:#010x}" for step in run.entry["steps"])
        changes = ", ".join(f"k = {k} (index {(run.first_index + k + 1) & INDEX_MASK:#x} first at the new ratio)" for k in run.changes)
        print(f"channel {run.channel} run {run.number}: decimation {run.entry['decimation']}, {run.entry['taps']} taps, "
              f"STEP {steps}, tau0 {run.entry['tau0']:#010x}, {len(run.inputs)} inputs, {len(run.outputs)} outputs from index "
              f"{run.first_index:#x}, {run.checked} checked, worst {run.worst:.4f} LSB, {run.saturated} saturated"
              + (f", ratio changes after {changes}" if run.changes else ""))
        failures += [f"channel {run.channel} run {run.number}: {line}" for line in run.failures]

    for request in args.tone:
        fields = request.split(":")
        channel, number = int(fields[0]), int(fields[1])
        matches = [run for run in runs if (run.channel, run.number) == (channel, number)]
        spec = setup["antennas"][channel]
        if not matches or "frequency" not in spec:
            failures.append(f"tone: channel {channel} run {number} has no resampled tone")
            continue
        try:
            snr, level, count = matches[0].tone(float(spec["frequency"]))
        except CheckError as error:
            failures.append(f"tone: {error}")
            continue
        relative = float(spec["frequency"]) * matches[0].entry["decimation"]
        target = f", at least {float(fields[2]):.0f} dB required" if len(fields) > 2 else ""
        print(f"tone: channel {channel} run {number} at {relative:g} of the filter output rate, {level:.2f} dBFS, "
              f"SNR {snr:.2f} dB over {count} outputs{target}")
        if len(fields) > 2 and snr < float(fields[2]):
            failures.append(f"tone: SNR {snr:.2f} dB on channel {channel} below {fields[2]} dB")
        if len(fields) > 2 and not TONE_LEVEL[0] <= level <= TONE_LEVEL[1]:
            failures.append(f"tone: level {level:.2f} dBFS on channel {channel}, not -6 dBFS")

    for group in args.lockstep:
        failures += check_lockstep(runs, [int(channel) for channel in group.split(",")])

    for line in failures:
        print(f"FAIL {line}")
    print(f"check_top_fe4_resamp: {len(runs)} resampled runs, worst error {worst:.4f} LSB against the bound of {BOUND} LSB, "
          f"{len(failures)} failures")
    return max(status, 1 if failures else 0)


if __name__ == "__main__":
    sys.exit(main())
