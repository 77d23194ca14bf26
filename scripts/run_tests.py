#!/usr/bin/env python3
import argparse
import glob
import heapq
import math
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
SIMULATORS = ("verilator", "sim")
MANIFEST_FIELDS = ("name", "top", "filelist", "seeds", "timeout_s", "c_sources", "plusargs")
OPTIONAL_FIELDS = ("dut", "params", "simulators")

VERILATOR_BUILD = [
    "verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique",
]
# Only the RTL is counted, so the bench files carry no coverage points
VERILATOR_COVERAGE = ["--coverage-line", "--coverage-user", "dv/coverage.vlt"]

# Options of one bench in Verilator alone, by top. The top-level environment
# keeps its tasks as calls (no_inline_task), where Verilator would copy them
# into every call of every test. Such a task reaches into the instances, which
# Verilator calls IMPURE, and its forked branches are emitted as private
# members that the C++ compiler must be allowed to call. Its C++ is compiled
# at -O1, and the code run once at -O0, because the build is the longest path.
VERILATOR_BENCH_OPTIONS = {
    "vtr_top_tb": ["-Wno-IMPURE", "-CFLAGS", "-fno-access-control",
                   "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0"],
}

# The two-instance bench is split into about 150 small C++ files, each compiled on
# its own, so that its compile spreads over every job. Grouping is turned off
# explicitly, because left to itself Verilator joins the files into as many large
# units as it has build jobs, and with 9 groups at -j 3 it did the same.
VERILATOR_SPLIT_BENCHES = {"vtr_top_tb"}
VERILATOR_SPLIT = ["--output-split", "20000", "--output-split-cfuncs", "2000",
                   "--output-groups", "0"]

FAIL_PATTERNS = re.compile(r"\bFAIL|%Error|Assertion failed|\$error")
VERDICT_PASS = "TEST PASSED"
VERDICT_FAIL = "TEST FAILED"

print_lock = threading.Lock()
active_groups = set()
active_lock = threading.Lock()


def say(line):
    with print_lock:
        print(line, flush=True)


# MANIFESTS

class Test:
    def __init__(self, fields, manifest, line_number):
        self.name = fields[0]
        self.top = fields[1]
        self.filelist = fields[2]
        self.seeds = [int(seed) for seed in fields[3].split(",")]
        self.timeout = float(fields[4])
        self.c_sources = [] if fields[5] == "-" else fields[5].split()
        self.plusargs = [] if fields[6] == "-" else fields[6].split()
        self.dut = fields[7] if len(fields) > 7 and fields[7] != "-" else ""
        self.params = [] if len(fields) < 9 or fields[8] == "-" else fields[8].split(",")
        self.simulators = set(SIMULATORS)
        if len(fields) > 9 and fields[9] not in ("-", "all"):
            if fields[9] not in SIMULATORS:
                raise ValueError(f"simulators must be all, {' or '.join(SIMULATORS)}")
            self.simulators = {fields[9]}
        self.manifest = manifest
        self.line_number = line_number

    def build_key(self):
        """Tests with the same key share one compile."""
        return (self.top, self.filelist, tuple(self.c_sources), tuple(self.params))


def build_name(key):
    top, filelist, c_sources, params = key
    name = f"{top}__{os.path.splitext(filelist)[0]}"
    if c_sources:
        name += "__dpi"
    for param in params:
        name += "__" + param
    return re.sub(r"[^A-Za-z0-9_]+", "_", name)


def read_manifests(root, manifest_name="tests.tsv"):
    """Returns the tests and a list of problems, each a check that failed."""
    tests = []
    problems = []
    names = {}
    for manifest in sorted(glob.glob(os.path.join(root, "dv", "**", manifest_name), recursive=True)):
        relative = os.path.relpath(manifest, root)
        with open(manifest) as handle:
            for line_number, line in enumerate(handle, 1):
                text = line.rstrip("\n")
                if not text.strip() or text.lstrip().startswith("#"):
                    continue
                fields = [field.strip() for field in text.split("\t")]
                where = f"{relative}:{line_number}"
                most = len(MANIFEST_FIELDS) + len(OPTIONAL_FIELDS)
                if len(fields) < len(MANIFEST_FIELDS) or len(fields) > most:
                    problems.append(f"{where} has {len(fields)} tab-separated fields, not 7 to {most}")
                    continue
                try:
                    test = Test(fields, relative, line_number)
                except ValueError as error:
                    problems.append(f"{where} unparsed ({error})")
                    continue
                if not re.fullmatch(r"[A-Za-z0-9_]+", test.name):
                    problems.append(f"{where} bad test name {test.name!r}")
                    continue
                if any(not re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*=[^,=]+", param)
                       for param in test.params):
                    problems.append(f"{where} parameters must be NAME=VALUE, comma-separated")
                    continue
                if not test.seeds or min(test.seeds) <= 0 or test.timeout <= 0:
                    problems.append(f"{where} seeds and timeout must be positive")
                    continue
                # Every top-level row starts the whole design from random values
                if relative.startswith(os.path.join("dv", "top") + os.sep) and test.dut != "vtr_top":
                    problems.append(f"{where} top-level row must name vtr_top as its DUT module")
                    continue
                if test.name in names:
                    problems.append(f"{where} repeats test {test.name} of {names[test.name]}")
                    continue
                names[test.name] = where
                tests.append(test)
    return tests, problems


