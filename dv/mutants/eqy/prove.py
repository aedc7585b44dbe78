#!/usr/bin/env python3
"""Mutant equivalence proof

Usage: prove.py ID [--table FILE] [--out DIR]

Copies the RTL twice into OUT/ID, applies mutant ID of the table to the
second copy and runs the proof there: Yosys on dv/mutants/eqy/ID.ys where
it exists, or else SymbiYosys on dv/mutants/eqy/ID.sby. Modules that the
proof script does not read become black boxes. Exits 0 only when the proof
passes.
"""

import argparse
import csv
import glob
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
MACROS = os.path.join(ROOT, "dv", "macros", "*.v")


def find_row(table, mutant):
    with open(table, newline="") as handle:
        for row in csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE):
            if row["id"] == mutant:
                return row
    sys.exit(f"prove: {mutant} is not in {table}")


def read_source(path):
    # Yosys does not take `pragma, which carries only lint settings here
    with open(path) as handle:
        return "".join(line for line in handle if not line.lstrip().startswith("`pragma"))


def stub(text, name):
    """Port list of one module, as a black box."""
    start = re.search(rf"^\s*module\s+{name}\b", text, re.M).start()
    end = text.index(");", start) + 2
    return "(* blackbox *)\n" + text[start:end].strip() + "\nendmodule\n"


def copy_design(side, read_files):
    os.makedirs(side)
    headers = sorted(glob.glob(os.path.join(ROOT, "rtl", "*.vh")))
    stubs = [f'`include "{os.path.basename(path)}"\n' for path in headers]
    sources = sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.v"), recursive=True))
    for path in sources + sorted(glob.glob(MACROS)):
        text = read_source(path)
        name = os.path.basename(path)
        if name in read_files:
            with open(os.path.join(side, name), "w") as handle:
                handle.write(text)
        else:
            stubs += [stub(text, module) for module in re.findall(r"^\s*module\s+(\w+)", text, re.M)]
    for path in headers:
        shutil.copy(path, side)
    with open(os.path.join(side, "stubs.v"), "w") as handle:
        handle.write("\n".join(stubs))


def mutate(path, row):
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        places = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        if len(places) != 1:
            sys.exit(f"prove: {row['file']} does not hold the old text of {row['id']} exactly once")
        number = places[0]
    lines[number - 1] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    print(f"prove: {row['id']} applied to {row['file']}:{number}", flush=True)


def add_probes(work, mutant):
    """Add the same observation nets to both copies.

    Each line of ID.probe names a file and a declaration, which goes in
    before that file's last endmodule. The nets are kept, so that the
    equivalence matching compares them.
    """
    probe = os.path.join(HERE, f"{mutant}.probe")
    if not os.path.exists(probe):
        return
    with open(probe) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if line.strip() and not line.startswith("#")]
    for side in ("gold", "gate"):
        for name, text in rows:
            path = os.path.join(work, side, name)
            with open(path) as handle:
                source = handle.read()
            end = source.rindex("endmodule")
            with open(path, "w") as handle:
                handle.write(source[:end] + text + "\n\n" + source[end:])
    print(f"prove: {len(rows)} probe nets added to both copies", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mutant")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "mutants", "eqy"))
    args = parser.parse_args()

    config = os.path.join(HERE, f"{args.mutant}.ys")
    if not os.path.exists(config):
        config = os.path.join(HERE, f"{args.mutant}.sby")
    if not os.path.exists(config):
        sys.exit(f"prove: neither {args.mutant}.ys nor {args.mutant}.sby is in {HERE}")
    row = find_row(args.table, args.mutant)
    with open(config) as handle:
        script = handle.read()
    read_files = set(re.findall(r"\bgold/(\w+\.v)\b", script)) - {"stubs.v"}

    # Build both copies
    work = os.path.abspath(os.path.join(args.out, args.mutant))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for side in ("gold", "gate"):
        copy_design(os.path.join(work, side), read_files)
    mutate(os.path.join(work, "gate", os.path.basename(row["file"])), row)
    add_probes(work, args.mutant)
    for extra in glob.glob(os.path.join(HERE, f"{args.mutant}.*")):
        shutil.copy(extra, work)

    # Prove
    # The Yosys script ends in equiv_status -assert, so it exits 0 only when
    # every matched net is proven equal.
    if config.endswith(".ys"):
        print(f"prove: running Yosys in {work}", flush=True)
        log = os.path.join(work, "yosys.log")
        result = subprocess.run(["yosys", "-q", "-l", log, f"{args.mutant}.ys"], cwd=work,
                                stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
        status = "PASS" if result.returncode == 0 else "NOT PROVEN"
    else:
        print(f"prove: running SymbiYosys in {work}", flush=True)
        log = os.path.join(work, "sby.log")
        with open(log, "w") as handle:
            subprocess.run(["sby", "-f", f"{args.mutant}.sby"], cwd=work, stdout=handle,
                           stderr=subprocess.STDOUT)
        status_file = os.path.join(work, args.mutant, "status")
        status = open(status_file).read().split()[0] if os.path.exists(status_file) else "ERROR"
    print(f"prove: {args.mutant} {status}, log {log}", flush=True)
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
