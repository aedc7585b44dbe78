#!/usr/bin/env python3
"""Test runner

Reads the test list, builds each Verilator model once per top and file list,
runs every test in each simulator it names and checks the logs.

The test list has one test a line, and # starts a comment:

    name top filelist seed [+plusarg ...] [key=value ...]

filelist is a Verilator and simulator option file, with paths from the
repository root. seed is a positive integer. The keys are
simulators=verilator,fourstate (the default is both), random_start=MODULE
(the four-state simulator starts MODULE from a random state; Verilator
always does with +verilator+rand+reset+2), scenario=NAME and crossings=K
(the event file comes from dv/model/gen_scenario.py and the expected file
from dv/model/sfj_model.py, both into build/test/NAME) and timeout=SECONDS
(default 900). Every run gets +test_name=NAME +seed=SEED +test_dir=DIR,
where DIR is build/test/NAME/SIMULATOR and holds links to the generated
files. A run passes when the simulator exits 0, its log holds the
line "TEST PASSED NAME" and no line of error, fatal, failed assertion or
"TEST FAILED". A test of kind test on the known-issues list is reported but
does not fail the run.

The runs share --jobs slots with the Verilator builds. A top's Verilator
runs start as soon as its build is done, and the longest runs go first:
by their time limit, which is set at three to four times the unloaded run
time for the long tests, then by the crossings of their event file. With
--coverage-config, the build of each --coverage-build TOP FILELIST (by
default --coverage-top from --coverage-filelist) also counts lines and
branches, and each of its runs writes coverage.dat in its run folder with
coverage.key, a hash of the sources, the build and the test's line, beside
it when the run passes. A build is reused while its own key holds. With
SIM4_CACHE set, the four-state runs of one build share a compile cache
folder, and one of its shortest runs goes first to fill it.

With --compare-unsplit LIST, every scenario test of LIST also gets a
compare in the model alone: gen_scenario.py --compare-unsplit runs the
model on the test's split towers and on the same towers whole in the EM
layer and fails on any jet frame that differs. It writes no event file
and runs no simulator. Its log is build/test/NAME/split.log and its row in the
results has the simulator "split". A compare that crashes, times out,
finds a difference or prints no result fails the run, whatever the
known-issues list says. The compares run in the --jobs slots when no
build, model or simulation is ready. --compare-only runs them alone.
"""

import argparse
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import memory_budget  # noqa: E402

SIMULATORS = ("verilator", "fourstate")
# Event generators: single runs gen_scenario.py and the instance model, the
# others run dv/model/gen_NAME.py, which writes its expected files itself
GENERATORS = ("single", "chip", "merge", "chip4")
DEFAULT_TIMEOUT = 900
# The coverage build of tb_top took 1,711 s in CI beside the other lanes,
# too close to a limit of 1,800 s. A build past this limit still fails.
BUILD_TIMEOUT = 3600

# Expected peak memory of each step in GB, reserved from the shared budget
# (scripts/memory_budget.py) before the step starts. The figures are the
# peaks measured alone on revision 4, rounded up: the coverage build of
# tb_top converts in 6.1 GB, a four-state run of tb_top takes 2.4 GB and one
# of tb_chip or tb_chip4 3.4 GB, an elaboration at most 0.6 GB and the model
# of a full-occupancy scenario 2.0 GB. A top that is not listed takes the
# default.
BUILD_MEMORY = {"tb_top": 7.0}
BUILD_MEMORY_DEFAULT = 2.0
ELABORATION_MEMORY = 1.0
FOURSTATE_MEMORY = {"tb_top": 2.5, "tb_chip": 4.0, "tb_chip4": 4.0}
FOURSTATE_MEMORY_DEFAULT = 1.0
VERILATOR_MEMORY = {"tb_top": 1.0}
VERILATOR_MEMORY_DEFAULT = 0.5
MODEL_MEMORY = 1.0
LARGE_MODEL_MEMORY = 2.5
LARGE_SCENARIOS = ("full_occupancy", "full_occupancy_tall", "clu_full_occupancy", "accuracy", "accuracy_tall",
                   "counters_saturate_long")

# Lines that fail a run whatever the exit code
ERROR_LINE = re.compile(r"(^|\]\s*)\s*%?(Error|ERROR|Fatal|FATAL)\b|Assertion failed|TEST FAILED")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


