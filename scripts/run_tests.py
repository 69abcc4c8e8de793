#!/usr/bin/env python3
# ============================================================================
# run_tests.py  Run the listed tests on the simulator
# ============================================================================

import argparse
import hashlib
import heapq
import json
import os
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

KEYS = {"seeds", "program", "model", "check", "param", "define", "hooks", "random_init", "random_seeds", "timeout"}
REPEATED = {"param", "define"}
BUILD_TIMEOUT = 1800
MODEL_TIMEOUT = 600
TAIL_LINES = 15
LOG_LIMIT = 64 << 20
POLL_SECONDS = 0.2

# ============================================================================
# Lists
# ============================================================================


class ListError(Exception):
    pass


class Test:
    def __init__(self, name, top, files):
        self.name = name
        self.top = top
        self.files = files
        self.seeds = None
        self.program = None
        self.model = None
        self.check = None
        self.params = []
        self.defines = []
        self.hooks = None
        self.random_init = None
        self.random_seeds = None
        self.timeout = None
        self.plusargs = []


def read_tests(path):
    tests = []
    names = set()
    with open(path, encoding="utf-8") as listing:
        for number, raw in enumerate(listing, start=1):
            origin = f"{path}:{number}"
            try:
                words = shlex.split(raw, comments=True)
            except ValueError as error:
                raise ListError(f"{origin}: {error}") from None
            if not words:
                continue
            if len(words) < 3:
                raise ListError(f"{origin}: a test needs a name, a testbench top and a file list")
            test = Test(words[0], words[1], words[2])
            if test.name in names:
                raise ListError(f"{origin}: test {test.name} is listed twice")
            names.add(test.name)

            for word in words[3:]:
                if word.startswith("+"):
                    test.plusargs.append(word)
                    continue
                key, equals, value = word.partition("=")
                if not equals or key not in KEYS or not value:
                    raise ListError(f"{origin}: cannot read '{word}'")
                if key in REPEATED:
                    getattr(test, key + "s").append(value)
                elif getattr(test, key) is not None:
                    raise ListError(f"{origin}: {key} is given twice")
                elif key in ("seeds", "random_seeds"):
                    try:
                        setattr(test, key, [int(seed) for seed in value.split(",")])
                    except ValueError:
                        raise ListError(f"{origin}: {key} must be integers, found '{value}'") from None
                elif key == "random_init":
                    test.random_init = [module for module in value.split(",") if module]
                elif key == "timeout":
                    try:
                        test.timeout = float(value)
                    except ValueError:
                        raise ListError(f"{origin}: timeout must be seconds, found '{value}'") from None
                else:
                    setattr(test, key, value)
            for param in test.params:
                if "=" not in param:
                    raise ListError(f"{origin}: param needs NAME=VALUE, found '{param}'")
            param_names = [param.split("=", 1)[0] for param in test.params]
            if len(set(param_names)) != len(param_names):
                raise ListError(f"{origin}: a parameter is given twice")
            if test.random_seeds is not None and not test.random_init:
                raise ListError(f"{origin}: random_seeds needs random_init")
            if test.random_seeds is not None and test.seeds is None:
                raise ListError(f"{origin}: random_seeds needs seeds")
            if test.random_seeds is not None:
                stray = sorted(set(test.random_seeds) - set(test.seeds))
                if stray:
                    raise ListError(f"{origin}: random_seeds names seeds the test does not run: {stray}")
            tests.append(test)
    return tests


