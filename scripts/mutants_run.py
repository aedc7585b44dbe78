#!/usr/bin/env python3
"""Mutant runner

Applies each mutant of an enabled unit to a copy of the RTL under
build/mutants/<id>/ and runs the test named in its row there. A mutant is
killed when the test fails; a build error or a wall-clock time-out is no
kill. Rows marked waived or equivalent are not run.
"""

import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

NOT_RUN = ("waived", "equivalent")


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
    # A line that moved is found by its text, if that occurs once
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


def test_simulators(tests_path, name):
    with open(tests_path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words and words[0] == name:
                for word in words:
                    if word.startswith("simulators="):
                        return word.split("=", 1)[1].split(",")
                return ["verilator", "fourstate"]
    return None


def known_issues(path):
    return set(run_tests.parse_known(path))


def run(row, root, out, tests_path, preferred, known):
    simulators = test_simulators(tests_path, row["test"])
    if simulators is None:
        return row, "NO-TEST", f"test '{row['test']}' is not in {tests_path}"
    # A test that fails on the design as it is kills nothing
    if row["test"] in known:
        return row, "KNOWN-FAIL", f"test '{row['test']}' is on the known-issues list"
    simulator = preferred if preferred in simulators else simulators[0]
    work = prepare(row, root, out)
    if work is None:
        return row, "LINE-GONE", f"{row['file']}:{row['line']} no longer holds the old text"
    command = [sys.executable, os.path.join(os.path.dirname(os.path.abspath(__file__)), "run_tests.py"),
               "--tests", tests_path, "--known", os.devnull, "--only", row["test"],
               "--sim", simulator, "--out", "build/test", "--jobs", "1"]
    with open(os.path.join(work, "run.log"), "w") as log:
        subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT)
    results = os.path.join(work, "build", "test", "results.tsv")
    if not os.path.exists(results):
        return row, "ERROR", f"no results, see {work}/run.log"
    status = read_table(results)[0]["status"]
    verdict = {"PASS": "SURVIVED", "FAIL": "KILLED", "BUILD-ERROR": "NOT-BUILT",
               "TIMEOUT": "TIMEOUT"}.get(status, "ERROR")
    return row, verdict, f"{simulator}, log {work}/build/test/{row['test']}/{simulator}.log"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="dv/mutants/units_enabled.txt")
    parser.add_argument("--tests", default="dv/tests/tests.txt")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--sim", default="fourstate")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    args = parser.parse_args()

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

    root = os.path.abspath(".")
    os.makedirs(args.out, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        known = known_issues(args.known)
        futures = [pool.submit(run, row, root, args.out, args.tests, args.sim, known)
                   for row in chosen]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, detail = future.result()
            results.append((row, verdict, detail))
            print(f"[{len(results)}/{len(chosen)}] {verdict:<9} {row['id']} {row['unit']} "
                  f"{row['file']}:{row['line']} ({row['test']}): {detail}", flush=True)

    results.sort(key=lambda item: item[0]["id"])
    with open(os.path.join(args.out, "results.tsv"), "w") as handle:
        handle.write("id\tunit\ttest\tverdict\tdetail\n")
        for row, verdict, detail in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\t{detail}\n")
    for row in skipped:
        print(f"mutants: {row['id']} not run: {row['status']}")
    killed = sum(1 for _, verdict, _ in results if verdict == "KILLED")
    others = len(results) - killed
    print(f"mutants: {killed} killed, {others} not killed")
    return 1 if others else 0


if __name__ == "__main__":
    sys.exit(main())
