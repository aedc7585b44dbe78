#!/usr/bin/env python3
"""Deliberate test bugs for the concurrent twins of the proofs"""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
FAIL_LINE = re.compile(r"ERROR: \S+: assertion (\S+) failed")


def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        rows.append(line.split("\t"))
    return rows


def flatten(filelist, source, copy, lines):
    """Expand nested file lists, naming the copy in place of the source."""
    for line in (REPO / filelist).read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] == "-f":
            flatten(words[1], source, copy, lines)
        elif line.strip() == source:
            lines.append(str(copy))
        else:
            lines.append(line)
    return lines


def test_line(tests, name):
    for line in (REPO / tests).read_text().splitlines():
        words = line.split()
        if words and words[0] == name:
            return words
    return None


def run_bug(row, out, tests):
    name, twin, test, source, old, new = row
    print(f"twin bugs: {name} started on {test}", flush=True)
    bug_dir = out / name
    bug_dir.mkdir(parents=True, exist_ok=True)

    # Apply the bug to a copy of the unit
    text = (REPO / source).read_text()
    if text.count(old) != 1:
        return name, False, 0.0, f"old text found {text.count(old)} times in {source}"
    copy = bug_dir / Path(source).name
    copy.write_text(text.replace(old, new))

    # Point the test at a file list that names the copy
    words = test_line(tests, test)
    if words is None:
        return name, False, 0.0, f"test {test} not in {tests}"
    files = bug_dir / "files.f"
    files.write_text("\n".join(flatten(words[2], source, copy.relative_to(REPO), [])) + "\n")
    words[2] = str(files.relative_to(REPO))
    table = bug_dir / "tests.txt"
    table.write_text(" ".join(words) + "\n")

    # Run the test in the four-state simulator
    start = time.monotonic()
    command = [sys.executable, "scripts/run_tests.py", "--tests", str(table), "--only", test,
               "--sim", "fourstate", "--out", str(bug_dir / "run"), "--jobs", "1"]
    with (bug_dir / "run.log").open("w") as log:
        subprocess.run(command, cwd=REPO, stdout=log, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start

    # Find the twin among the failed assertions
    sim_log = bug_dir / "run" / test / "fourstate.log"
    if not sim_log.exists():
        return name, False, seconds, f"no simulator log {sim_log}"
    fired = []
    for line in sim_log.read_text(errors="replace").splitlines():
        match = FAIL_LINE.search(line)
        if match:
            label = re.sub(r"\[\d+\]", "", match.group(1)).split(".")[-1]
            if label not in fired:
                fired.append(label)
    caught = twin in fired
    detail = f"{test}, fired: {' '.join(fired) or 'none'}"
    return name, caught, seconds, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bugs", default="dv/formal/twin_bugs.tsv")
    parser.add_argument("--tests", default="dv/tests/tests.txt")
    parser.add_argument("--out", default="build/twin_bugs")
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()

    if not os.environ.get("SIM4_CMD"):
        print("twin bugs: SIM4_CMD is not set")
        print("twin bugs: 0 caught, 1 failed")
        return 1

    rows = read_table(REPO / args.bugs)
    if args.only:
        rows = [row for row in rows if row[0] in args.only]
    out = REPO / args.out
    out.mkdir(parents=True, exist_ok=True)

    # Run the bugs one after another
    caught = failed = 0
    for row in rows:
        name, ok, seconds, detail = run_bug(row, out, args.tests)
        verdict = "caught" if ok else "NOT CAUGHT"
        print(f"twin bugs: {name} {verdict} by {row[1]} in {seconds:.0f} s ({detail})", flush=True)
        if ok:
            caught += 1
        else:
            failed += 1

    print(f"twin bugs: {caught} caught, {failed} failed")
    return 0 if failed == 0 and caught > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