class Test:
    def __init__(self, name, top, filelist, seed, plusargs, options, line_number):
        self.name = name
        self.top = top
        self.filelist = filelist
        self.seed = seed
        self.plusargs = plusargs
        self.simulators = options.get("simulators", "verilator,fourstate").split(",")
        self.random_start = options.get("random_start")
        self.scenario = options.get("scenario")
        self.crossings = options.get("crossings")
        self.timeout = int(options.get("timeout", DEFAULT_TIMEOUT))
        self.generator = options.get("generator", "single")
        self.check = options.get("check")
        if self.generator not in GENERATORS or self.check not in (None, "chip"):
            sys.exit(f"test '{name}': unknown generator or check")
        self.line_number = line_number


def parse_tests(path):
    tests = []
    names = set()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = shlex.split(line)
            if len(words) < 4:
                sys.exit(f"{path}:{number}: expected 'name top filelist seed ...'")
            name, top, filelist, seed = words[:4]
            if not seed.isdigit() or int(seed) == 0:
                sys.exit(f"{path}:{number}: seed must be a positive integer")
            plusargs = []
            options = {}
            for word in words[4:]:
                if word.startswith("+"):
                    plusargs.append(word)
                elif "=" in word and word.split("=", 1)[0] in (
                    "simulators", "random_start", "scenario", "crossings", "timeout",
                    "generator", "check"
                ):
                    key, value = word.split("=", 1)
                    options[key] = value
                else:
                    sys.exit(f"{path}:{number}: unknown word '{word}'")
            if name in names:
                sys.exit(f"{path}:{number}: test '{name}' is listed twice")
            names.add(name)
            test = Test(name, top, filelist, int(seed), plusargs, options, number)
            test.words = [word for word in words if not word.startswith("timeout=")]
            for simulator in test.simulators:
                if simulator not in SIMULATORS:
                    sys.exit(f"{path}:{number}: unknown simulator '{simulator}'")
            tests.append(test)
    return tests


KNOWN_KINDS = ("test", "target", "gap", "feature")


def parse_known(path):
    """Failing tests of the known-issues list, by name, with their reasons.

    Each entry is a kind, a name and a reason. Only entries of kind test name
    a test; the others record missed targets, gaps and features not built.
    """
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                words = line.split(None, 2)
                if len(words) < 3 or words[0] not in KNOWN_KINDS:
                    sys.exit(f"{path}:{number}: expected a kind ({', '.join(KNOWN_KINDS)}), "
                             f"a name and a reason")
                if words[0] == "test":
                    known[words[1]] = words[2]
    return known


def run_command(command, log_path, timeout, cwd=None, env=None):
    """Run a command in its own process group; return (exit code, timed out)."""
    with open(log_path, "w") as log:
        log.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(
            command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd, start_new_session=True, env=env
        )
        try:
            return process.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, True


def build_key(test):
    flat = re.sub(r"[^A-Za-z0-9_.-]", "_", test.filelist)
    return f"{test.top}__{flat}"


# Sources that a Verilator run depends on, besides its own line of the test list
DIGEST_FOLDERS = ("rtl", "dv", "include")
DIGEST_SKIPPED = ("dv/tests/tests.txt", "dv/tests/known_issues.txt", "dv/coverage/exclusions.txt",
                  "dv/coverage/cover_points.txt", "dv/coverage/merge_exclusions.txt",
                  "dv/coverage/merge_cover_points.txt", "dv/formal", "dv/mutants")
digest_lock = threading.Lock()
digest_cache = {}


def source_digest():
    """Hash of the RTL, testbench, model and coverage configuration files."""
    with digest_lock:
        if "sources" not in digest_cache:
            digest = hashlib.sha256()
            for folder in DIGEST_FOLDERS:
                for root, dirs, files in os.walk(folder):
                    dirs.sort()
                    for name in sorted(files):
                        path = os.path.normpath(os.path.join(root, name))
                        if path.startswith(DIGEST_SKIPPED) or "__pycache__" in path:
                            continue
                        digest.update(path.encode() + b"\0")
                        with open(path, "rb") as handle:
                            digest.update(hashlib.sha256(handle.read()).digest())
            version = subprocess.run(["verilator", "--version"], capture_output=True, text=True)
            digest.update(version.stdout.encode())
            digest_cache["sources"] = digest.hexdigest()
        return digest_cache["sources"]


def coverage_settings(config, builds):
    """Coverage options of a run: the configuration file and the (top, file list) builds it applies to."""
    return {"config": config, "builds": [(top, os.path.normpath(filelist)) for top, filelist in builds]}


