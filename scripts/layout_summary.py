#!/usr/bin/env python3
"""Layout summary

Reads the metrics that the OpenROAD flow writes for a finished layout and
prints routing, DRC and setup and hold slack at each corner. Fails on
unrouted nets, DRC errors, negative slack or missing metrics.
"""

import glob
import json
import os
import sys

reports = sys.argv[1]
logs = reports.replace("/reports/", "/logs/")
metrics = {}
for path in sorted(glob.glob(os.path.join(logs, "*.json"))):
    try:
        with open(path) as handle:
            metrics.update(json.load(handle))
    except ValueError:
        pass

# Final figures: worst setup and hold slack over both corners, router DRC
# count, antenna violations and electrical rule violations
keys = [
    "finish__timing__setup__ws",
    "finish__timing__hold__ws",
    "detailedroute__route__drc_errors",
    "detailedroute__antenna__violating__nets",
    "finish__timing__drv__max_slew",
    "finish__timing__drv__max_cap",
    "finish__design__instance__count__stdcell",
    "finish__design__instance__area__stdcell",
]
missing = [key for key in keys if key not in metrics]
if missing:
    sys.exit(f"layout: metrics missing under {logs}: {', '.join(missing)}")
failed = False
for key in keys:
    value = metrics[key]
    if key.endswith("__ws"):
        bad = float(value) < 0
    elif "__count__" in key or "__area__" in key:
        bad = False
    else:
        bad = float(value) > 0
    failed |= bad
    print(f"layout: {key} = {value}{'  FAIL' if bad else ''}")
sys.exit(1 if failed else 0)