def read_known_failing(root):
    """Reads dv/known_failing.tsv: name, then optionally verilator|sim|all, then the reason."""
    known = {}
    problems = []
    path = os.path.join(root, "dv", "known_failing.tsv")
    if not os.path.exists(path):
        return known, problems
    with open(path) as handle:
        for line_number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.split("\t")]
            if len(fields) < 2 or not fields[0]:
                problems.append(f"dv/known_failing.tsv:{line_number} needs a name and a reason")
                continue
            simulators = set(SIMULATORS)
            reason = fields[1:]
            if fields[1] in SIMULATORS + ("all",):
                if fields[1] != "all":
                    simulators = {fields[1]}
                reason = fields[2:]
            if not " ".join(reason).strip():
                problems.append(f"dv/known_failing.tsv:{line_number} gives no reason")
                continue
            known.setdefault(fields[0], set()).update(simulators)
    return known, problems


# PROCESSES

def run_process(command, log_path, timeout, cwd, append=False, env=None, cpu_limit=None,
                niceness=0):
    """Runs a command in its own process group, stopped after timeout wall-clock seconds
    or cpu_limit CPU seconds.

    Returns the exit code (None on time-out), the wall-clock seconds and the CPU
    seconds of the command and every process it waited for.
    """
    start = time.time()
    prefix = ["nice", "-n", str(niceness)] if niceness else []
    if cpu_limit:
        limit = math.ceil(cpu_limit)
        prefix += ["prlimit", f"--cpu={limit}:{limit + CPU_GRACE}", "--"]
    command = prefix + command
    with open(log_path, "a" if append else "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, cwd=cwd, env=env,
                                       start_new_session=True)
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return 127, time.time() - start, 0.0
        with active_lock:
            active_groups.add(process.pid)

        # The timer kills the whole group, and wait4 gives the group leader's CPU time
        expired = threading.Event()

        def expire():
            expired.set()
            kill_group(process.pid)

        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
            with active_lock:
                active_groups.discard(process.pid)
        process.returncode = os.waitstatus_to_exitcode(status)
        cpu = usage.ru_utime + usage.ru_stime
        code = process.returncode
        if expired.is_set():
            code = None
            log.write(f"\nkilled after {timeout:.0f} s\n")
        elif (cpu_limit and os.WIFSIGNALED(status) and cpu >= cpu_limit - 1
              and os.WTERMSIG(status) in (signal.SIGXCPU, signal.SIGKILL)):
            code = None
            log.write(f"\nstopped after {cpu:.0f} s of CPU\n")
    return code, time.time() - start, cpu


