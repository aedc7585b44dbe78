#!/usr/bin/env python3
"""Memory budget shared by the check lanes

The lanes of make ci (lint, test, mutants, formal and coverage) run side by
side, and their largest steps together need more memory than the host has.
Each large step reserves its expected peak from one ledger before it starts
and returns it when it ends, so that the steps that would not fit wait
instead of being killed by the kernel.

The ledger is the file named by SFJ_MEMORY_LEDGER, shared by every process
of the run, and SFJ_MEMORY_BUDGET is its size in GB. Without a ledger no
step waits. A step larger than the whole budget runs alone. Steps are served
in the order they asked, except that a later step may start ahead of an
earlier one when both fit together, so a large step is never starved by a
stream of small ones.

As a command:

    memory_budget.py GB LABEL -- COMMAND [ARGUMENT ...]

runs COMMAND once GB is reserved and exits with its status.
"""

import contextlib
import fcntl
import itertools
import os
import subprocess
import sys
import threading
import time

LEDGER_VARIABLE = "SFJ_MEMORY_LEDGER"
BUDGET_VARIABLE = "SFJ_MEMORY_BUDGET"
POLL_SECONDS = 0.5
# Say once a minute what a step is waiting for
REPORT_SECONDS = 60

_counter = itertools.count()
_counter_lock = threading.Lock()


def _alive(pid):
    try:
        os.kill(pid, 0)
    except ProcessLookupError:
        return False
    except PermissionError:
        return True
    return True


def _read(handle):
    handle.seek(0)
    entries = []
    for line in handle.read().splitlines():
        fields = line.split(None, 5)
        if len(fields) < 5:
            continue
        token, pid, gigabytes, state, stamp = fields[:5]
        label = fields[5] if len(fields) > 5 else ""
        if _alive(int(pid)):
            entries.append([token, int(pid), float(gigabytes), state, float(stamp), label])
    return entries


def _write(handle, entries):
    handle.seek(0)
    handle.truncate()
    for token, pid, gigabytes, state, stamp, label in entries:
        handle.write(f"{token} {pid} {gigabytes:g} {state} {stamp:.3f} {label}\n")
    handle.flush()


def settings():
    """The ledger path and budget in GB, or (None, None) without a ledger."""
    path = os.environ.get(LEDGER_VARIABLE)
    if not path:
        return None, None
    try:
        budget = float(os.environ.get(BUDGET_VARIABLE, ""))
    except ValueError:
        sys.exit(f"memory budget: {BUDGET_VARIABLE} must be a number of GB when {LEDGER_VARIABLE} is set")
    return path, budget


@contextlib.contextmanager
def reserve(gigabytes, label, say=None):
    """Hold gigabytes of the ledger's budget for the body of the with block."""
    path, budget = settings()
    if path is None or gigabytes <= 0:
        yield
        return
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with _counter_lock:
        token = f"{os.getpid()}.{threading.get_ident()}.{next(_counter)}"
    label = " ".join(label.split()) or "step"
    # Keep the time as the ledger writes it, so that the order is the same in every reader
    asked = round(time.time(), 3)
    reported = asked
    with open(path, "a+") as handle:
        # Join the queue, then wait for room
        fcntl.flock(handle, fcntl.LOCK_EX)
        entries = _read(handle)
        entries.append([token, os.getpid(), float(gigabytes), "wait", asked, label])
        _write(handle, entries)
        fcntl.flock(handle, fcntl.LOCK_UN)
        while True:
            fcntl.flock(handle, fcntl.LOCK_EX)
            entries = _read(handle)
            if not any(entry[0] == token for entry in entries):
                entries.append([token, os.getpid(), float(gigabytes), "wait", asked, label])
            held = sum(entry[2] for entry in entries if entry[3] == "held")
            ahead = sum(entry[2] for entry in entries
                        if entry[3] == "wait" and entry[0] != token and (entry[4], entry[0]) < (asked, token))
            fits = held + ahead + gigabytes <= budget
            alone = held == 0 and ahead == 0
            if fits or alone:
                for entry in entries:
                    if entry[0] == token:
                        entry[3] = "held"
                _write(handle, entries)
                fcntl.flock(handle, fcntl.LOCK_UN)
                break
            _write(handle, entries)
            fcntl.flock(handle, fcntl.LOCK_UN)
            now = time.time()
            if say and now - reported >= REPORT_SECONDS:
                reported = now
                say(f"memory: {label} waits for {gigabytes:g} GB ({held:g} GB held, "
                    f"{ahead:g} GB asked before it, budget {budget:g} GB)")
            time.sleep(POLL_SECONDS)
        waited = time.time() - asked
        if say and waited >= REPORT_SECONDS:
            say(f"memory: {label} started after waiting {waited:.0f} s for {gigabytes:g} GB")
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_EX)
            entries = [entry for entry in _read(handle) if entry[0] != token]
            _write(handle, entries)
            fcntl.flock(handle, fcntl.LOCK_UN)


def main(argv):
    if len(argv) < 4 or argv[2] != "--":
        sys.exit("usage: memory_budget.py GB LABEL -- COMMAND [ARGUMENT ...]")
    try:
        gigabytes = float(argv[0])
    except ValueError:
        sys.exit(f"memory budget: {argv[0]} is not a number of GB")

    def say(text):
        print(text, file=sys.stderr, flush=True)

    with reserve(gigabytes, argv[1], say):
        return subprocess.call(argv[3:])


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