def coverage_build(test, coverage):
    """Whether the build of this test counts lines and branches."""
    return bool(coverage.get("config")) and (test.top, os.path.normpath(test.filelist)) in coverage["builds"]


def verilator_flags(test, coverage):
    """Verilator options of a build, without the folder and the job count."""
    flags = [
        "--binary", "--timing", "--assert", "-Wno-fatal",
        "--x-assign", "unique", "--x-initial", "unique",
    ]
    # Compile the run-once code at -O0 and pass no -CFLAGS -O1, which would
    # come last and override it. At -O1 the coverage set-up code alone takes
    # gcc over a quarter of an hour. Never -march=native.
    flags += ["-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0",
              "-MAKEFLAGS", "OPT_GLOBAL=-O1"]
    if coverage_build(test, coverage):
        flags += ["--coverage-line", "--coverage-user", os.path.normpath(coverage["config"])]
    # Compile each generated file on its own. Verilator otherwise joins them
    # into one file a build job, and the joins are uneven, so the jobs that
    # finish early stand idle while the largest one compiles.
    flags += ["--output-groups", "0"]
    return flags + ["--top-module", test.top, "-f", test.filelist]


def build_dir_of(test, out_dir, coverage):
    suffix = "__coverage" if coverage_build(test, coverage) else ""
    return os.path.join(out_dir, "verilator", build_key(test) + suffix)


def key_of(*parts):
    return hashlib.sha256("\0".join(parts).encode()).hexdigest()


def run_key(test, coverage):
    """Key of the coverage data of one run: sources, build, this runner and test line."""
    with open(os.path.abspath(__file__), "rb") as handle:
        runner = hashlib.sha256(handle.read()).hexdigest()
    return key_of(source_digest(), *verilator_flags(test, coverage), runner, "run", *test.words)


def read_text(path):
    try:
        with open(path) as handle:
            return handle.read().strip()
    except OSError:
        return None


def verilator_build(test, out_dir, build_jobs, coverage):
    build_dir = build_dir_of(test, out_dir, coverage)
    binary = os.path.join(build_dir, "sim")
    stamp = os.path.join(build_dir, "build.key")
    flags = verilator_flags(test, coverage)
    key = key_of(source_digest(), *flags)
    if read_text(stamp) == key and os.path.exists(binary):
        say(f"build reused: {test.top} {test.filelist} ({build_dir}, sources unchanged)")
        return binary
    os.makedirs(build_dir, exist_ok=True)
    if os.path.exists(stamp):
        os.remove(stamp)
    command = ["verilator"] + flags + ["-j", str(build_jobs), "-Mdir", build_dir, "-o", "sim"]
    kind = "with coverage counters " if coverage_build(test, coverage) else ""
    say(f"build started: {test.top} {test.filelist} {kind}on {build_jobs} jobs")
    started = time.time()

    # Convert on the allocator that the Makefile found, which it passes down
    # to the C++ compiler too; the generated C++ is the same on either
    env = None
    if os.environ.get("VERILATOR_MALLOC"):
        env = dict(os.environ, LD_PRELOAD=os.environ["VERILATOR_MALLOC"])
    memory = BUILD_MEMORY.get(test.top, BUILD_MEMORY_DEFAULT)
    with memory_budget.reserve(memory, f"Verilator build of {test.top}", say):
        code, timed_out = run_command(command, os.path.join(build_dir, "build.log"), BUILD_TIMEOUT, env=env)
    ok = code == 0 and not timed_out and os.path.exists(binary)
    say(f"build {'ok' if ok else 'FAILED'}: {test.top} {test.filelist} "
        f"({time.time() - started:.0f} s, {build_dir}/build.log)")
    if ok:
        with open(stamp, "w") as handle:
            handle.write(key + "\n")
    return binary if ok else None


