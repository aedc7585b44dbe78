#!/usr/bin/env python3
"""Mutant runner

Applies each mutant of an enabled unit to a copy of the RTL under
build/mutants/<id>/ and runs the test named in its row there, stopping at
the first error that the testbench counts. The event and expected files of
each test are generated once, under build/mutants/tests/, and copied into
every mutant that runs it. A mutant is killed when the test fails; a build
error or a wall-clock time-out is no kill. Rows marked waived or equivalent
are not run.
"""

import argparse
import csv
import os
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

NOT_RUN = ("waived", "equivalent")
VERDICTS = {"PASS": "SURVIVED", "FAIL": "KILLED", "BUILD-ERROR": "NOT-BUILT", "TIMEOUT": "TIMEOUT"}


def read_table(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))


def prepare(row, root, out):
    """Mirror the repository under out/<id> with the mutated RTL copied in."""
    work = os.path.abspath(os.path.join(out, row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for entry in os.listdir(root):
        if entry in ("build", ".git", "rtl"):
            continue
        os.symlink(os.path.join(root, entry), os.path.join(work, entry))
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "rtl"))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")

    # Find a line that moved by its text, if that occurs once
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        places = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        if len(places) != 1:
            return None
        number = places[0]
    lines[number - 1] = row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return work


def generate(test, shared):
    """Write the event and expected files of one test, which no RTL file changes."""
    os.makedirs(os.path.join(shared, test.name), exist_ok=True)
    if not test.scenario:
        return None
    started = time.time()
    problem = run_tests.run_model(test, shared)
    run_tests.say(f"mutants: files of {test.name} {'FAILED' if problem else 'written'} "
                  f"({time.time() - started:.1f} s){': ' + problem if problem else ''}")
    return problem


def testbench_started(log_path, name):
    """Whether the testbench printed its first line, "tb: test NAME, seed ..."."""
    with open(log_path, errors="replace") as handle:
        return any(line.startswith(f"tb: test {name}, ") for line in handle)


def run_in_copy(test_name, tests_path, shared, simulator):
    """Run one test in the current folder, a mutant copy, on the shared files.

    The steps are those of run_tests.py for one test and one simulator, less
    the generation of the files and, where the testbench is seen to start,
    the separate elaboration.
    """
    tests = [test for test in run_tests.parse_tests(tests_path) if test.name == test_name]
    if len(tests) != 1:
        sys.exit(f"mutants: test '{test_name}' is not in {tests_path}")
    test = tests[0]
    out = os.path.join("build", "test")
    test_dir = os.path.join(out, test.name)
    os.makedirs(test_dir, exist_ok=True)

    # Copy the files, so that no run can write into the shared ones
    source = os.path.join(shared, test.name)
    for entry in sorted(os.listdir(source)):
        path = os.path.join(source, entry)
        if os.path.isfile(path) and not entry.endswith(".log"):
            shutil.copyfile(path, os.path.join(test_dir, entry))

    # Stop at the first error that the testbench counts. The testbench stops
    # only after an error and then fails the run, so no verdict can change.
    test.plusargs = [word for word in test.plusargs if not word.startswith("+max_errors=")]
    test.plusargs.append("+max_errors=1")

    if simulator == "verilator":
        built = run_tests.verilator_build(test, out, 1, {})
        status, detail, elapsed = run_tests.run_one(test, simulator, built, out, {})
    else:
        # Elaborate only when the failed run shows no testbench start line,
        # because a testbench that printed it runs on a design that built
        status, detail, elapsed = run_tests.run_one(test, simulator, True, out, {})
        log_path = os.path.join(test_dir, f"{simulator}.log")
        if status == "FAIL" and not testbench_started(log_path, test.name):
            if not run_tests.fourstate_build(test, out):
                status, detail = "BUILD-ERROR", "four-state elaboration failed"
    run_tests.say(f"[1/1] {status:<10} {test.name} ({simulator}, {elapsed:.1f} s)"
                  + (f": {detail}" if detail else ""))
    with open(os.path.join(out, "results.tsv"), "w") as handle:
        handle.write("name\tsimulator\tstatus\tseconds\tdetail\n")
        handle.write(f"{test.name}\t{simulator}\t{status}\t{elapsed:.1f}\t{detail}\n")
    return 0