def read_known(path):
    known = {}
    if not path.exists():
        return known
    with open(path, encoding="utf-8") as listing:
        for number, raw in enumerate(listing, start=1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                raise ListError(f"{path}:{number}: known issue {name} has no reason")
            known[name] = reason.strip()
    return known


# ============================================================================
# Commands
# ============================================================================


class Simulator:
    def __init__(self):
        self.build = os.environ.get("TEST_SIM_BUILD", "")
        self.run = os.environ.get("TEST_SIM_RUN", "")
        self.param = os.environ.get("TEST_SIM_PARAM", "")
        self.define = os.environ.get("TEST_SIM_DEFINE", "")
        self.random_init = os.environ.get("TEST_SIM_RANDOM_INIT", "")
        self.tidy = os.environ.get("TEST_SIM_TIDY", "")
        if not self.run or not self.param or not self.define:
            raise ListError("the simulator is not configured (TEST_SIM_RUN, TEST_SIM_PARAM, TEST_SIM_DEFINE); run the tests through make")


def expand(template, scalars, lists):
    """Split a template into words, put in scalars and expand whole-word lists."""
    argv = []
    for word in shlex.split(template):
        if word.startswith("{") and word.endswith("}") and word[1:-1] in lists:
            argv.extend(lists[word[1:-1]])
        else:
            argv.append(word.format(**scalars))
    return argv


def execute(argv, cwd, log_path, timeout, env=None):
    """Run one command into a log; return its exit code, or a reason it was stopped."""
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in argv) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(
                argv,
                cwd=cwd,
                stdout=log,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                env=env,
                start_new_session=True,
            )
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return 127, None

        # A run that floods its log is stopped before it fills the disk
        deadline = time.monotonic() + timeout
        reason = None
        while process.poll() is None:
            if time.monotonic() > deadline:
                reason = f"no end after {timeout:.0f} s"
            elif os.path.getsize(log_path) > LOG_LIMIT:
                reason = f"log over {LOG_LIMIT >> 20} MiB"
            if reason:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                log.write(f"\nstopped: {reason}\n")
                return None, reason
            time.sleep(POLL_SECONDS)
        return process.returncode, None


def tail(path):
    try:
        lines = Path(path).read_text(encoding="utf-8", errors="replace").splitlines()
    except OSError:
        return []
    return lines[-TAIL_LINES:]


# ============================================================================
# Scheduler
# ============================================================================


class Scheduler:
    """Workers that take a waiting build first, up to a limit, then the run of best rank."""

    def __init__(self, workers, build_limit):
        self.workers = max(1, workers)
        self.build_limit = max(1, build_limit)
        self.condition = threading.Condition()
        self.builds = []
        self.runs = []
        self.count = 0
        self.pending = 0
        self.building = 0
        self.error = None

    def add_build(self, weight, job):
        """Queue a build; of the waiting builds the one of highest weight starts first."""
        with self.condition:
            self.count += 1
            self.builds.append((weight, self.count, job))
            self.pending += 1
            self.condition.notify()

    def add_run(self, rank, job):
        with self.condition:
            self.count += 1
            heapq.heappush(self.runs, (rank, self.count, job))
            self.pending += 1
            self.condition.notify()

    def take(self):
        with self.condition:
            while True:
                if self.builds and self.building < self.build_limit:
                    self.building += 1
                    weight, count, job = max(self.builds, key=lambda build: (build[0](), -build[1]))
                    self.builds.remove((weight, count, job))
                    return job, True
                if self.runs:
                    return heapq.heappop(self.runs)[2], False
                if self.pending == 0:
                    return None, False
                self.condition.wait()

    def work(self):
        while True:
            job, is_build = self.take()
            if job is None:
                return
            try:
                job()
            except BaseException as error:
                with self.condition:
                    self.error = self.error or error
            finally:
                with self.condition:
                    self.pending -= 1
                    self.building -= is_build
                    self.condition.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.work, daemon=True) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        if self.error:
            raise self.error


# ============================================================================
# Runner
# ============================================================================