def fourstate_build(test, out_dir):
    """Elaborate once per top and file list, so that a build error is told apart.

    Returns False on a failed elaboration, else the compile cache folder that
    the runs of this build share, or True when SIM4_CACHE is not set.
    """
    template = os.environ.get("SIM4_ELAB_CMD")
    if not template:
        say("SIM4_ELAB_CMD is not set (see tools/tools.mk), so the four-state runs cannot build")
        return False
    build_dir = os.path.join(out_dir, "fourstate", build_key(test))
    os.makedirs(build_dir, exist_ok=True)
    command = shlex.split(template.format(filelist=test.filelist, top=test.top))
    with memory_budget.reserve(ELABORATION_MEMORY, f"elaboration of {test.top}", say):
        code, timed_out = run_command(command, os.path.join(build_dir, "elab.log"), BUILD_TIMEOUT)
    ok = code == 0 and not timed_out
    say(f"elaboration {'ok' if ok else 'FAILED'}: {test.top} {test.filelist} ({build_dir}/elab.log)")
    if not ok or not os.environ.get("SIM4_CACHE"):
        return ok

    # Name the cache by the sources and the run command
    # The simulator checks its own entries against the files it reads, and a
    # folder of its own for each state of the sources keeps a stale entry
    # from being used even if that check were to miss a change.
    try:
        sources = source_digest()
    except OSError as error:
        say(f"compile cache off for {test.top} {test.filelist}: sources not hashed ({error})")
        return True
    key = key_of(sources, os.environ.get("SIM4_CMD", ""), os.environ["SIM4_CACHE"])[:16]
    cache_root = os.path.join(build_dir, "cache")
    cache_dir = os.path.abspath(os.path.join(cache_root, key))

    # Drop the caches of other sources, each about a gigabyte
    if os.path.isdir(cache_root):
        for entry in os.listdir(cache_root):
            if entry != key:
                shutil.rmtree(os.path.join(cache_root, entry), ignore_errors=True)
    reused = os.path.isdir(cache_dir) and bool(os.listdir(cache_dir))
    os.makedirs(cache_dir, exist_ok=True)
    say(f"compile cache {'reused' if reused else 'new'}: {test.top} {test.filelist} ({cache_dir})")
    return cache_dir


def check_log(log_path, name):
    passed_line = f"TEST PASSED {name}"
    seen_pass = False
    with open(log_path, errors="replace") as handle:
        for line in handle:
            if line.startswith("# "):
                continue
            if ERROR_LINE.search(line):
                return f"error line: {line.strip()[:120]}"
            if line.strip() == passed_line:
                seen_pass = True
    return None if seen_pass else f"no '{passed_line}' line"


def run_one(test, simulator, binary, out_dir, coverage):
    test_dir = os.path.join(out_dir, test.name)
    run_dir = simulator_dir(test, simulator, out_dir)
    plusargs = [f"+test_name={test.name}", f"+seed={test.seed}", f"+test_dir={run_dir}"]
    plusargs += test.plusargs
    counted = simulator == "verilator" and coverage_build(test, coverage)
    data = os.path.abspath(os.path.join(run_dir, "coverage.dat"))
    stamp = os.path.join(run_dir, "coverage.key")
    if counted:
        for path in (stamp, data):
            if os.path.exists(path):
                os.remove(path)
    if simulator == "verilator":
        if binary is None:
            return "BUILD-ERROR", "Verilator build failed", 0.0
        command = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}"]
        if counted:
            command.append(f"+verilator+coverage+file+{data}")
        command += plusargs
    else:
        if not binary:
            return "BUILD-ERROR", "four-state elaboration failed", 0.0
        template = os.environ.get("SIM4_CMD")
        if not template:
            return "BUILD-ERROR", "SIM4_CMD is not set (see tools/tools.mk)", 0.0
        random_start = ""
        if test.random_start:
            random_start = os.environ.get("SIM4_RANDOM_START", "").format(
                seed=test.seed, module=test.random_start
            )
        cache = ""
        if isinstance(binary, str):
            cache = os.environ.get("SIM4_CACHE", "").format(folder=binary)
        command = shlex.split(
            template.format(filelist=test.filelist, top=test.top, seed=test.seed,
                            random_start=random_start, cache=cache)
        ) + plusargs
    log_path = os.path.join(test_dir, f"{simulator}.log")
    if simulator == "verilator":
        memory = VERILATOR_MEMORY.get(test.top, VERILATOR_MEMORY_DEFAULT)
    else:
        memory = FOURSTATE_MEMORY.get(test.top, FOURSTATE_MEMORY_DEFAULT)

    # Time the run from its start, after any wait for memory
    with memory_budget.reserve(memory, f"{test.name} ({simulator})", say):
        started = time.time()
        code, timed_out = run_command(command, log_path, test.timeout)
        elapsed = time.time() - started
    if timed_out:
        return "TIMEOUT", f"over {test.timeout} s", elapsed
    problem = check_log(log_path, test.name)
    if code != 0:
        return "FAIL", f"exit code {code}" + (f", {problem}" if problem else ""), elapsed
    if problem:
        return "FAIL", problem, elapsed

    # Check the two instances against the global plane
    if test.check == "chip":
        command = [sys.executable, "dv/model/check_chip.py", os.path.join(run_dir, "global.npz"),
                   os.path.join(run_dir, "received_a.txt"), os.path.join(run_dir, "received_b.txt")]
        check_log_path = os.path.join(test_dir, f"{simulator}.check.log")
        code, timed_out = run_command(command, check_log_path, test.timeout)
        if timed_out or code != 0:
            return "FAIL", f"two-instance check failed, see {check_log_path}", elapsed

    # Key the coverage data of a passing run
    if counted:
        if not os.path.exists(data):
            return "FAIL", f"no coverage data {data}", elapsed
        with open(stamp, "w") as handle:
            handle.write(run_key(test, coverage) + "\n")
    return "PASS", "", elapsed


