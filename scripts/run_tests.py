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
(default 300). Every run gets +test_name=NAME +seed=SEED +test_dir=DIR,
where DIR is build/test/NAME/SIMULATOR and holds links to the generated
files. A run passes when the simulator exits 0, its log holds the
line "TEST PASSED NAME" and no line of error, fatal, failed assertion or
"TEST FAILED". The known-issues list has a test name and a reason a line.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

SIMULATORS = ("verilator", "fourstate")
DEFAULT_TIMEOUT = 300
BUILD_TIMEOUT = 1800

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
        if self.generator not in ("single", "chip") or self.check not in (None, "chip"):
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
            for simulator in test.simulators:
                if simulator not in SIMULATORS:
                    sys.exit(f"{path}:{number}: unknown simulator '{simulator}'")
            tests.append(test)
    return tests


def parse_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def run_command(command, log_path, timeout, cwd=None):
    """Run a command in its own process group; return (exit code, timed out)."""
    with open(log_path, "w") as log:
        log.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(
            command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd, start_new_session=True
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


def verilator_build(test, out_dir, build_jobs):
    build_dir = os.path.join(out_dir, "verilator", build_key(test))
    os.makedirs(build_dir, exist_ok=True)
    # Plain -O1 everywhere: fast to compile, and never -march=native
    command = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
        "--x-assign", "unique", "--x-initial", "unique",
        "-CFLAGS", "-O1",
        "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O1",
        "-j", str(build_jobs),
        "--top-module", test.top, "-f", test.filelist,
        "-Mdir", build_dir, "-o", "sim",
    ]
    started = time.time()
    code, timed_out = run_command(command, os.path.join(build_dir, "build.log"), BUILD_TIMEOUT)
    binary = os.path.join(build_dir, "sim")
    ok = code == 0 and not timed_out and os.path.exists(binary)
    say(f"build {'ok' if ok else 'FAILED'}: {test.top} {test.filelist} "
        f"({time.time() - started:.0f} s, {build_dir}/build.log)")
    return binary if ok else None


def fourstate_build(test, out_dir):
    """Elaborate once per top and file list, so that a build error is told apart."""
    template = os.environ.get("SIM4_ELAB_CMD")
    if not template:
        say("SIM4_ELAB_CMD is not set (see tools/tools.mk), so the four-state runs cannot build")
        return False
    build_dir = os.path.join(out_dir, "fourstate", build_key(test))
    os.makedirs(build_dir, exist_ok=True)
    command = shlex.split(template.format(filelist=test.filelist, top=test.top))
    code, timed_out = run_command(command, os.path.join(build_dir, "elab.log"), BUILD_TIMEOUT)
    ok = code == 0 and not timed_out
    say(f"elaboration {'ok' if ok else 'FAILED'}: {test.top} {test.filelist} ({build_dir}/elab.log)")
    return ok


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


def run_one(test, simulator, binary, out_dir):
    test_dir = os.path.join(out_dir, test.name)
    run_dir = simulator_dir(test, simulator, out_dir)
    plusargs = [f"+test_name={test.name}", f"+seed={test.seed}", f"+test_dir={run_dir}"]
    plusargs += test.plusargs
    if simulator == "verilator":
        if binary is None:
            return "BUILD-ERROR", "Verilator build failed", 0.0
        command = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}"] + plusargs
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
        command = shlex.split(
            template.format(filelist=test.filelist, top=test.top, seed=test.seed,
                            random_start=random_start)
        ) + plusargs
    log_path = os.path.join(test_dir, f"{simulator}.log")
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
    return "PASS", "", elapsed


def run_model(test, out_dir):
    """Write the event and expected files of a scenario."""
    test_dir = os.path.join(out_dir, test.name)
    if test.generator == "chip":
        command = [sys.executable, "dv/model/gen_chip.py", "--scenario", test.scenario,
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", default="dv/tests/tests.txt")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", action="append", help="run only this test (repeatable)")
    parser.add_argument("--sim", choices=SIMULATORS, help="run only in this simulator")
    parser.add_argument("--results", help="results table (default OUT/results.tsv)")
    args = parser.parse_args()

    if not os.path.exists(args.tests):
        sys.exit(f"test list {args.tests} is missing, so no test can run")
    tests = parse_tests(args.tests)
    if args.only:
        tests = [test for test in tests if test.name in args.only]
        missing = set(args.only) - {test.name for test in tests}
        if missing:
            sys.exit(f"not in {args.tests}: {' '.join(sorted(missing))}")
    if not tests:
        sys.exit(f"{args.tests} lists no test")
    known = parse_known(args.known)
    for flag in ("CFLAGS", "CXXFLAGS"):
        if "-march=native" in os.environ.get(flag, ""):
            sys.exit(f"{flag} holds -march=native, which is not allowed")

    runs = []
    for test in tests:
        simulators = [args.sim] if args.sim else test.simulators
        runs += [(test, simulator) for simulator in simulators if simulator in test.simulators]
    os.makedirs(args.out, exist_ok=True)
    for test in tests:
        os.makedirs(os.path.join(args.out, test.name), exist_ok=True)
    say(f"test: {len(tests)} tests, {len(runs)} runs, {args.jobs} jobs")

    # Build the Verilator models in the background; four-state runs go on meanwhile
    builds = {}
    for test, simulator in runs:
        if simulator == "verilator":
            builds.setdefault(build_key(test), test)
    build_pool = concurrent.futures.ThreadPoolExecutor(max(1, len(builds)))
    build_jobs = max(1, args.jobs // max(1, min(len(builds), args.jobs)))
    binaries = {key: build_pool.submit(verilator_build, test, args.out, build_jobs)
                for key, test in builds.items()}

    # Elaborate for the four-state simulator
    elaborations = {}
    for test, simulator in runs:
        if simulator == "fourstate":
            elaborations.setdefault(build_key(test), test)
    elaborated = {}
    if elaborations:
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            futures = {key: pool.submit(fourstate_build, test, args.out)
                       for key, test in elaborations.items()}
            elaborated = {key: future.result() for key, future in futures.items()}

    # Generate the model outputs
    model_errors = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {test.name: pool.submit(run_model, test, args.out)
                   for test in tests if test.scenario and any(t is test for t, _ in runs)}
        for name, future in futures.items():
            if future.result():
                model_errors[name] = future.result()

    # Run
    results = []
    done = [0]

    def task(test, simulator):
        if test.name in model_errors:
            status, detail, elapsed = "FAIL", model_errors[test.name], 0.0
        else:
            if simulator == "verilator":
                built = binaries[build_key(test)].result()
            else:
                built = elaborated.get(build_key(test))
            status, detail, elapsed = run_one(test, simulator, built, args.out)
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

    # Four-state runs first, so that they fill the wait for the Verilator build
    ordered = sorted(runs, key=lambda run: run[1] == "verilator")
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(task, test, simulator) for test, simulator in ordered]
        results = [future.result() for future in futures]
    build_pool.shutdown()

    results_path = args.results or os.path.join(args.out, "results.tsv")
    with open(results_path, "w") as handle:
        handle.write("name\tsimulator\tstatus\tseconds\tdetail\n")
        for test, simulator, status, detail, elapsed in results:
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
    say(f"results: {results_path}")
    say(f"test: {passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
