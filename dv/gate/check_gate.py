#!/usr/bin/env python3
"""Netlist test check

Checks the single-bit outputs of the netlist's top module against the ports
that dv/gate/sfj_gate_chk.sv binds, then the netlist test's log and the test
runner's results. Any missing file or line fails.
"""

import argparse
import re
import sys

parser = argparse.ArgumentParser(description=__doc__)
parser.add_argument("--top", default="sfj_top")
parser.add_argument("--netlist", required=True)
parser.add_argument("--checker", default="dv/gate/sfj_top_gate_bind.sv")
parser.add_argument("--log", required=True)
parser.add_argument("--results", required=True)
parser.add_argument("--test", default="basic")
args = parser.parse_args()

problems = []


def read(path):
    try:
        with open(path, errors="replace") as handle:
            return handle.read()
    except OSError as error:
        problems.append(f"cannot read {path}: {error}")
        return ""


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


# Find the top module's single-bit outputs, in ANSI or port-list form
netlist = strip_comments(read(args.netlist))
match = re.search(rf"\bmodule\s+\\?{re.escape(args.top)}\b(.*?)\bendmodule\b", netlist, re.S)
outputs = []
if netlist and not match:
    problems.append(f"no module {args.top} in {args.netlist}")
elif match:
    body = match.group(1)
    for declaration in re.finditer(r"\boutput\b([^;)]*)", body):
        words = declaration.group(1)
        if "[" in words:
            width = re.search(r"\[\s*(\d+)\s*:\s*(\d+)\s*\]", words)
            if not width or width.group(1) != width.group(2):
                continue
            words = words[width.end():]
        for name in re.split(r"[,\s]+", words.strip()):
            if name and name not in ("wire", "reg", "logic", "output"):
                outputs.append(name.lstrip("\\"))
    if not outputs:
        problems.append(f"no single-bit output found in {args.top} of {args.netlist}")

# Compare them with the ports that the checker binds
checker = strip_comments(read(args.checker))
bind = re.search(rf"\bbind\s+{re.escape(args.top)}\b.*?\((.*?)\);", checker, re.S)
bound = set(re.findall(r"\.\w+\s*\(\s*(\w+)\s*\)", bind.group(1))) if bind else set()
if checker and not bind:
    problems.append(f"no bind to {args.top} in {args.checker}")
unchecked = [name for name in outputs if name not in bound]
if unchecked:
    problems.append(f"single-bit outputs not checked: {' '.join(unchecked)}")
print(f"check_gate: {len(outputs)} single-bit outputs of {args.top}: {' '.join(outputs)}")

# Read the log
log = read(args.log)
summary = re.search(
    r"^gate: control outputs checked on (\d+) clocks from clock (\d+), (\d+) with an unknown$",
    log, re.M)
if log and not summary:
    problems.append(f"no control output summary in {args.log}")
elif summary:
    clocks, first, unknown = (int(value) for value in summary.groups())
    print(f"check_gate: control outputs checked on {clocks} clocks from clock {first}, "
          f"{unknown} with an unknown")
    if clocks == 0 or unknown != 0:
        problems.append("control outputs unknown after reset, or never checked")
for line in log.splitlines():
    if line.startswith("tb: ") and "frames matched" in line:
        print(f"check_gate: {line[4:]}")
if log and not re.search(rf"^TEST PASSED {re.escape(args.test)}$", log, re.M):
    problems.append(f"no 'TEST PASSED {args.test}' line in {args.log}")

# Read the runner's verdict
rows = [line.split("\t") for line in read(args.results).splitlines()[1:] if line.strip()]
verdicts = [row for row in rows if len(row) >= 3 and row[0] == args.test]
if len(verdicts) != 1 or verdicts[0][2] != "PASS":
    problems.append(f"the runner does not report {args.test} as passed in {args.results}")

for problem in problems:
    print(f"check_gate: {problem}")
print(f"check_gate: {'FAIL' if problems else 'PASS'}")
sys.exit(1 if problems else 0)