def run_model(test, out_dir):
    """Write the event and expected files of a scenario."""
    memory = LARGE_MODEL_MEMORY if test.scenario in LARGE_SCENARIOS else MODEL_MEMORY
    with memory_budget.reserve(memory, f"model of {test.name}", say):
        return generate(test, out_dir)


def generate(test, out_dir):
    test_dir = os.path.join(out_dir, test.name)
    if test.generator != "single":
        command = [sys.executable, f"dv/model/gen_{test.generator}.py", "--scenario", test.scenario,
                   "--seed", str(test.seed), "--out-dir", test_dir, "--model"]
        if test.crossings:
            command += ["--crossings", test.crossings]
        code, timed_out = run_command(command, os.path.join(test_dir, "scenario.log"), test.timeout)
        if timed_out or code != 0:
            return f"scenario failed, see {test_dir}/scenario.log"
        return None
    events = os.path.join(test_dir, "events.txt")
    command = [sys.executable, "dv/model/gen_scenario.py", "--scenario", test.scenario,
               "--seed", str(test.seed), "--out", events]
    if test.crossings:
        command += ["--crossings", test.crossings]
    code, timed_out = run_command(command, os.path.join(test_dir, "scenario.log"), test.timeout)
    if timed_out or code != 0:
        return f"scenario failed, see {test_dir}/scenario.log"
    command = [sys.executable, "dv/model/sfj_model.py", events,
               os.path.join(test_dir, "expected.txt")]
    code, timed_out = run_command(command, os.path.join(test_dir, "model.log"), test.timeout)
    if timed_out or code != 0:
        return f"model failed, see {test_dir}/model.log"
    return None


SPLIT_EQUAL = re.compile(r"^gen_scenario: (\d+) of (\d+) jet frames equal on split and unsplit towers$")
SPLIT_SAME = re.compile(r"^gen_scenario: the split and unsplit files are the same in all \d+ slots")
SPLIT_LAYERED = re.compile(r"^gen_scenario: \S+ sets both layers itself, so it has no unsplit form$")
SPLIT_NO_FRAME = re.compile(r"^gen_scenario: neither file issues a crossing, so there is no jet frame to compare$")


def compare_unsplit(test, out_dir):
    """Compare the jet frames of a scenario's split and unsplit towers in the model.

    Returns (status, detail, seconds). LAYERED marks a scenario that sets
    both layers itself and so has no unsplit form, and NO-FRAME one that
    issues no crossing, so that there is no jet frame to compare.
    """
    log_path = os.path.join(out_dir, test.name, "split.log")
    command = [sys.executable, "dv/model/gen_scenario.py", "--scenario", test.scenario,
               "--seed", str(test.seed), "--compare-unsplit"]
    if test.crossings:
        command += ["--crossings", test.crossings]
    # Hold the compare to one core, the slot it takes. NumPy's OpenBLAS
    # otherwise starts a thread a core, which took about a quarter more
    # processor time for the same wall time.
    env = dict(os.environ, OPENBLAS_NUM_THREADS="1", OMP_NUM_THREADS="1")
    memory = LARGE_MODEL_MEMORY if test.scenario in LARGE_SCENARIOS else MODEL_MEMORY
    with memory_budget.reserve(memory, f"split compare of {test.name}", say):
        started = time.time()
        code, timed_out = run_command(command, log_path, test.timeout, env=env)
        elapsed = time.time() - started
    if timed_out:
        return "TIMEOUT", f"over {test.timeout} s, see {log_path}", elapsed

    # Read the verdict of the generator
    with open(log_path, errors="replace") as handle:
        lines = [line.strip() for line in handle if not line.startswith("# ")]
    errors = [line.replace("gen_scenario: ERROR: ", "", 1) for line in lines if "ERROR" in line]
    if code != 0 or errors:
        shown = errors[0] if errors else (lines[-1] if lines else "no output")
        return "FAIL", f"exit code {code}, {shown} (see {log_path})", elapsed
    for line in lines:
        match = SPLIT_EQUAL.match(line)
        if match and match.group(1) == match.group(2) and int(match.group(1)) > 0:
            return "PASS", f"{match.group(1)} of {match.group(2)} jet frames equal", elapsed
        if SPLIT_SAME.match(line):
            return "PASS", "the split file is the unsplit one, as no tower holds ET or a flag", elapsed
        if SPLIT_LAYERED.match(line):
            return "LAYERED", "the scenario sets both layers itself, so it has no unsplit form", elapsed
        if SPLIT_NO_FRAME.match(line):
            return "NO-FRAME", "neither file issues a crossing, so there is no jet frame to compare", elapsed
    return "FAIL", f"no compare result in {log_path}", elapsed


