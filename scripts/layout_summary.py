#!/usr/bin/env python3
"""Layout summary"""

import argparse
import glob
import json
import os
import re
import sys


def load_metrics(logs):
    metrics = {}
    paths = sorted(glob.glob(os.path.join(logs, "*.json")))
    for path in paths:
        try:
            with open(path) as handle:
                metrics.update(json.load(handle))
        except ValueError:
            print(f"layout: {path} is not valid JSON")
            return None
    return metrics


def read_checks(path):
    """Per-corner slack, unrouted nets and rst_n slack of the final hook."""
    figures = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if words[0] == "unrouted_nets" and len(words) == 2 and words[1].isdigit():
                figures["unrouted_nets"] = int(words[1])
            elif re.fullmatch(r"(reset_)?(setup|hold)_ws", words[0]) and len(words) == 3:
                if words[2] == "none" and words[0].startswith("reset_"):
                    figures[(words[0], words[1])] = None
                else:
                    try:
                        figures[(words[0], words[1])] = float(words[2])
                    except ValueError:
                        raise SystemExit(f"layout: {path}:{number}: unparsed line: {line.rstrip()}")
            else:
                raise SystemExit(f"layout: {path}:{number}: unparsed line: {line.rstrip()}")
    return figures


def read_verdict(path):
    with open(path) as handle:
        lines = [line.strip() for line in handle if line.strip()]
    if not lines or lines[0] not in ("proved", "not proved"):
        raise SystemExit(f"layout: {path} holds no verdict")
    return lines[0], lines[1:]


def run_time(logs):
    """Wall time summed over the flow's steps and the peak memory of any step."""
    seconds = 0.0
    peak_kb = 0
    steps = 0
    pattern = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
    for path in sorted(glob.glob(os.path.join(logs, "*.log"))):
        with open(path, errors="replace") as handle:
            for line in handle:
                match = pattern.search(line)
                if match:
                    hours, minutes, secs, memory = match.groups()
                    seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                    peak_kb = max(peak_kb, int(memory))
                    steps += 1
    return steps, seconds, peak_kb


def main():
    parser = argparse.ArgumentParser(description="Summary and pass or fail of one unit's layout")
    parser.add_argument("reports", help="the flow's reports folder of the unit")
    parser.add_argument("--equivalence", required=True, help="verdict file of the equivalence check")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"], help="corners that must be timed")
    args = parser.parse_args()

    reports = args.reports.rstrip("/")
    logs = reports.replace("/reports/", "/logs/")
    failures = []

    def show(name, value, bad):
        if bad:
            failures.append(name)
        print(f"layout: {name} = {value}{'  FAIL' if bad else ''}")

    # Read the flow's metrics
    metrics = load_metrics(logs)
    if metrics is None:
        return 1
    keys = [
        "finish__timing__setup__ws",
        "finish__timing__hold__ws",
        "detailedroute__route__drc_errors",
        "detailedroute__antenna__violating__nets",
        "finish__timing__drv__max_slew",
        "finish__timing__drv__max_cap",
        "finish__design__instance__count__stdcell",
        "finish__design__instance__area__stdcell",
        "finish__design__die__area",
    ]
    missing = [key for key in keys if key not in metrics]
    if missing:
        print(f"layout: metrics missing under {logs}: {', '.join(missing)}")
        return 1
    for key in keys:
        value = metrics[key]
        try:
            number = float(value)
        except (TypeError, ValueError):
            print(f"layout: metric {key} is not a number: {value!r}")
            return 1
        if key.endswith("__ws"):
            bad = number < 0
        elif "__count__" in key or "__area" in key:
            bad = False
        else:
            bad = number > 0
        show(key, value, bad)
    not_counted = "detailedroute__route__drc_errors_not_counted"
    if not_counted in metrics:
        show(not_counted, metrics[not_counted], float(metrics[not_counted]) > 0)

    # Read slack by corner and unrouted nets
    checks_path = os.path.join(reports, "6_finish_checks.rpt")
    if not os.path.isfile(checks_path):
        print(f"layout: {checks_path} is missing")
        return 1
    checks = read_checks(checks_path)
    for corner in args.corners:
        for side in ("setup", "hold"):
            key = (f"{side}_ws", corner)
            if key not in checks:
                print(f"layout: {checks_path} lacks {side} slack at {corner}")
                return 1
            show(f"{side} worst slack {corner}", f"{checks[key]:.1f} ps", checks[key] < 0)
    if "unrouted_nets" not in checks:
        print(f"layout: {checks_path} lacks the count of unrouted nets")
        return 1
    show("unrouted nets", checks["unrouted_nets"], checks["unrouted_nets"] > 0)
    for key in sorted(key for key in checks if isinstance(key, tuple) and key[0].startswith("reset_")):
        value = checks[key]
        side = key[0].split("_")[1]
        if value is None:
            print(f"layout: rst_n {side} worst slack {key[1]} = no path")
        else:
            show(f"rst_n {side} worst slack {key[1]}", f"{value:.1f} ps", value < 0)

    # Read the equivalence verdict
    if not os.path.isfile(args.equivalence):
        print(f"layout: {args.equivalence} is missing, the equivalence check did not run")
        return 1
    verdict, details = read_verdict(args.equivalence)
    show("routed netlist equal to RTL", verdict + (f" ({'; '.join(details)})" if details else ""),
         verdict != "proved")

    # Report run time and memory
    steps, seconds, peak_kb = run_time(logs)
    if steps:
        print(f"layout: flow time {seconds / 60:.1f} min over {steps} steps, peak memory {peak_kb / 1048576:.2f} GB")
    else:
        print(f"layout: no step times found in {logs}")

    if failures:
        print(f"layout: FAIL on {len(failures)} checks: {', '.join(failures)}")
        return 1
    print("layout: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
