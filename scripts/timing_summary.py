#!/usr/bin/env python3
"""Timing summary

Reads the timing table that the synthesis step writes (rows worst_slack,
tns, path and end) and prints worst slack and the failing endpoints grouped
by the unit instance they lie in. Fails if a row kind is missing.
"""

import argparse
import collections
import sys

parser = argparse.ArgumentParser(description=__doc__)
parser.add_argument("--top", default="top")
parser.add_argument("--show", type=int, default=3, help="endpoints shown per unit")
parser.add_argument("table")
args = parser.parse_args()

values = {}
paths = []
with open(args.table) as handle:
    for line in handle:
        fields = line.rstrip("\n").split("\t")
        if fields[0] == "path" and len(fields) == 4:
            paths.append((fields[1], fields[2], float(fields[3])))
        elif fields[0] in ("worst_slack", "tns") and len(fields) == 2:
            values[fields[0]] = float(fields[1])
        elif fields[0] == "end":
            values["end"] = True

missing = [key for key in ("worst_slack", "tns", "end") if key not in values]
if missing:
    sys.exit(f"timing: the table lacks {', '.join(missing)}")

# Group by the first level of hierarchy of the endpoint
groups = collections.defaultdict(list)
for endpoint, startpoint, slack in paths:
    unit = endpoint.split("/", 1)[0] if "/" in endpoint.split("$")[0] else args.top
    groups[unit].append((slack, endpoint, startpoint))

print(f"timing: {args.top} worst slack {values['worst_slack']:.1f} ps, "
      f"total negative slack {values['tns']:.1f} ps, {len(paths)} failing endpoints")
for unit, rows in sorted(groups.items(), key=lambda item: min(item[1])[0]):
    rows.sort()
    print(f"  {unit}: {len(rows)} failing, worst {rows[0][0]:.1f} ps")
    for slack, endpoint, startpoint in rows[:args.show]:
        print(f"    {slack:8.1f}  {startpoint} -> {endpoint}")