def kill_group(pid):
    try:
        os.killpg(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def stop_everything(signal_number, frame):
    # The handler takes no lock, because the thread it interrupts may hold one
    for pid in list(active_groups):
        kill_group(pid)
    os.write(1, f"FAIL runner stopped by signal {signal_number}\n".encode())
    os._exit(3)


def judge(code, log_path, skip_lines=0):
    """Passes a run only on exit 0, exactly one TEST PASSED, and no failure message."""
    if code is None:
        return False, "time-out"
    passed = 0
    failed = 0
    message = ""
    with open(log_path, errors="replace") as log:
        for index, line in enumerate(log):
            if index < skip_lines:
                continue
            text = line.strip()
            if text == VERDICT_PASS:
                passed += 1
            elif text == VERDICT_FAIL:
                failed += 1
            elif FAIL_PATTERNS.search(text) and not message:
                message = text[:120]
    if failed:
        return False, VERDICT_FAIL
    if message:
        return False, message
    if code != 0:
        return False, f"exit {code}"
    if passed != 1:
        return False, f"{passed} lines {VERDICT_PASS}"
    return True, ""


# VERILATOR

def verilator_build(test, root, build_dir, threads, coverage, niceness=0, options=()):
    os.makedirs(build_dir, exist_ok=True)
    log_path = os.path.join(build_dir, "build.log")
    object_dir = os.path.join(build_dir, "obj")
    command = VERILATOR_BUILD + ["-j", str(threads)]
    if coverage:
        command += VERILATOR_COVERAGE
    command += VERILATOR_BENCH_OPTIONS.get(test.top, []) + list(options)
    if test.top in VERILATOR_SPLIT_BENCHES:
        command += VERILATOR_SPLIT
    command += ["-f", test.filelist, "--top-module", test.top, "--Mdir", object_dir]
    command += ["-G" + param for param in test.params]
    if test.c_sources:
        command += [os.path.join(root, source) for source in test.c_sources]
        command += ["-LDFLAGS", "-lz"]
    code, seconds, cpu = run_process(command, log_path, BUILD_TIMEOUT, root, niceness=niceness)
    binary = os.path.join(object_dir, "V" + test.top)
    if code is None:
        return None, "build time-out", cpu
    if code != 0 or not os.path.exists(binary):
        return None, "build failed", cpu
    return binary, "", cpu


def verilator_run(test, seed, root, log_dir, binary, coverage, niceness=0):
    log_path = os.path.join(log_dir, f"seed{seed}.log")
    command = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+seed={seed}"]
    command += test.plusargs
    if coverage:
        command.append("+verilator+coverage+file+" + os.path.join(log_dir, f"seed{seed}.dat"))
    code, seconds, cpu = run_process(command, log_path, test.timeout * WALL_FACTOR, root,
                                     cpu_limit=test.timeout, niceness=niceness)
    ok, reason = judge(code, log_path, skip_lines=1)
    return ok, reason, log_path, seconds, cpu


# TEAM SIMULATOR

def sim_command(test, root, hook):
    command = [os.path.join(root, hook), "--filelist", test.filelist, "--top", test.top]
    for param in test.params:
        command += ["--param", param]
    for source in test.c_sources:
        command += ["--c", source]
    return command


def sim_build(test, root, build_dir, hook, niceness=0):
    """Compiles a shared build once, so that a fault in it fails each of its tests at once."""
    os.makedirs(build_dir, exist_ok=True)
    log_path = os.path.join(build_dir, "build.log")
    command = sim_command(test, root, hook) + ["--compile-only"]
    code, seconds, cpu = run_process(command, log_path, BUILD_TIMEOUT, root, niceness=niceness)
    if code is None:
        return False, "build time-out", cpu
    if code != 0:
        return False, "build failed", cpu
    return True, "", cpu


def sim_run(test, seed, root, log_dir, hook, niceness=0):
    os.makedirs(log_dir, exist_ok=True)
    log_path = os.path.join(log_dir, f"seed{seed}.log")
    command = sim_command(test, root, hook) + ["--seed", str(seed)]
    if test.dut:
        command += ["--dut", test.dut]
    command += ["--", f"+seed={seed}"] + test.plusargs
    limit = test.timeout + COMPILE_ALLOWANCE
    code, seconds, cpu = run_process(command, log_path, limit * WALL_FACTOR, root,
                                     cpu_limit=limit, niceness=niceness)
    ok, reason = judge(code, log_path, skip_lines=1)
    return ok, reason, log_path, seconds, cpu


# SCHEDULING

class Runner:
    """Builds each shared build once per simulator, then runs its tests.

    Jobs wait in one queue, largest first by their time-outs, so that the long
    top-level runs start as soon as their build is done.
    """

    def __init__(self, args, tests, known):
        self.args = args
        self.tests = tests
        self.known = known
        self.results = []
        self.results_lock = threading.Lock()
        self.groups = {}
        for test in tests:
            self.groups.setdefault(test.build_key(), []).append(test)
        longest = max(test.timeout for test in tests)
        self.first = {test.name for test in tests if test.timeout >= longest}
        # A small bench compiles as one file whatever it gets. The two-instance
        # builds take every job, one at a time, because each needs about 5 GB.
        self.build_threads = max(2, args.jobs // 2)
        self.split_build_lock = threading.Lock()
        self.queue = []
        self.queue_order = 0
        self.queue_busy = 0
        self.queue_lock = threading.Condition()

    @staticmethod
    def weight(tests):
        return sum(test.timeout * len(test.seeds) for test in tests)

    def niceness(self, tests):
        return 0 if any(test.name in self.first for test in tests) else LATER_NICENESS

    def record(self, test, simulator, seed, ok, reason, log_path, seconds, cpu, listed=True):
        expected_fail = listed and simulator in self.known.get(test.name, ())
        if ok:
            status = "XPASS" if expected_fail else "PASS"
        else:
            status = "XFAIL" if expected_fail else "FAIL"
        line = f"{status} {test.name} {simulator} {seed}"
        if reason:
            line += f" ({reason}; {os.path.relpath(log_path, ROOT)})"
        else:
            line += f" ({seconds:.1f} s, {cpu:.1f} s CPU)"
        with self.results_lock:
            self.results.append((test.name, simulator, seed, status, line))
        say(line)

    def note_build(self, simulator, name, reason, seconds, cpu):
        outcome = reason if reason else f"built in {seconds:.0f} s"
        say(f"note: build {name} {simulator}: {outcome} ({cpu:.0f} s CPU)")

    def build_failed(self, tests, simulator, reason, log_path):
        """A broken build fails every test of it, known failing or not."""
        for test in tests:
            for seed in test.seeds:
                self.record(test, simulator, seed, False, reason, log_path, 0.0, 0.0,
                            listed=False)

    def verilator_job(self, key, tests):
        name = build_name(key)
        base = os.path.join(self.args.out, "verilator")
        build_dir = os.path.join(base, "_builds", name)
        if tests[0].top in VERILATOR_SPLIT_BENCHES:
            with self.split_build_lock:
                start = time.time()
                binary, reason, cpu = verilator_build(tests[0], self.args.root, build_dir,
                                                      max(2, self.args.jobs), self.args.coverage,
                                                      self.niceness(tests))
        else:
            start = time.time()
            binary, reason, cpu = verilator_build(tests[0], self.args.root, build_dir,
                                                  self.build_threads, self.args.coverage,
                                                  self.niceness(tests))
        self.note_build("verilator", name, reason, time.time() - start, cpu)
        if binary is None:
            self.build_failed(tests, "verilator", reason, os.path.join(build_dir, "build.log"))
            return []
        jobs = []
        for test in tests:
            log_dir = os.path.join(base, test.name)
            os.makedirs(log_dir, exist_ok=True)
            for seed in test.seeds:
                jobs.append((test.timeout, self.verilator_seed_job, test, seed, log_dir, binary))
        return jobs

    def verilator_seed_job(self, test, seed, log_dir, binary):
        ok, reason, log_path, seconds, cpu = verilator_run(test, seed, self.args.root, log_dir,
                                                           binary, self.args.coverage,
                                                           self.niceness([test]))
        self.record(test, "verilator", seed, ok, reason, log_path, seconds, cpu)
        return []

    def sim_job(self, key, tests):
        name = build_name(key)
        build_dir = os.path.join(self.args.out, "sim", "_builds", name)
        start = time.time()
        ok, reason, cpu = sim_build(tests[0], self.args.root, build_dir, self.args.sim_hook,
                                    self.niceness(tests))
        self.note_build("sim", name, reason, time.time() - start, cpu)
        if not ok:
            self.build_failed(tests, "sim", reason, os.path.join(build_dir, "build.log"))
            return []
        return [(test.timeout, self.sim_seed_job, test, seed)
                for test in tests for seed in test.seeds]

    def sim_seed_job(self, test, seed):
        log_dir = os.path.join(self.args.out, "sim", test.name)
        ok, reason, log_path, seconds, cpu = sim_run(test, seed, self.args.root, log_dir,
                                                     self.args.sim_hook, self.niceness([test]))
        self.record(test, "sim", seed, ok, reason, log_path, seconds, cpu)
        return []

    def push(self, job):
        rank = job[0] if self.args.shortest_first else -job[0]
        with self.queue_lock:
            heapq.heappush(self.queue, (rank, self.queue_order, job[1:]))
            self.queue_order += 1
            self.queue_lock.notify()

    def worker(self):
        while True:
            with self.queue_lock:
                while not self.queue and self.queue_busy:
                    self.queue_lock.wait()
                if not self.queue:
                    self.queue_lock.notify_all()
                    return
                _, _, job = heapq.heappop(self.queue)
                self.queue_busy += 1
            try:
                followers = job[0](*job[1:])
            except Exception as error:  # a runner fault must not hang the other workers
                say(f"FAIL runner {error!r}")
                self.crashed = True
                followers = []
            for follower in followers:
                self.push(follower)
            with self.queue_lock:
                self.queue_busy -= 1
                self.queue_lock.notify_all()

    def run(self):
        self.crashed = False

        # A build ranks by the time-outs of all its runs, so the largest starts first
        for key, tests in self.groups.items():
            compiled = [test for test in tests if "verilator" in test.simulators]
            event = [test for test in tests if "sim" in test.simulators]
            if compiled and self.args.sim in ("all", "verilator"):
                self.push((self.weight(compiled), self.verilator_job, key, compiled))
            if event and self.args.sim in ("all", "sim"):
                self.push((self.weight(event), self.sim_job, key, event))
        workers = [threading.Thread(target=self.worker) for _ in range(self.args.jobs)]
        for thread in workers:
            thread.start()
        for thread in workers:
            thread.join()
        return sorted(self.results)


# MAIN

# The simulator compiles again in each run, so its runs get this much more time.
BUILD_TIMEOUT = 3000
COMPILE_ALLOWANCE = 120

# A run's time-out counts the CPU seconds of its simulator, so that a loaded machine
# cannot fail it. The wall clock stops it at WALL_FACTOR times its time-out, and the
# kernel's hard limit CPU_GRACE seconds after the soft one.
WALL_FACTOR = 3
CPU_GRACE = 10

# Every job off the longest path runs at this niceness, so that the builds and runs
# of the rows with the longest time-out get a core whenever they want one.
LATER_NICENESS = 10


def main():
    global BUILD_TIMEOUT, COMPILE_ALLOWANCE
    parser = argparse.ArgumentParser(description="Runs the tests of every dv/**/tests.tsv.")
    parser.add_argument("--sim", choices=("all",) + SIMULATORS, default="all")
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--sim-hook", default="tools/sim_run.sh")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator builds count lines and branches, and each run writes them")
    parser.add_argument("--shortest-first", action="store_true",
                        help="start the jobs with the shortest time-outs first")
    parser.add_argument("--seed-count", default="",
                        help="UNIT,TOP: seeds 1 to UNIT for every unit row and 1 to TOP for"
                             " every top-level row, in place of the manifests' seeds")
    parser.add_argument("--manifest", default="tests.tsv",
                        help="manifest file name to glob for, tests_long.tsv for the long runs")
    parser.add_argument("--build-timeout", type=float, default=BUILD_TIMEOUT)
    parser.add_argument("--compile-allowance", type=float, default=COMPILE_ALLOWANCE)
    args = parser.parse_args()
    BUILD_TIMEOUT = args.build_timeout
    COMPILE_ALLOWANCE = args.compile_allowance
    args.root = ROOT
    args.out = os.path.abspath(args.out)
    args.jobs = max(1, args.jobs)
    signal.signal(signal.SIGTERM, stop_everything)
    signal.signal(signal.SIGINT, stop_everything)

    tests, problems = read_manifests(ROOT, args.manifest)
    known, known_problems = read_known_failing(ROOT)
    problems += known_problems
    for problem in problems:
        say(f"FAIL manifest {problem}")
    if args.filter:
        try:
            pattern = re.compile(args.filter)
        except re.error as error:
            say(f"FAIL test filter {args.filter!r} unparsed ({error})")
            return 1
        tests = [test for test in tests if pattern.search(test.name)]
    if args.seed_count:
        unit_count, _, top_count = args.seed_count.partition(",")
        for test in tests:
            top_level = test.manifest.startswith(os.path.join("dv", "top") + os.sep)
            test.seeds = list(range(1, int(top_count if top_level else unit_count) + 1))
    for test in tests:
        if not test.dut and args.sim in ("all", "sim"):
            say(f"note: {test.name} names no DUT module, so the simulator starts it in four states")
    single = sorted(test.name for test in tests if test.simulators != set(SIMULATORS))
    if single and args.sim == "all":
        say(f"note: {len(single)} tests run in one simulator only, as their manifests say: "
            + " ".join(single))
    if not tests:
        say("FAIL test no test matched" + (f" {args.filter!r}" if args.filter else ""))
        return 1

    if os.path.isdir(args.out) and not args.filter and args.sim == "all":
        shutil.rmtree(args.out, ignore_errors=True)
    os.makedirs(args.out, exist_ok=True)
    start = time.time()
    runner = Runner(args, tests, known)
    results = runner.run()
    elapsed = time.time() - start

    counts = {status: 0 for status in ("PASS", "FAIL", "XFAIL", "XPASS")}
    for result in results:
        counts[result[3]] += 1
    failed = counts["FAIL"] + len(problems) + (1 if runner.crashed else 0)
    total = (f"{counts['PASS']} passed, {failed} failed, {counts['XFAIL']} known failing,"
             f" {counts['XPASS']} known failing that passed, in {elapsed:.0f} s")
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        for problem in problems:
            handle.write(f"FAIL manifest {problem}\n")
        for result in results:
            handle.write(result[4] + "\n")
        handle.write(total + "\n")
    say("tests: " + total)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
