# ============================================================================
# test_tools.py  Command-line entries and the scenario reader
# ============================================================================

import json
import os
import subprocess
import sys
import tempfile
import unittest

MODEL = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, MODEL)
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mbp_model.scenario import load_scenario  # noqa: E402
from rv32 import end_sequence, li, opi, vector  # noqa: E402


def script(name, *args):
    return subprocess.run([sys.executable, os.path.join(MODEL, name), *args], capture_output=True, text=True)


class Tools(unittest.TestCase):
    def setUp(self):
        self.folder = tempfile.TemporaryDirectory()
        self.path = self.folder.name

    def tearDown(self):
        self.folder.cleanup()

    def write(self, name, text):
        path = os.path.join(self.path, name)
        with open(path, "w", encoding="ascii") as handle:
            handle.write(text)
        return path

    def predict(self, words, scenario=None):
        itcm = self.write("p.itcm.hex", "".join(f"{word:08x}\n" for word in words))
        dtcm = self.write("p.dtcm.hex", "00000000\n")
        out = os.path.join(self.path, "expected.trace")
        args = ["--itcm", itcm, "--dtcm", dtcm, "--out", out]
        if scenario is not None:
            args += ["--scenario", self.write("s.json", json.dumps(scenario))]
            args += ["--stimulus", os.path.join(self.path, "stimulus.txt")]
        result = script("run_ctl.py", *args)
        return result, out

    def test_trace_lines(self):
        result, out = self.predict([opi("addi", "a0", 0, 42)] + end_sequence())
        self.assertEqual(result.returncode, 0, result.stderr)
        with open(out, encoding="ascii") as trace:
            lines = trace.read().splitlines()
        self.assertEqual(lines[0], "00000000 02a00513 10 0000002a 5")
        self.assertEqual(lines[-1].split()[4], "9")

    def test_compare_finds_every_mismatch(self):
        result, out = self.predict([opi("addi", "a0", 0, 42)] + end_sequence())
        with open(out, encoding="ascii") as trace:
            lines = trace.read().splitlines()
        self.assertEqual(script("compare_trace.py", out, out).returncode, 0)

        shifted = [" ".join(line.split()[:4] + [str(int(line.split()[4]) + 1)]) for line in lines]
        actual = self.write("shifted.trace", "\n".join(shifted) + "\n0000001c 0000006f 0 00000000 40\n")
        result = script("compare_trace.py", out, actual)
        self.assertEqual(result.returncode, 1)
        self.assertEqual(result.stdout.count("cycle differ"), len(lines))

        shorter = self.write("short.trace", "\n".join(lines[:-1]) + "\n")
        self.assertEqual(script("compare_trace.py", out, shorter).returncode, 1)

    def test_compare_refuses_bad_traces(self):
        result, out = self.predict([opi("addi", "a0", 0, 42)] + end_sequence())
        empty = self.write("empty.trace", "")
        garbled = self.write("garbled.trace", "00000000 zz 1 0 4\n")
        short = self.write("fields.trace", "00000000 00000013 0 0\n")
        for path in (empty, garbled, short, os.path.join(self.path, "missing.trace")):
            with self.subTest(path=os.path.basename(path)):
                self.assertNotEqual(script("compare_trace.py", out, path).returncode, 0)

    def test_program_without_end_fails(self):
        result, _ = self.predict([0x0000006F], {"max_cycles": 100})
        self.assertEqual(result.returncode, 1)

    def test_stimulus_file(self):
        scenario = {
            "jobs": [{"due": 40, "entry": "0x200"}],
            "irq_ext": [[30, 1], [33, 0]],
            "faults": [{"cluster": "mac", "set": 50}, {"cluster": "alu", "fault": 60, "clear": 70}],
            "queues": {"alu": {"op_cycles": 5}},
            "registers": {"0x24000": [1, 2]},
            "register_faults": [{"address": "0x22000", "access": "write"}],
        }
        words = li("a0", 16) + [vector("alu", 0, 2, 2, "a0", 0)] + end_sequence()
        result, _ = self.predict(words, scenario)
        self.assertEqual(result.returncode, 0, result.stderr)
        with open(os.path.join(self.path, "stimulus.txt"), encoding="ascii") as stimulus:
            lines = stimulus.read().splitlines()
        self.assertEqual(
            lines,
            [
                "queue alu 5 1 0",
                "queue mac 16 1 0",
                "job 40 00000200 0",
                "irq_ext 30 1",
                "irq_ext 33 0",
                "fault alu 61 70",
                "fault mac 50 -1",
                "reg 00024000 00000001",
                "reg 00024000 00000002",
                "regfault 00022000 write",
                "end",
            ],
        )

    def test_scenario_rejects_unknown_keys(self):
        path = self.write("bad.json", json.dumps({"job": []}))
        with self.assertRaises(ValueError):
            load_scenario(path)

    def test_fault_window_takes_one_start(self):
        for window in ({"cluster": "alu"}, {"cluster": "alu", "set": 5, "fault": 4}):
            with self.subTest(window=window):
                path = self.write("bad.json", json.dumps({"faults": [window]}))
                with self.assertRaises(ValueError):
                    load_scenario(path)


if __name__ == "__main__":
    unittest.main()
