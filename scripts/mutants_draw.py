#!/usr/bin/env python3
"""Mutant drawer

Draws RTL lines for the units that have RTL and fewer rows in the mutant
table than their share, picks each line's one-line fault from a fixed list
of operators and appends the rows. Existing rows are never rewritten, and a
row that left the table is made up by a new draw. Each unit is drawn from
its own seed, so a draw does not depend on which other units exist. A
unit that a later feature changed gets the share of that feature on top
of its first share.
"""

import argparse
import glob
import os
import random
import re
import shlex
import sys

SEED = 20261220
COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test", "status"]

# The test that should catch a fault of each unit, where the list has it
PREFERRED_TESTS = {
    "sfj_rx": "lane_errors",
    "sfj_ttc": "marker_errors",
    "sfj_cond": "core_halo",
    "sfj_sat": "random",
    "sfj_lbuf": "tall_random",
    "sfj_win": "random",
    "sfj_pu": "tall_random",
    "sfj_lmax": "tall_eta_edge",
    "sfj_cal": "random",
    "sfj_sort": "random",
    "sfj_tx": "basic",
    "sfj_csr": "registers",
    "sfj_mht": "mht_random",
    "sfj_clu_win": "clu_random",
    "sfj_clu_max": "clu_random",
    "sfj_clu_tx": "clu_random",
    "sfj_merge_rx": "merge_random",
    "sfj_merge_sort": "merge_random",
    "sfj_merge_sum": "merge_extremes",
    "sfj_merge_tx": "merge_basic",
    "sfj_merge_csr": "merge_registers",
}

# Share of the mutants per unit, as (control, data): 38 for the instance
# and 8 for the merger
SHARES = {
    "sfj_rx": (2, 1),
    "sfj_ttc": (1, 1),
    "sfj_cond": (1, 1),
    "sfj_sat": (1, 2),
    "sfj_lbuf": (1, 1),
    "sfj_win": (1, 2),
    "sfj_pu": (1, 2),
    "sfj_lmax": (1, 1),
    "sfj_cal": (1, 1),
    "sfj_sort": (2, 1),
    "sfj_tx": (1, 1),
    "sfj_csr": (2, 1),
    "sfj_mht": (1, 1),
    "sfj_clu_win": (1, 1),
    "sfj_clu_max": (1, 1),
    "sfj_clu_tx": (1, 1),
    "sfj_merge_rx": (1, 1),
    "sfj_merge_sort": (1, 1),
    "sfj_merge_sum": (0, 1),
    "sfj_merge_tx": (1, 0),
    "sfj_merge_csr": (1, 1),
}

# Shares added when a later feature changed a unit, as (control, data),
# drawn on top of the unit's first share
FEATURE_SHARES = {
    "elongated windows": {
        "sfj_lbuf": (1, 1),
        "sfj_lmax": (1, 1),
        "sfj_pu": (1, 1),
        "sfj_csr": (1, 1),
    },
    "clustering": {
        "sfj_rx": (1, 0),
        "sfj_cond": (1, 1),
        "sfj_sat": (0, 1),
        "sfj_sort": (1, 1),
        "sfj_tx": (1, 0),
        "sfj_csr": (1, 1),
        "sfj_merge_rx": (1, 0),
    },
    "merge of the cluster lists": {
        "sfj_merge_rx": (1, 1),
        "sfj_merge_sort": (1, 1),
        "sfj_merge_sum": (0, 1),
        "sfj_merge_tx": (1, 1),
        "sfj_merge_csr": (1, 0),
    },
}


def unit_share(unit):
    control, data = SHARES[unit]
    for shares in FEATURE_SHARES.values():
        extra_control, extra_data = shares.get(unit, (0, 0))
        control += extra_control
        data += extra_data
    return control, data

SKIP_START = re.compile(
    r"^\s*(module|endmodule|input|output|inout|(wire|reg|logic)\b(?!.*=)|integer|genvar|localparam|"
    r"parameter|function|endfunction|task|endtask|generate|endgenerate|for\b|`|\)|\(|end\b|"
    r"begin\b|else\s*$|else\s+begin|default\s*:\s*;|endcase|initial|always|assert|cover|\.)"
)
CONTROL_HINT = re.compile(r"\bif\s*\(|\bcase\s*\(|\?|==|!=|&&|\|\||\s[<>]=?\s")


def strip_comment(text):
    return text.split("//", 1)[0]


def masked(text):
    """Text with index ranges and replication counts blanked, so no mutation lands there."""
    out = []
    depth = 0
    for char in text:
        if char == "[":
            depth += 1
        out.append("\x00" if depth else char)
        if char == "]" and depth:
            depth -= 1
    text = "".join(out)
    return re.sub(r"(?<=\{)[^{};]*(?=\{)", lambda match: "\x00" * len(match.group()), text)


