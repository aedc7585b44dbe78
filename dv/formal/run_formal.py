#!/usr/bin/env python3
"""Formal proof runner"""

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "scripts"))
import memory_budget  # noqa: E402

# Expected peak memory of one proof in GB, Yosys and its solvers together,
# reserved from the budget that the check lanes share
PROOF_MEMORY = 1.5
TOOLS = ["sby", "yosys", "yosys-smtbmc", "yosys-abc", "yices-smt2", "bitwuzla"]
RUNNING = set()
PRINT_LOCK = threading.Lock()


def say(text):
    # Print whole lines only, because the workers and the main thread all report
    with PRINT_LOCK:
        print(text, flush=True)


def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        rows.append(line.split("\t"))
    return rows


def sby_status(workdir):
    status = workdir / "status"
    if not status.exists():
        return "ERROR"
    words = status.read_text().split()
    return words[0] if words else "ERROR"


def stop_group(pid):
    try:
        os.killpg(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_sby(sby_file, task, workdir, timeout):
    with memory_budget.reserve(PROOF_MEMORY, f"proof {workdir.name}", say):
        return run_sby_now(sby_file, task, workdir, timeout)


def run_sby_now(sby_file, task, workdir, timeout):
    prefix = str(workdir)
    command = ["sby", "-f", "--prefix", prefix, str(sby_file), task]
    log = Path(f"{prefix}.log")
    start = time.monotonic()

    # Wait for SymbiYosys itself, to read the processor time of its tree
    # The run has a process group of its own, so that a time-out also ends
    # the solvers that SymbiYosys started.
    with log.open("w") as out:
        process = subprocess.Popen(command, cwd=REPO, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
    RUNNING.add(process.pid)
    timed_out = threading.Event()

    def stop():
        timed_out.set()
        stop_group(process.pid)

    timer = threading.Timer(timeout, stop)
    timer.start()

    # End what is left of the group before the process is reaped, while its
    # number cannot yet be taken by another process
    os.waitid(os.P_PID, process.pid, os.WEXITED | os.WNOWAIT)
    timer.cancel()
    stop_group(process.pid)
    _, _, usage = os.wait4(process.pid, 0)
    RUNNING.discard(process.pid)
    process.returncode = 0
    cpu = usage.ru_utime + usage.ru_stime

    # The solvers of a killed run were never waited for, so their time is lost
    if timed_out.is_set():
        return "TIMEOUT", time.monotonic() - start, None, log
    result = sby_status(Path(f"{prefix}_{task}"))

    # Count a failure that PDR found even when its trace cannot be written
    # SymbiYosys then ends in ERROR, although the engine reported FAIL.
    if result == "ERROR" and ") returned FAIL" in log.read_text():
        result = "FAIL"
    return result, time.monotonic() - start, cpu, log


def cpu_text(cpu):
    return "CPU not counted" if cpu is None else f"{cpu:.0f} s CPU"


def failed_property(log):
    lines = [line for line in log.read_text().splitlines() if "failed assertion" in line]
    return lines[0].split("summary:")[-1].strip() if lines else ""


def proof_job(row, out, timeout):
    name, sby_file, task, kind = row
    say(f"formal: proof {name} started")
    result, seconds, cpu, log = run_sby(REPO / sby_file, task, out / name, timeout)
    passed = result == "PASS"
    detail = f"{cpu_text(cpu)}, {kind}, {result}"
    if not passed:
        detail += f", {failed_property(log) or 'see ' + str(log)}"
    return name, passed, seconds, detail


def bug_job(row, proofs, out, timeout):
    name, proof, source, old, new = row
    sby_file, task = proofs[proof][1], proofs[proof][2]
    say(f"formal: test bug {name} started on {proof}")
    bug_dir = out / "bugs" / name
    shutil.rmtree(bug_dir, ignore_errors=True)
    bug_dir.mkdir(parents=True)

    # Apply the bug to a copy of the unit
    text = (REPO / source).read_text()
    if text.count(old) != 1:
        return name, False, 0.0, f"old text found {text.count(old)} times in {source}"
    copy = bug_dir / Path(source).name
    copy.write_text(text.replace(old, new))

    # Point the proof at the copy
    lines = []
    for line in (REPO / sby_file).read_text().splitlines():
        if line.strip() == source:
            line = f"{Path(source).name} {copy}"
        lines.append(line)
    bug_sby = bug_dir / Path(sby_file).name
    bug_sby.write_text("\n".join(lines) + "\n")

    result, seconds, cpu, log = run_sby(bug_sby, task, bug_dir / proof, timeout)
    caught = result == "FAIL"
    detail = f"{cpu_text(cpu)}, proof {proof} {result}"
    if caught:
        detail += f", {failed_property(log)}"
    return name, caught, seconds, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--proofs", default="dv/formal/proofs.tsv")
    parser.add_argument("--bugs", default="dv/formal/test_bugs.tsv")
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--no-bugs", action="store_true")
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()

    # Check the tools
    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        print(f"formal: missing tools: {' '.join(missing)}")
        print("formal: 0 passed, 1 failed")
        return 1

    proofs = {row[0]: row for row in read_table(REPO / args.proofs)}
    bugs = [] if args.no_bugs else read_table(REPO / args.bugs)
    if args.only:
        proofs_run = [proofs[name] for name in args.only if name in proofs]
        bugs = [row for row in bugs if row[0] in args.only or row[1] in args.only]
    else:
        proofs_run = list(proofs.values())
    out = REPO / args.out
    out.mkdir(parents=True, exist_ok=True)

    # Start the test bugs of the longest proofs first, after the proofs
    rank = {name: index for index, name in enumerate(proofs)}
    bugs.sort(key=lambda row: rank.get(row[1], len(rank)))

    # Run proofs and deliberate test bugs side by side
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for row in proofs_run:
            futures[pool.submit(proof_job, row, out, args.timeout)] = "proof"
        for row in bugs:
            futures[pool.submit(bug_job, row, proofs, out, args.timeout)] = "test bug"
        try:
            for future in concurrent.futures.as_completed(futures):
                name, ok, seconds, detail = future.result()
                verdict = "ok" if ok else "FAILED"
                if futures[future] == "test bug":
                    verdict = "caught" if ok else "NOT CAUGHT"
                say(f"formal: {futures[future]} {name} {verdict} in {seconds:.0f} s ({detail})")
                if ok:
                    passed += 1
                else:
                    failed += 1
        except KeyboardInterrupt:
            # Stop the runs, which do not see the terminal's interrupt
            for future in futures:
                future.cancel()
            for pid in list(RUNNING):
                stop_group(pid)
            raise

    print(f"formal: {passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
