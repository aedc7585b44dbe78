#!/usr/bin/env python3
"""Checker assertion actions

Every assertion of a bound checker must report its failure through
sfj_chk_pkg::assertion_failed, which counts it for the testbench verdict.
An assertion without that action would fail a run only through the test
runner's scan of the log, so this check refuses it.

Usage: check_assertions.py FILE ...
"""

import re
import sys

ASSERTION = re.compile(r"\bassert\s+property\s*\(")
ACTION = re.compile(r"\s*else\s+sfj_chk_pkg::assertion_failed\s*\(")


def strip_comments(text):
    """Blank out comments and strings, keeping every offset."""
    def blank(match):
        return re.sub(r"[^\n]", " ", match.group(0))
    return re.sub(r'//[^\n]*|/\*.*?\*/|"(?:\\.|[^"\\])*"', blank, text, flags=re.S)


def closing(text, start):
    """Offset just past the parenthesis that closes the one before start, or None."""
    depth = 1
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    return None


def check(path):
    with open(path) as handle:
        text = strip_comments(handle.read())
    problems = []
    count = 0
    for match in ASSERTION.finditer(text):
        count += 1
        line = text.count("\n", 0, match.start()) + 1
        end = closing(text, match.end())
        if end is None:
            problems.append(f"{path}:{line}: assertion without a closing parenthesis")
        elif not ACTION.match(text, end):
            problems.append(f"{path}:{line}: assertion without the action sfj_chk_pkg::assertion_failed")
    return count, problems


def main(paths):
    if not paths:
        sys.exit("check_assertions: no checker files given")
    total = 0
    problems = []
    for path in paths:
        count, found = check(path)
        total += count
        problems += found
    for text in problems:
        print(f"lint: {text}")
    if total == 0:
        print("lint: no assertion found in the checker files")
        return 1
    if problems:
        print(f"lint: {len(problems)} of {total} checker assertions do not count their failures")
        return 1
    print(f"lint: all {total} assertions of {len(paths)} checker files count their failures")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