def mutable_region(code):
    """Start of the part of a line that may be mutated: a condition or a right-hand side."""
    match = re.match(r"^\s*(else\s+)?if\s*\(", code)
    if match:
        return match.end() - 1
    match = re.match(r"^\s*(assign|wire|reg|logic)\s+[^=]*?(?<![=!<>])=(?!=)", code)
    if match:
        return match.end()
    match = re.match(r"^\s*[\w.\[\]:+\-*`{}, ]+?\s*(<=|(?<![=!<>])=(?!=))", code)
    if match:
        return match.end()
    match = re.match(r"^\s*case\s*\(", code)
    if match:
        return match.end() - 1
    return None


def nonblocking_assignment(code):
    """Place of the nonblocking assignment: the first <= outside parentheses."""
    if re.match(r"^\s*assign\b", code):
        return None
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and code.startswith("<=", index) and code[index - 1:index] not in "<>=!":
            return index
    return None


def if_condition(code):
    match = re.match(r"^(\s*(?:else\s+)?if\s*)\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), index
    return None


def sites(pattern, code, start):
    view = masked(code)
    return [m for m in re.finditer(pattern, view) if m.start() >= start]


def changed_constant(literal):
    match = re.fullmatch(r"(\d+)'([bdh])([0-9a-fA-F_]+)", literal)
    if match:
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
        value = (value + 1) % (1 << width) if width < 64 else value + 1
        text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        return f"{width}'{base}{text}"
    if literal.isdigit():
        return str(int(literal) + 1)
    return None


def operators(code, control):
    """Every one-line fault that applies, as (operator name, new code)."""
    start = mutable_region(code)
    if start is None:
        return []
    found = []

    def replace(match, text):
        return code[:match.start()] + text + code[match.end():]

    if control:
        condition = if_condition(code)
        if condition:
            begin, end = condition
            found.append(("condition inverted",
                          code[:begin] + "!(" + code[begin:end] + ")" + code[end:]))
        swaps = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        assignment = nonblocking_assignment(code)
        for match in sites(r"==|!=|<=|>=|(?<![<>])[<>](?![<>=])", code, start):
            if assignment is not None and match.start() <= assignment:
                continue
            found.append(("comparison changed", replace(match, swaps[match.group()])))
        ternary = re.search(r"(?<![=!<>])=\s*([^=?;]+?)\s*\?", code[start - 1:] if start else code)
        if ternary and "(" not in ternary.group(1) or (ternary and ternary.group(1).count("(") == ternary.group(1).count(")")):
            offset = (start - 1 if start else 0)
            begin, end = offset + ternary.start(1), offset + ternary.end(1)
            found.append(("condition inverted", code[:begin] + "!(" + code[begin:end] + ")" + code[end:]))
        for match in sites(r"&&|\|\|", code, start):
            found.append(("logical operator swapped",
                          replace(match, "||" if match.group() == "&&" else "&&")))
        for match in sites(r"!(?!=)", code, start):
            found.append(("negation dropped", replace(match, "")))
    else:
        for match in sites(r"\b\d+'[bdh][0-9a-fA-F_]+\b|(?<![\w'$])\d+\b(?!\s*\{)", code, start):
            new = changed_constant(match.group())
            if new:
                found.append(("constant changed", replace(match, new)))
        for match in sites(r"(?<=[\w\)\]}])\s*([+\-])\s*(?=[\w({~])", code, start):
            sign = match.group(1)
            found.append(("arithmetic operator swapped",
                          replace(match, match.group().replace(sign, "-" if sign == "+" else "+"))))
        for match in sites(r"(?<![&|~^])([&|^])(?![&|=^])", code, start):
            swap = {"&": "|", "|": "&", "^": "|"}[match.group()]
            found.append(("bitwise operator swapped", replace(match, swap)))
        for match in sites(r"~(?!\^)", code, start):
            found.append(("inversion dropped", replace(match, "")))
        # Drop only the right operand of a binary operator, never that of a
        # reduction, which would leave the assignment empty
        dropped = re.sub(r"(?<=[\w)\]}])\s*[+\-&|^]\s*[\w'.]+(\[[^\]]*\])?\s*;\s*$", ";", code)
        if dropped != code and mutable_region(dropped) is not None:
            found.append(("operand dropped", dropped))
    return [(name, new) for name, new in found if new != code]


def candidates(path):
    lines = []
    in_block = False
    with open(path) as handle:
        texts = [text.rstrip("\n") for text in handle]

    # Skip a line whose text repeats in its file, because the runner finds a
    # moved line by its text alone
    repeats = {text for text in texts if texts.count(text) > 1}
    for number, text in enumerate(texts, 1):
        if in_block:
            in_block = "*/" not in text
            continue
        if text.lstrip().startswith("/*"):
            in_block = "*/" not in text
            continue
        code = strip_comment(text)
        # Named blocks are generate branches, fixed at elaboration, and a
        # fault in the reset test alone is caught by any test
        if (not code.strip() or SKIP_START.match(code) or "$" in code or "\t" in text
                or text in repeats
                or re.search(r"\bbegin\s*:", code)
                or re.match(r"^\s*(else\s+)?if\s*\(\s*!?\s*\w*rst\w*\s*\)", code)):
            continue
        control = bool(CONTROL_HINT.search(masked(code)))
        ops = operators(code, control)
        if ops:
            lines.append((path, number, text, code, control, ops))
    return lines


def unit_files(rtl, unit):
    """The unit's RTL files: those of its file list, or of its folder."""
    filelist = os.path.join(rtl, unit + ".f")
    if os.path.exists(filelist):
        with open(filelist) as handle:
            words = [word for line in handle
                     for word in line.split("//", 1)[0].split("#", 1)[0].split()]
        return [word for word in words if word.endswith(".v") and not word.startswith(("+", "-"))]
    for folder in (unit, unit.replace("sfj_", "")):
        files = sorted(glob.glob(os.path.join(rtl, folder, "*.v")))
        if files:
            return files
    return []


def pick_test(unit, tests_path):
    if not os.path.exists(tests_path):
        return "-"
    rows = []
    with open(tests_path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append(shlex.split(line))
    for words in rows:
        if len(words) >= 3 and f"dv/unit/{unit}/" in words[2]:
            return words[0]
    for words in rows:
        if words[0] == PREFERRED_TESTS.get(unit):
            return words[0]
    for words in rows:
        if len(words) >= 2 and words[1] == "tb_top":
            return words[0]
    return "-"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/tests/tests.txt")
    parser.add_argument("--rtl", default="rtl")
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
        if rows and rows[0] == COLUMNS:
            rows = rows[1:]
    counts = {}
    for row in rows:
        counts[(row[1], row[6])] = counts.get((row[1], row[6]), 0) + 1
    used = {(row[2], row[3]) for row in rows}

    # Take the lines of existing rows where they stand now as well
    taken = set(used)
    for row in rows:
        if os.path.exists(row[2]):
            with open(row[2]) as handle:
                taken |= {(row[2], str(number)) for number, text in enumerate(handle, 1)
                          if text.rstrip("\n") == row[4]}
    next_id = max([int(row[0][1:]) for row in rows] + [0]) + 1

    added = []
    carry = {True: 0, False: 0}
    for unit in SHARES:
        control_count, data_count = unit_share(unit)
        # Rows that left the table are made up by new draws
        control_count -= counts.get((unit, "control"), 0)
        data_count -= counts.get((unit, "data"), 0)
        if control_count <= 0 and data_count <= 0:
            print(f"mutants-draw: {unit} already drawn")
            continue
        files = unit_files(args.rtl, unit)
        if not files:
            print(f"mutants-draw: {unit} has no RTL yet")
            continue
        pool = [line for path in files for line in candidates(path)
                if (line[0], str(line[1])) not in taken]
        rng = random.Random(f"{SEED}:{unit}:{len(used)}")
        test = pick_test(unit, args.tests)
        picked = []
        # A shortfall of an earlier unit passes on to this one
        wanted = {True: max(0, control_count) + carry[True], False: max(0, data_count) + carry[False]}
        carry = {True: 0, False: 0}
        # A unit short of one kind takes the rest from the other
        for kind in (True, False):
            available = sum(1 for line in pool if line[4] == kind)
            if available < wanted[kind]:
                print(f"mutants-draw: {unit} has {available} {'control' if kind else 'data'} lines "
                      f"for {wanted[kind]}; the rest are drawn from the other kind")
                wanted[not kind] += wanted[kind] - available
                wanted[kind] = available
        for want_control in (True, False):
            choices = [line for line in pool if line[4] == want_control and line not in picked]
            count = min(wanted[want_control], len(choices))
            carry[want_control] += wanted[want_control] - count
            picked += rng.sample(choices, count)
        for path, number, text, code, control, ops in picked:
            name, new_code = ops[rng.randrange(len(ops))]
            new_text = new_code + text[len(code):]
            added.append([f"m{next_id:03d}", unit, path, str(number), text, new_text,
                          "control" if control else "data", test, "drawn"])
            print(f"mutants-draw: m{next_id:03d} {unit} {path}:{number} {name}")
            next_id += 1

    write_header = not os.path.exists(args.table) or os.path.getsize(args.table) == 0
    with open(args.table, "a") as handle:
        if write_header:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(row) + "\n")
    print(f"mutants-draw: {len(added)} rows added, {len(rows) + len(added)} in {args.table}")


if __name__ == "__main__":
    main()
