#!/usr/bin/env python3
"""Line and branch coverage of the RTL from the top-level tests"""

import argparse
import collections
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

TARGET = 90.0
KINDS = ("line", "branch")

# Cover point lines of the testbench, printed at the end of every run
COVER_LINES = 8
COVER_RANGE = re.compile(r"^(.+?) (\d+)-(\d+): ([\d ]+)$")
COVER_COUNT = re.compile(r"^(.+?) (\d+)$")


def say(text):
    run_tests.say(text)


class Failure(Exception):
    pass


def check_run(test, tests_dir, coverage):
    """Log and coverage data of a run of the test list, or why they cannot be used."""
    run_dir = os.path.join(tests_dir, test.name, "verilator")
    log = os.path.join(tests_dir, test.name, "verilator.log")
    data = os.path.join(run_dir, "coverage.dat")
    if not os.path.exists(data) or not os.path.exists(log):
        return None, "no data"
    if run_tests.read_text(os.path.join(run_dir, "coverage.key")) != run_tests.run_key(test, coverage):
        return None, "stale or failed"
    if run_tests.check_log(log, test.name):
        return None, "failed"
    return (data, log), None


def parse_cover_lines(log, expected_lines):
    """Counts of the testbench cover points in one log."""
    counts = collections.OrderedDict()
    lines = 0
    with open(log, errors="replace") as handle:
        for line in handle:
            if not line.startswith("tb: cover "):
                continue
            lines += 1
            for item in line[len("tb: cover "):].strip().split(", "):
                match = COVER_RANGE.match(item)
                if match:
                    label, first, last = match.group(1), int(match.group(2)), int(match.group(3))
                    values = match.group(4).split()
                    if len(values) != last - first + 1:
                        raise Failure(f"{log}: unparsed cover item '{item}'")
                    for index, value in enumerate(values):
                        counts[f"{label} {first + index}"] = int(value)
                    continue
                match = COVER_COUNT.match(item)
                if not match:
                    raise Failure(f"{log}: unparsed cover item '{item}'")
                label = match.group(1).split(": ")[-1]
                counts[label] = int(match.group(2))
    if lines not in (0, expected_lines):
        raise Failure(f"{log}: {lines} cover lines instead of {expected_lines}")
    return counts, lines


def read_points(path):
    """Points of a coverage data file as (keys, count)."""
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                raise Failure(f"{path}:{number}: unparsed line")
            keys = {}
            for field in match.group(1).split("\x01"):
                if field:
                    key, _, value = field.partition("\x02")
                    keys[key] = value
            points.append((keys, int(match.group(2)), line))
    return points


def read_filelist(path):
    files = []
    with open(path) as handle:
        for line in handle:
            line = re.sub(r"(//|#).*$", "", line).strip()
            for word in line.split():
                if not word.startswith(("+", "-")):
                    files.append(os.path.normpath(word))
    return files


def read_exclusions(path, scope):
    """Exclusions as (file, first, last, kinds, reason, line number)."""
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split(None, 3)
            if len(words) < 4:
                raise Failure(f"{path}:{number}: expected 'file lines kinds reason'")
            name, lines, kinds, reason = words
            name = os.path.normpath(name)
            if name not in scope:
                raise Failure(f"{path}:{number}: {name} is not a file of the RTL")
            match = re.match(r"^(\d+)(?:-(\d+))?$", lines)
            if not match:
                raise Failure(f"{path}:{number}: bad line range '{lines}'")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            kinds = tuple(kinds.split(","))
            if any(kind not in KINDS for kind in kinds):
                raise Failure(f"{path}:{number}: kinds must be line, branch or line,branch")
            if len(reason.split()) < 4:
                raise Failure(f"{path}:{number}: every exclusion needs a written reason")
            exclusions.append((name, first, last, kinds, reason, number))
    return exclusions


