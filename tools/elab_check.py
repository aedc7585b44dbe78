#!/usr/bin/env python3
"""Elaboration check of the gatesyn lint run

Arguments: the run record, the log and the latch list. A missing file, a
record that is not a pass, a warning or error in the log, or a latch fails.
"""

import json
import sys

record_path, log_path, latch_path = sys.argv[1:4]
problems = []
try:
    with open(record_path) as handle:
        record = json.load(handle)
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        problems.append(f"run record says {record.get('end')}, exit {record.get('exit_code')}")
except (OSError, ValueError) as error:
    problems.append(f"no readable run record: {error}")

try:
    with open(log_path) as handle:
        findings = [line.rstrip() for line in handle
                    if line.startswith(("Warning", "ERROR"))]
    problems += findings
except OSError as error:
    problems.append(f"no log: {error}")

try:
    with open(latch_path) as handle:
        latches = [line.strip() for line in handle
                   if line.strip() and not line.startswith("generated-by")]
    problems += [f"latch: {latch}" for latch in latches]
except OSError as error:
    problems.append(f"no latch list: {error}")

for problem in problems:
    print(f"elab: {problem}")
print(f"elab: {'FAILED' if problems else 'clean'} ({len(problems)} findings)")
sys.exit(1 if problems else 0)