class Runner:
    def __init__(self, args, simulator, known, scheduler, history):
        self.root = args.root
        self.known = known
        self.build_dir = args.build_dir
        self.simulator = simulator
        self.scheduler = scheduler
        self.history = history
        self.default_seeds = args.seeds
        self.default_timeout = args.timeout
        self.builds = {}
        self.waiting = {}
        self.lock = threading.Lock()
        self.results = []

    def report(self, test, seed, status, seconds, detail, log):
        with self.lock:
            self.results.append(
                {
                    "test": test.name,
                    "seed": seed,
                    "status": status,
                    "seconds": round(seconds, 1),
                    "detail": detail,
                    "log": str(log) if log else "",
                    "random_start": seed is not None and self.random_start(test, seed),
                }
            )
            label = "PASS" if status == "pass" else "KNOWN" if test.name in self.known else "FAIL"
            seed_text = f"seed {seed}" if seed is not None else ""
            if seed is not None and self.random_start(test, seed):
                seed_text += " r"
            line = f"{label:<6}{test.name:<32} {seed_text:<10} {seconds:7.1f} s"
            if detail:
                line += f"  {status}: {detail}"
            print(line, flush=True)
            if status != "pass" and log:
                print(f"      log {log}")
                for text in tail(log):
                    print(f"      | {text}")

    def lists_for(self, test):
        params = [
            word
            for param in test.params
            for word in expand(self.simulator.param, dict(zip(("name", "value"), param.split("=", 1))), {})
        ]
        defines = [word for define in test.defines for word in expand(self.simulator.define, {"define": define}, {})]
        return params, defines

    def build_key(self, test):
        """Tests that differ only in the order of their parameters or defines share a build."""
        return hashlib.sha1(repr((test.top, test.files, sorted(test.params), sorted(test.defines))).encode()).hexdigest()[:12]

    def build(self, test, key):
        """Build the testbench once for each top, file list, parameter and define set."""
        params, defines = self.lists_for(test)
        folder = self.build_dir / "_build" / f"{test.top}-{key}"
        folder.mkdir(parents=True, exist_ok=True)
        scalars = {"files": test.files, "top": test.top, "build": str(folder), "root": str(self.root)}
        lists = {"params": params, "defines": defines}
        outcome = (folder, scalars, lists, None)
        if self.simulator.build:
            log = folder / "build.log"
            start = time.monotonic()
            code, reason = execute(expand(self.simulator.build, scalars, lists), self.root, log, BUILD_TIMEOUT)
            with self.lock:
                print(f"built {test.top} from {test.files} in {time.monotonic() - start:.1f} s", flush=True)
            if code is None:
                outcome = (folder, scalars, lists, ("timeout", f"build: {reason}", log))
            elif code != 0:
                outcome = (folder, scalars, lists, ("build-error", f"the build exited {code}", log))
            elif self.simulator.tidy:
                # Intermediate files of a build are removed, because a run
                # of every build variant would otherwise fill a small disk
                tidy_log = folder / "tidy.log"
                code, reason = execute(expand(self.simulator.tidy, scalars, lists), self.root, tidy_log, BUILD_TIMEOUT)
                if code != 0:
                    outcome = (folder, scalars, lists, ("build-error", f"the tidy step exited {code}", tidy_log))
        with self.lock:
            self.builds[key] = outcome
            waiting = self.waiting.pop(key)
        for other in waiting:
            self.part_done(other)

    def program(self, test, folder):
        cases = self.root / "dv" / "tests" / "cases"
        sources = [cases / f"{test.program}{suffix}" for suffix in (".S", ".c")]
        source = next((path for path in sources if path.exists()), None)
        if source is None:
            return None, f"no program {test.program}.S or .c in dv/tests/cases", None
        log = folder / "program.log"
        script = self.root / "scripts" / "build_program.py"
        code, _ = execute(
            [sys.executable, str(script), str(source), str(folder), "--root", str(self.root)],
            self.root,
            log,
            MODEL_TIMEOUT,
        )
        if code != 0:
            return None, "the program did not build", log
        stem = folder / test.program
        return {"elf": f"{stem}.elf", "itcm": f"{stem}.itcm.hex", "dtcm": f"{stem}.dtcm.hex"}, None, None

    def start(self, test, order):
        """Queue the test's build, unless another test queued it, and its program."""
        folder = self.build_dir / test.name
        folder.mkdir(parents=True, exist_ok=True)
        if not (self.root / test.files).is_file():
            self.report(test, None, "error", 0.0, f"no file list {test.files}", None)
            return
        test.order = order
        test.started = time.monotonic()
        test.images = {"elf": "", "itcm": "", "dtcm": ""}
        test.problem = None
        test.parts = 2
        test.key = self.build_key(test)
        with self.lock:
            built = test.key in self.builds
            first = not built and test.key not in self.waiting
            if not built:
                self.waiting.setdefault(test.key, []).append(test)
        if first:
            self.scheduler.add_build(lambda: self.weight(test.key), lambda: self.build(test, test.key))
        if built:
            self.part_done(test)
        self.scheduler.add_run((0, order), lambda: self.prepare(test, folder))

    def weight(self, key):
        """Seeds that wait for a build, so the build of the most seeds starts first."""
        with self.lock:
            return sum(len(test.seeds or self.default_seeds) for test in self.waiting.get(key, []))

    def prepare(self, test, folder):
        if test.program:
            built, problem, log = self.program(test, folder)
            if problem:
                test.problem = ("error", problem, log)
            else:
                test.images = built
        self.part_done(test)

    def part_done(self, test):
        """Queue the seeds once the program and the build are both there."""
        with self.lock:
            test.parts -= 1
            if test.parts:
                return
            build_folder, scalars, lists, problem = self.builds[test.key]
        problem = test.problem or problem
        if problem:
            status, detail, log = problem
            self.report(test, None, status, time.monotonic() - test.started, detail, log)
            return
        folder = self.build_dir / test.name
        for seed in test.seeds or self.default_seeds:
            rank = (1, -self.history.get((test.name, seed), 0.0), test.order, seed)
            self.scheduler.add_run(
                rank, lambda seed=seed: self.run_seed(test, seed, folder, build_folder, scalars, lists, test.images)
            )

    @staticmethod
    def random_start(test, seed):
        if not test.random_init:
            return False
        return test.random_seeds is None or seed in test.random_seeds

    def run_seed(self, test, seed, folder, build_folder, scalars, lists, images):
        start = time.monotonic()
        run_folder = folder / f"seed{seed}"
        run_folder.mkdir(parents=True, exist_ok=True)
        log = run_folder / "sim.log"
        values = dict(scalars)
        values.update(images)
        values.update({"name": test.name, "seed": seed, "run": str(run_folder), "test": str(folder)})

        if test.model and not self.helper(test, seed, "model", test.model, values, run_folder, start):
            return

        try:
            plusargs = [word.format(**values) for word in test.plusargs]
        except (KeyError, ValueError) as error:
            self.report(test, seed, "error", 0.0, f"plusarg: {error}", None)
            return
        if test.hooks:
            plusargs = [f"+hooks={test.hooks}"] + plusargs
        if test.program:
            plusargs = [f"+itcm={images['itcm']}", f"+dtcm={images['dtcm']}"] + plusargs
        random_init = []
        if self.random_start(test, seed):
            for module in test.random_init:
                words = expand(self.simulator.random_init, {"seed": seed, "module": module}, {})
                if words != random_init[-len(words):]:
                    random_init.extend(words)
        lists = dict(lists, plusargs=plusargs, random_init=random_init)

        timeout = test.timeout or self.default_timeout
        code, reason = execute(expand(self.simulator.run, values, lists), self.root, log, timeout)
        seconds = time.monotonic() - start
        text = log.read_text(encoding="utf-8", errors="replace")
        if code is None and reason.startswith("log"):
            self.report(test, seed, "fail", seconds, reason, log)
        elif code is None:
            self.report(test, seed, "timeout", seconds, reason, log)
        elif code != 0:
            self.report(test, seed, "fail", seconds, f"the simulator exited {code}", log)
        elif "TEST FAILED" in text:
            self.report(test, seed, "fail", seconds, "the testbench printed TEST FAILED", log)
        elif "TEST PASSED" not in text:
            self.report(test, seed, "fail", seconds, "no TEST PASSED line", log)
        elif test.check:
            if self.helper(test, seed, "check", test.check, values, run_folder, start):
                self.report(test, seed, "pass", time.monotonic() - start, "", log)
        else:
            self.report(test, seed, "pass", seconds, "", log)

    def helper(self, test, seed, role, command, values, run_folder, start):
        """Run the model before a seed or the check after it; report and return False on a failure."""
        env = dict(os.environ)
        env["PYTHONPATH"] = os.pathsep.join(filter(None, [str(self.root / "dv" / "model"), env.get("PYTHONPATH")]))
        log = run_folder / f"{role}.log"
        try:
            argv = expand(command, values, {})
        except (KeyError, ValueError, IndexError) as error:
            self.report(test, seed, "error", 0.0, f"{role} command: {error}", None)
            return False
        code, reason = execute(argv, self.root, log, MODEL_TIMEOUT, env=env)
        if code == 0:
            return True
        detail = f"{role}: {reason}" if code is None else f"the {role} exited {code}"
        status = "fail" if role == "check" and code is not None else "error"
        self.report(test, seed, status, time.monotonic() - start, detail, log)
        return False