def run(row, test, simulator, root, out, tests_path, shared):
    started = time.time()
    work = prepare(row, root, out)
    if work is None:
        return "LINE-GONE", f"{row['file']}:{row['line']} no longer holds the old text", 0.0
    command = [sys.executable, os.path.abspath(__file__), "--in-copy", test.name,
               "--tests", os.path.abspath(tests_path), "--shared", os.path.abspath(shared),
               "--sim", simulator]
    with open(os.path.join(work, "run.log"), "w") as log:
        subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT)
    elapsed = time.time() - started
    results = os.path.join(work, "build", "test", "results.tsv")
    if not os.path.exists(results):
        return "ERROR", f"no results, see {work}/run.log", elapsed
    status = read_table(results)[0]["status"]
    detail = f"{simulator}, log {work}/build/test/{test.name}/{simulator}.log"
    return VERDICTS.get(status, "ERROR"), detail, elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="dv/mutants/units_enabled.txt")
    parser.add_argument("--tests", default="dv/tests/tests.txt")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--sim", default="fourstate")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--in-copy", metavar="TEST", help=argparse.SUPPRESS)
    parser.add_argument("--shared", help=argparse.SUPPRESS)
    args = parser.parse_args()
    if args.in_copy:
        return run_in_copy(args.in_copy, args.tests, args.shared, args.sim)

    for path in (args.table, args.units):
        if not os.path.exists(path):
            sys.exit(f"mutants: {path} is missing")
    with open(args.units) as handle:
        units = {line.split("#", 1)[0].strip() for line in handle} - {""}
    rows = read_table(args.table)
    chosen = [row for row in rows if row["unit"] in units and row["status"].split(":")[0] not in NOT_RUN]
    skipped = [row for row in rows if row["status"].split(":")[0] in NOT_RUN and row["unit"] in units]
    print(f"mutants: {len(rows)} in the table, {len(chosen)} to run for units "
          f"{' '.join(sorted(units)) or '(none enabled)'}", flush=True)
    if chosen and not os.path.exists(args.tests):
        sys.exit(f"mutants: {args.tests} is missing")
    tests = {test.name: test for test in run_tests.parse_tests(args.tests)} if chosen else {}
    known = set(run_tests.parse_known(args.known))

    root = os.path.abspath(".")
    shared = os.path.join(args.out, "tests")
    os.makedirs(args.out, exist_ok=True)
    shutil.rmtree(shared, ignore_errors=True)
    results = {}
    lock = threading.Lock()

    def report(row, verdict, detail, elapsed):
        with lock:
            results[row["id"]] = (row, verdict, detail, elapsed)
            count = len(results)
        run_tests.say(f"[{count}/{len(chosen)}] {verdict:<9} {row['id']} {row['unit']} "
                      f"{row['file']}:{row['line']} ({row['test']}, {elapsed:.1f} s): {detail}")

    # Settle the rows that cannot run
    runnable = []
    for row in chosen:
        test = tests.get(row["test"])
        if test is None:
            report(row, "NO-TEST", f"test '{row['test']}' is not in {args.tests}", 0.0)
        elif row["test"] in known:
            # A test that fails on the design as it is kills nothing
            report(row, "KNOWN-FAIL", f"test '{row['test']}' is on the known-issues list", 0.0)
        else:
            simulator = args.sim if args.sim in test.simulators else test.simulators[0]
            runnable.append((row, test, simulator))

    # Generate each test's files once, before the mutants that need them
    works = []
    file_works = {}
    for row, test, simulator in runnable:
        if test.name not in file_works:
            file_works[test.name] = run_tests.Work(
                lambda test=test: generate(test, shared), 1, lambda: (2,))
    works += file_works.values()

    # Run the mutants, those of the longest tests first
    def mutant(row, test, simulator):
        problem = file_works[test.name].result
        if problem:
            verdict, detail, elapsed = "ERROR", f"files of {test.name}: {problem}", 0.0
        else:
            verdict, detail, elapsed = run(row, test, simulator, root, args.out, args.tests, shared)
        report(row, verdict, detail, elapsed)

    for row, test, simulator in runnable:
        works.append(run_tests.Work(
            lambda row=row, test=test, simulator=simulator: mutant(row, test, simulator), 1,
            lambda test=test: (1, run_tests.crossings_of(test, shared)),
            [file_works[test.name]]))
    run_tests.schedule(works, max(1, args.jobs))
    for row in chosen:
        if row["id"] not in results:
            report(row, "ERROR", "the runner did not finish this mutant", 0.0)

    with open(os.path.join(args.out, "results.tsv"), "w") as handle:
        handle.write("id\tunit\ttest\tverdict\tseconds\tdetail\n")
        for name in sorted(results):
            row, verdict, detail, elapsed = results[name]
            handle.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\t{elapsed:.1f}\t{detail}\n")
    for row in skipped:
        print(f"mutants: {row['id']} not run: {row['status']}")
    killed = sum(1 for _, verdict, _, _ in results.values() if verdict == "KILLED")
    others = len(results) - killed
    print(f"mutants: {killed} killed, {others} not killed")
    return 1 if others else 0


if __name__ == "__main__":
    sys.exit(main())