def simulator_dir(test, simulator, out_dir):
    """A folder of the run's own, with links to the generated files."""
    test_dir = os.path.join(out_dir, test.name)
    run_dir = os.path.join(test_dir, simulator)
    os.makedirs(run_dir, exist_ok=True)
    for entry in os.listdir(test_dir):
        source = os.path.join(test_dir, entry)
        link = os.path.join(run_dir, entry)
        if os.path.isfile(source) and not entry.endswith(".log") and not os.path.lexists(link):
            os.symlink(os.path.join("..", entry), link)
    return run_dir


class Work:
    """One step for the scheduler: a build, an elaboration, a model or a run."""

    def __init__(self, action, slots, rank, needs=()):
        self.action = action
        self.slots = slots
        self.rank = rank
        self.needs = list(needs)
        self.finished = False
        self.result = None


def schedule(works, jobs):
    """Run every step once its needs are done, highest rank first, within jobs slots."""
    condition = threading.Condition()
    free = [jobs]
    pending = list(works)
    running = [0]

    def body(work, slots):
        try:
            work.result = work.action()
        except Exception as error:  # a crash fails the step, never the whole wait
            work.result = error
            say(f"runner error: {error!r}")
        with condition:
            free[0] += slots
            running[0] -= 1
            work.finished = True
            condition.notify_all()

    with condition:
        while pending or running[0]:
            ready = [work for work in pending if all(need.finished for need in work.needs)]
            ready.sort(key=lambda work: work.rank(), reverse=True)
            for work in ready:
                slots = min(work.slots, jobs)
                if slots <= free[0]:
                    free[0] -= slots
                    running[0] += 1
                    pending.remove(work)
                    threading.Thread(target=body, args=(work, slots), daemon=True).start()
            condition.wait()


crossings_cache = {}