# ============================================================================
# Main
# ============================================================================


def seed_text(result):
    return "" if result["seed"] is None else f" seed {result['seed']}"


def read_history(path):
    """Seconds of each seed in the results of an earlier run, so the longest start first."""
    try:
        results = json.loads(path.read_text(encoding="utf-8")) if path else []
        return {(result["test"], result["seed"]): float(result["seconds"]) for result in results}
    except (OSError, ValueError, KeyError, TypeError):
        return {}


def prune(folder):
    """Delete every file but the logs under a build folder."""
    for path in sorted(folder.rglob("*"), reverse=True):
        if path.is_dir():
            if not any(path.iterdir()):
                path.rmdir()
        elif path.suffix != ".log":
            path.unlink()


def main():
    parser = argparse.ArgumentParser(description="Run the tests of a test list on the simulator.")
    parser.add_argument("--list", required=True, type=Path)
    parser.add_argument("--known", type=Path, default=None)
    parser.add_argument("--build-dir", required=True, type=Path)
    parser.add_argument("--root", type=Path, default=Path.cwd())
    parser.add_argument("--only", default="", help="comma-separated test names")
    parser.add_argument("--jobs", type=int, default=2, help="builds and runs at a time")
    parser.add_argument("--build-jobs", type=int, default=0, help="builds at a time (default: a quarter of --jobs, rounded)")
    parser.add_argument("--seeds", default="1", help="seeds of tests that name none")
    parser.add_argument("--timeout", type=float, default=600.0, help="seconds a run")
    parser.add_argument("--results", type=Path, default=None, help="JSON file of the results")
    parser.add_argument("--prune-builds", action="store_true", help="keep only the logs of the builds at the end")
    args = parser.parse_args()
    args.root = args.root.resolve()
    args.build_dir = args.build_dir.resolve()
    args.seeds = [int(seed) for seed in args.seeds.replace(",", " ").split()]

    try:
        simulator = Simulator()
        tests = read_tests(args.list)
        known = read_known(args.known) if args.known else {}
    except (OSError, ListError) as error:
        print(f"run_tests: {error}", file=sys.stderr)
        return 2

    if args.only:
        wanted = [name for name in args.only.replace(",", " ").split()]
        missing = [name for name in wanted if name not in {test.name for test in tests}]
        if missing:
            print(f"run_tests: not in {args.list}: {', '.join(missing)}", file=sys.stderr)
            return 2
        tests = [test for test in tests if test.name in wanted]
    if not tests:
        print(f"run_tests: {args.list} lists no test, so nothing was checked", file=sys.stderr)
        return 2
    for name in sorted(set(known) - {test.name for test in tests}):
        if not args.only:
            print(f"run_tests: known issue {name} names no listed test")

    args.build_dir.mkdir(parents=True, exist_ok=True)
    history = read_history(args.results)
    # A build runs several compiler processes of its own
    build_jobs = args.build_jobs or max(1, (args.jobs + 2) // 4)
    scheduler = Scheduler(args.jobs, build_jobs)
    runner = Runner(args, simulator, known, scheduler, history)
    print(
        f"run_tests: {len(tests)} tests, {args.jobs} at a time with up to {build_jobs} builds, "
        f"build folder {args.build_dir}",
        flush=True,
    )
    for order, test in enumerate(tests):
        runner.start(test, order)
    scheduler.run()

    if args.prune_builds:
        prune(args.build_dir / "_build")

    results = sorted(runner.results, key=lambda result: (result["test"], result["seed"] or 0))
    if args.results:
        args.results.write_text(json.dumps(results, indent=2) + "\n", encoding="utf-8")

    # Summary
    passed = [result for result in results if result["status"] == "pass"]
    failed = [result for result in results if result["status"] != "pass" and result["test"] not in known]
    known_failed = [result for result in results if result["status"] != "pass" and result["test"] in known]
    known_passed = sorted({result["test"] for result in passed if result["test"] in known})

    print()
    for result in failed:
        print(f"failed       {result['test']}{seed_text(result)}: {result['status']}: {result['detail']}")
    for result in known_failed:
        print(f"known issue  {result['test']}{seed_text(result)}: {result['status']} ({known[result['test']]})")
    for name in known_passed:
        print(f"known issue  {name} passed on a seed; take it off the known-issues list once it passes on all")
    if known_failed:
        print(f"{len(known_failed)} of the failures are known issues and do not fail the run")
    print(f"test: {len(passed)} passed, {len(failed) + len(known_failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