def read_cover_list(path, plan):
    """Cover points of the datapath checkers as {name: tests}, each named in the test plan."""
    points = collections.OrderedDict()
    for needed in (path, plan):
        if not os.path.exists(needed):
            raise Failure(f"{needed} is missing")
    with open(plan) as handle:
        plan_text = handle.read()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 2:
                raise Failure(f"{path}:{number}: expected 'point test [test ...]'")
            name, tests = words[0], words[1:]
            if name in points:
                raise Failure(f"{path}:{number}: {name} is listed twice")
            if not re.match(r"^sfj_\w+_cov\.u_\w+\.c_\w+$|^sfj_\w+_cov\.c_\w+$", name):
                raise Failure(f"{path}:{number}: '{name}' is not a checker, size and cover name")
            if name.split(".")[-1] not in plan_text:
                raise Failure(f"{path}:{number}: {name.split('.')[-1]} is not in the test plan {plan}")
            points[name] = tests
    if not points:
        raise Failure(f"{path} lists no cover point")
    return points


def cover_name(keys, name):
    """Name of a cover property: from its bound checker down, or its full place when unbound."""
    parts = keys.get("h", "").split(".")
    for index, part in enumerate(parts):
        if re.match(r"^u_sfj_\w+_cov$", part):
            return ".".join([part[2:]] + parts[index + 1:])
    return f"{keys.get('h', '')} {name}:{keys.get('l', '')}"


def point_kind(keys):
    kind = keys.get("t")
    if kind is None:
        page = keys.get("page", "")
        kind = page[2:].split("/")[0] if page.startswith("v_") else None
    return kind


def unit_of(name):
    parts = name.split(os.sep)
    if len(parts) < 3 or parts[1] == "merge":
        return os.path.splitext(parts[-1])[0]
    return parts[1] if parts[1] == "common" else f"sfj_{parts[1]}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", default="dv/tests/tests.txt")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--config", default="dv/coverage/coverage.vlt")
    parser.add_argument("--points", default="dv/coverage/cover_points.txt",
                        help="cover properties of the datapath checkers and the tests that hit them")
    parser.add_argument("--plan", default="doc/verification.rst")
    parser.add_argument("--top", default="tb_top")
    parser.add_argument("--filelist", default="dv/tb/tb_sim.f")
    parser.add_argument("--rtl", default="rtl/sfj_top.f")
    parser.add_argument("--cover-lines", type=int, default=COVER_LINES,
                        help="tb: cover lines that a passing run of the top prints")
    parser.add_argument("--out", default="build/cov")
    parser.add_argument("--test-out", default="build/test",
                        help="output folder of the test runs, whose coverage data is merged")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--target", type=float, default=TARGET)
    parser.add_argument("--only", action="append", help="run only this test (repeatable)")
    args = parser.parse_args()

    started = time.time()
    try:
        return coverage(args)
    except Failure as error:
        say(f"coverage: FAILED: {error}")
        return 1
    finally:
        say(f"coverage: {time.time() - started:.0f} s in all")