def crossings_of(test, out_dir):
    """Crossings of a test's event file, one SLOT line each."""
    if test.name not in crossings_cache:
        events = os.path.join(out_dir, test.name, "events.txt")
        try:
            with open(events) as handle:
                crossings_cache[test.name] = sum(1 for line in handle if line.startswith("SLOT"))
        except OSError:
            crossings_cache[test.name] = 0
    return crossings_cache[test.name]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", default="dv/tests/tests.txt")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", action="append", help="run only this test (repeatable)")
    parser.add_argument("--sim", choices=SIMULATORS, help="run only in this simulator")
    parser.add_argument("--results", help="results table (default OUT/results.tsv)")
    parser.add_argument("--coverage-config", help="Verilator configuration file of the coverage build")
    parser.add_argument("--coverage-top", default="tb_top")
    parser.add_argument("--coverage-filelist", default="dv/tb/tb_sim.f")
    parser.add_argument("--coverage-build", nargs=2, action="append", metavar=("TOP", "FILELIST"),
                        help="a build that counts lines and branches (repeatable, "
                             "default --coverage-top from --coverage-filelist)")
    parser.add_argument("--compare-unsplit", action="append", default=[], metavar="LIST",
                        help="compare split and unsplit towers in the model for the scenarios of LIST (repeatable)")
    parser.add_argument("--compare-only", action="store_true",
                        help="run the compares of --compare-unsplit and no simulation")
    args = parser.parse_args()
    builds = args.coverage_build or [(args.coverage_top, args.coverage_filelist)]
    coverage = coverage_settings(args.coverage_config, builds)
    if args.coverage_config and not os.path.exists(args.coverage_config):
        sys.exit(f"coverage configuration {args.coverage_config} is missing")

    tests = []
    if not args.compare_only:
        if not os.path.exists(args.tests):
            sys.exit(f"test list {args.tests} is missing, so no test can run")
        tests = parse_tests(args.tests)
        if not tests:
            sys.exit(f"{args.tests} lists no test")
    if args.compare_only and not args.compare_unsplit:
        sys.exit("--compare-only needs a --compare-unsplit list")

    # Scenario tests whose split towers are compared in the model
    compares = []
    for path in args.compare_unsplit:
        if not os.path.exists(path):
            sys.exit(f"test list {path} is missing, so its scenarios cannot be compared")
        listed = [test for test in parse_tests(path) if test.generator == "single" and test.scenario]
        if not listed:
            sys.exit(f"{path} lists no scenario test to compare")
        compares += [test for test in listed if test.name not in {t.name for t in compares}]

    if args.only:
        tests = [test for test in tests if test.name in args.only]
        compares = [test for test in compares if test.name in args.only]
        missing = set(args.only) - {test.name for test in tests + compares}
        if missing:
            sys.exit(f"not in the test lists: {' '.join(sorted(missing))}")
    if not tests and not compares:
        sys.exit("no test and no compare selected")
    known = parse_known(args.known)
    for flag in ("CFLAGS", "CXXFLAGS"):
        if "-march=native" in os.environ.get(flag, ""):
            sys.exit(f"{flag} holds -march=native, which is not allowed")

    runs = []
    for test in tests:
        simulators = [args.sim] if args.sim else test.simulators
        runs += [(test, simulator) for simulator in simulators if simulator in test.simulators]
    os.makedirs(args.out, exist_ok=True)
    for test in tests + compares:
        os.makedirs(os.path.join(args.out, test.name), exist_ok=True)
    say(f"test: {len(tests)} tests, {len(runs)} runs, {len(compares)} split compares, {args.jobs} jobs")
    works = []

    # Build each Verilator model. The one of the most runs is on the critical
    # path, so it gets the jobs that the others and a quarter kept for the
    # four-state runs leave, and never fewer than three quarters of them. With
    # the merger's build as a fourth one, the rest left it 3 jobs of 8, and
    # the coverage build of tb_top took 1,760 s in CI instead of 844 s. Each
    # generated file now compiles on its own, so the build keeps more jobs busy.
    builds = {}
    for test, simulator in runs:
        if simulator == "verilator":
            builds.setdefault(build_key(test), []).append(test)
    largest = max(builds, key=lambda key: len(builds[key])) if builds else None
    others = max(1, args.jobs // 8) * (len(builds) - 1)
    build_works = {}
    for key, users in builds.items():
        if key == largest:
            jobs = max(1, args.jobs - others - args.jobs // 4, args.jobs * 3 // 4)
        else:
            jobs = max(1, args.jobs // 8)
        build_works[key] = Work(
            lambda test=users[0], jobs=jobs: verilator_build(test, args.out, jobs, coverage),
            jobs, lambda size=len(users): (3, size))
    works += build_works.values()

    # Elaborate for the four-state simulator
    elaboration_works = {}
    for test, simulator in runs:
        if simulator == "fourstate" and build_key(test) not in elaboration_works:
            elaboration_works[build_key(test)] = Work(
                lambda test=test: fourstate_build(test, args.out), 1, lambda: (2, 10 ** 9))
    works += elaboration_works.values()

    # Generate the model outputs, the longest tests first
    model_works = {}
    for test in tests:
        if test.scenario and any(t is test for t, _ in runs):
            model_works[test.name] = Work(
                lambda test=test: run_model(test, args.out), 1,
                lambda test=test: (2, test.timeout))
    works += model_works.values()

    # Run
    results = []
    done = [0]

    def task(test, simulator):
        model = model_works.get(test.name)
        if model and model.result:
            status, detail, elapsed = "FAIL", str(model.result), 0.0
        else:
            if simulator == "verilator":
                built = build_works[build_key(test)].result
            else:
                built = elaboration_works[build_key(test)].result
            if isinstance(built, Exception):
                built = None
            status, detail, elapsed = run_one(test, simulator, built, args.out, coverage)
        if status != "PASS" and test.name in known:
            shown = "KNOWN-FAIL"
        elif status == "PASS" and test.name in known:
            shown = "PASS (known issue passes)"
        else:
            shown = status
        with print_lock:
            done[0] += 1
            count = done[0]
        say(f"[{count}/{len(runs)}] {shown:<10} {test.name} ({simulator}, {elapsed:.1f} s)"
            + (f": {detail}" if detail else ""))
        return test, simulator, status, detail, elapsed

    # Pick the first four-state run of each build to fill its compile cache
    # One of the shortest runs goes first, so that the long runs, which would
    # otherwise start together with an empty cache, reuse its compile.
    primers = {}
    if os.environ.get("SIM4_CACHE"):
        for test, simulator in runs:
            if simulator == "fourstate":
                key = build_key(test)
                if key not in primers or test.timeout < primers[key].timeout:
                    primers[key] = test

    run_works = []
    primer_works = {}
    for test, simulator in runs:
        needs = [build_works[build_key(test)] if simulator == "verilator"
                 else elaboration_works[build_key(test)]]
        if test.name in model_works:
            needs.append(model_works[test.name])
        work = Work(
            lambda test=test, simulator=simulator: task(test, simulator), 1,
            lambda test=test: (1, test.timeout, crossings_of(test, args.out)), needs)
        if simulator == "fourstate" and primers.get(build_key(test)) is test:
            primer_works[build_key(test)] = work
        run_works.append(work)
    for work, (test, simulator) in zip(run_works, runs):
        primer = primer_works.get(build_key(test)) if simulator == "fourstate" else None
        if primer is not None and primer is not work:
            work.needs.append(primer)
    works += run_works

    # Compare split and unsplit towers when nothing else is ready
    compare_done = [0]

    def compare_task(test):
        status, detail, elapsed = compare_unsplit(test, args.out)
        with print_lock:
            compare_done[0] += 1
            count = compare_done[0]
        say(f"[{count}/{len(compares)}] {status:<10} {test.name} (split compare, {elapsed:.1f} s): {detail}")
        return test, "split", status, detail, elapsed

    compare_works = [Work(lambda test=test: compare_task(test), 1, lambda test=test: (0, test.timeout))
                     for test in compares]
    works += compare_works
    schedule(works, args.jobs)
    for work, (test, simulator) in zip(run_works, runs):
        if isinstance(work.result, Exception):
            work.result = (test, simulator, "FAIL", f"runner error: {work.result!r}", 0.0)
    results = [work.result for work in run_works]
    for work, test in zip(compare_works, compares):
        if isinstance(work.result, Exception):
            work.result = (test, "split", "FAIL", f"runner error: {work.result!r}", 0.0)
    compare_results = [work.result for work in compare_works]

    results_path = args.results or os.path.join(args.out, "results.tsv")
    with open(results_path, "w") as handle:
        handle.write("name\tsimulator\tstatus\tseconds\tdetail\n")
        for test, simulator, status, detail, elapsed in results + compare_results:
            handle.write(f"{test.name}\t{simulator}\t{status}\t{elapsed:.1f}\t{detail}\n")

    passed = sum(1 for _, _, status, _, _ in results if status == "PASS")
    failed = [(test, simulator) for test, simulator, status, _, _ in results
              if status != "PASS" and test.name not in known]
    known_failing = [(test, simulator) for test, simulator, status, _, _ in results
                     if status != "PASS" and test.name in known]
    known_passing = sorted({test.name for test, _, status, _, _ in results
                            if status == "PASS" and test.name in known})
    for test, simulator in failed:
        say(f"failed: {test.name} ({simulator}), log {args.out}/{test.name}/{simulator}.log")
    for test, simulator in known_failing:
        say(f"known issue: {test.name} ({simulator}): {known[test.name]}")
    for name in known_passing:
        say(f"known issue now passes: {name}; take it off the known-issues list")

    # Report the split compares
    compare_failed = [(test, detail) for test, _, status, detail, _ in compare_results
                      if status not in ("PASS", "LAYERED", "NO-FRAME")]
    for test, detail in compare_failed:
        say(f"failed: split compare of {test.name}: {detail}")
    if compares:
        layered = sum(1 for _, _, status, _, _ in compare_results if status == "LAYERED")
        frameless = sum(1 for _, _, status, _, _ in compare_results if status == "NO-FRAME")
        say(f"split compare: {len(compares) - layered - frameless - len(compare_failed)} passed, "
            f"{len(compare_failed)} failed, {layered} not compared as their scenarios set both layers, "
            f"{frameless} not compared as they issue no crossing")
    say(f"results: {results_path}")
    say(f"test: {passed} passed, {len(failed)} failed")
    return 1 if failed or compare_failed else 0


if __name__ == "__main__":
    sys.exit(main())