def coverage(args):
    for flag in ("CFLAGS", "CXXFLAGS"):
        if "-march=native" in os.environ.get(flag, ""):
            raise Failure(f"{flag} holds -march=native, which is not allowed")
    for tool in ("verilator", "verilator_coverage"):
        if subprocess.run(["which", tool], capture_output=True).returncode != 0:
            raise Failure(f"{tool} is not on PATH")
    scope = read_filelist(args.rtl)
    scope = [name for name in scope if name.endswith((".v", ".sv"))]
    exclusions = read_exclusions(args.exclusions, scope)
    expected = read_cover_list(args.points, args.plan)
    listed = [test for test in run_tests.parse_tests(args.tests) if "verilator" in test.simulators]
    tests = [test for test in listed if test.top == args.top and test.filelist == args.filelist]
    for test in listed:
        if test not in tests:
            say(f"coverage: {test.name} is left out, it runs {test.top} from {test.filelist}")
    if args.only:
        tests = [test for test in tests if test.name in args.only]
    if not tests:
        raise Failure(f"{args.tests} lists no Verilator test")
    known = run_tests.parse_known(args.known)
    tests_dir = args.test_out
    coverage = run_tests.coverage_settings(args.config, [(args.top, args.filelist)])
    os.makedirs(args.out, exist_ok=True)
    say(f"coverage: {len(tests)} tests, {len(scope)} RTL files, {len(exclusions)} exclusions")

    # Take the data of the test runs, and run again what is missing or stale
    found = {}
    rerun = []
    for test in tests:
        found[test.name], problem = check_run(test, tests_dir, coverage)
        if problem:
            rerun.append(test)
            say(f"coverage: {test.name} runs again, its data in {tests_dir} is {problem}")
    say(f"coverage: {len(tests) - len(rerun)} runs of {tests_dir} are current, {len(rerun)} to run")
    if rerun:
        command = [sys.executable, os.path.join(os.path.dirname(os.path.abspath(__file__)), "run_tests.py"),
                   "--tests", args.tests, "--known", args.known, "--out", tests_dir,
                   "--jobs", str(args.jobs), "--sim", "verilator",
                   "--results", os.path.join(args.out, "runs.tsv"),
                   "--coverage-config", args.config, "--coverage-build", args.top, args.filelist]
        for test in rerun:
            command += ["--only", test.name]
        subprocess.run(command)
        for test in rerun:
            found[test.name], problem = check_run(test, tests_dir, coverage)

    passed = [test.name for test in tests if found[test.name]]
    failed = [test.name for test in tests if not found[test.name] and test.name not in known]
    known_failing = [test.name for test in tests if not found[test.name] and test.name in known]
    for name in known_failing:
        say(f"coverage: known issue {name} fails and its data is left out: {known[name]}")
    if failed:
        raise Failure(f"no current coverage data of {' '.join(failed)}, as these runs failed")

    # Merge the passing runs
    merged = os.path.join(args.out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    datas = [found[name][0] for name in passed]
    command = ["verilator_coverage", "--write", merged] + datas
    code, timed_out = run_tests.run_command(command, os.path.join(args.out, "merge.log"), 600)
    if code != 0 or timed_out or not os.path.exists(merged):
        raise Failure(f"merge failed, see {args.out}/merge.log")
    say(f"coverage: merged {len(datas)} runs into {merged}")

    # Keep the RTL points and apply the exclusions
    points = read_points(merged)
    kept = []
    excluded = []
    used = collections.Counter()
    cover = collections.OrderedDict()
    in_data = set()
    for keys, count, line in points:
        name = os.path.normpath(keys.get("f", ""))
        kind = point_kind(keys)
        if kind is None:
            raise Failure(f"{merged}: point of unknown type: {line.strip()[:120]}")
        if kind in ("user", "covergroup"):
            label = keys.get("h", "") if kind == "covergroup" else cover_name(keys, name)
            cover[label] = cover.get(label, 0) + count
            in_data.add(label)
            continue
        if name not in scope or kind not in KINDS:
            continue
        hit = None
        for exclusion in exclusions:
            if exclusion[0] == name and kind in exclusion[3] and exclusion[1] <= int(keys["l"]) <= exclusion[2]:
                hit = exclusion
                break
        if hit:
            used[hit[5]] += 1
            excluded.append((keys, count, line))
        else:
            kept.append((keys, count, line))
    for exclusion in exclusions:
        if not used[exclusion[5]]:
            raise Failure(f"{args.exclusions}:{exclusion[5]}: excludes no point, so it is stale")
    filtered = os.path.join(args.out, "rtl.dat")
    with open(filtered, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for _, _, line in kept:
            handle.write(line)

    # Annotate the sources
    annotated = os.path.join(args.out, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    command = ["verilator_coverage", "--annotate", annotated, "--annotate-all", "--annotate-min", "1", filtered]
    code, timed_out = run_tests.run_command(command, os.path.join(args.out, "annotate.log"), 600)
    if code != 0 or timed_out:
        raise Failure(f"annotation failed, see {args.out}/annotate.log")
    for name in sorted({os.path.normpath(keys["f"]) for keys, _, _ in kept}):
        if not os.path.exists(os.path.join(annotated, os.path.basename(name))):
            raise Failure(f"annotation of {name} is missing from {annotated}")
    command = ["verilator_coverage", "--write-info", os.path.join(args.out, "rtl.info"), filtered]
    code, timed_out = run_tests.run_command(command, os.path.join(args.out, "info.log"), 600)
    if code != 0 or timed_out:
        raise Failure(f"lcov export failed, see {args.out}/info.log")

    # Count per unit, a source point being covered when any instance reaches it
    sources = {}
    for keys, count, _ in kept:
        source = (os.path.normpath(keys["f"]), int(keys["l"]), keys.get("n", ""),
                  point_kind(keys), keys.get("o", ""), keys.get("page", "").split("/")[0])
        sources[source] = sources.get(source, 0) + count
    totals = collections.defaultdict(lambda: [0, 0])
    for source, count in sources.items():
        for unit in (unit_of(source[0]), "total"):
            totals[(unit, source[3])][1] += 1
            if count:
                totals[(unit, source[3])][0] += 1
    units = sorted({unit_of(name) for name in scope})
    if not totals[("total", "line")][1] or not totals[("total", "branch")][1]:
        raise Failure(f"{merged} holds no line or branch point of the RTL")

    report = []
    width = max([10] + [len(unit) for unit in units])
    report.append(f"{'unit':<{width}} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}")
    for unit in units + ["total"]:
        row = f"{unit:<{width}}"
        if not any(totals[(unit, kind)][1] for kind in KINDS):
            report.append(f"{row} no points, only continuous assignments and instances")
            continue
        for kind in KINDS:
            hit, total = totals[(unit, kind)]
            percent = 100.0 * hit / total if total else 100.0
            row += f" {hit:>7} / {total:<5} {percent:>7.1f}"
        report.append(row)
    report.append(f"{'target':<{width}} {args.target:.0f}% of lines and {args.target:.0f}% of branches, "
                  f"{len(excluded)} points excluded by {args.exclusions}, "
                  f"ranges without counters in {args.config}")

    # Uncovered points by file and line
    with open(os.path.join(args.out, "uncovered.txt"), "w") as handle:
        for source in sorted(sources):
            if not sources[source]:
                handle.write(f"{source[0]}:{source[1]} {source[3]} {source[4]}\n")

    # Cover points of the test plan, from the data and from the run logs
    line_counts = set()
    for name in passed:
        counts, lines = parse_cover_lines(found[name][1], args.cover_lines)
        line_counts.add(lines)
        for label, count in counts.items():
            cover[label] = cover.get(label, 0) + count
    if len(line_counts) > 1:
        raise Failure("some passing runs print no cover lines")
    if not cover:
        raise Failure("no cover point in the coverage data or the run logs")
    # Every listed datapath point must be in the data, and every one found listed
    missing = [point for point in expected if point not in cover]
    if missing:
        raise Failure(f"{len(missing)} cover points of {args.points} are not in the coverage data: "
                      + ", ".join(missing))
    unlisted = sorted(label for label in in_data if label not in expected)
    if unlisted:
        raise Failure(f"cover points in the data but not in {args.points}: {', '.join(unlisted)}")

    # Each listed test must hit its point in its own run
    names = {test.name for test in run_tests.parse_tests(args.tests)}
    by_run = {}
    for name in passed:
        by_run[name] = collections.Counter()
        for keys, count, _ in read_points(found[name][0]):
            if point_kind(keys) == "user":
                by_run[name][cover_name(keys, os.path.normpath(keys.get("f", "")))] += count
    unchecked = set()
    for point, point_tests in expected.items():
        for test in point_tests:
            if test not in names:
                raise Failure(f"{args.points}: {point} names {test}, which is not in {args.tests}")
            if test not in by_run:
                unchecked.add(test)
            elif not by_run[test][point]:
                raise Failure(f"{args.points}: {test} is listed for {point} but does not hit it")
    for test in sorted(unchecked):
        say(f"coverage: {test} did not pass here, so its listed cover points were not checked")

    unmet = [label for label, count in cover.items() if not count]
    report.append(f"cover points: {len(cover) - len(unmet)} of {len(cover)} hit, "
                  f"{len(expected)} of them in the datapath checkers"
                  + (f", never hit: {', '.join(unmet)}" if unmet else ""))
    with open(os.path.join(args.out, "cover_points.txt"), "w") as handle:
        for label, count in cover.items():
            handle.write(f"{count:>10} {label}\n")

    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    for line in report:
        say(line)
    say(f"coverage: annotated sources in {annotated}, uncovered points in {args.out}/uncovered.txt")

    below = [kind for kind in KINDS
             if 100.0 * totals[("total", kind)][0] / max(1, totals[("total", kind)][1]) < args.target]
    if below or unmet:
        raise Failure("below target: " + ", ".join(
            [f"{kind} coverage" for kind in below] + (["cover points"] if unmet else [])))
    say("coverage: target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
