#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged lcov file; fails under the goal."""

import sys

info, goal = sys.argv[1], float(sys.argv[2])
lines = {}
branches = {}
current = None
with open(info) as handle:
    for raw in handle:
        raw = raw.strip()
        if raw.startswith("SF:"):
            current = raw[3:] if "/rtl/" in "/" + raw[3:] else None
        elif raw.startswith(("DA:", "BRDA:")) and not current:
            continue
        elif current and raw.startswith("DA:"):
            number, hits = raw[3:].split(",")[:2]
            key = (current, number)
            lines[key] = max(lines.get(key, 0), int(hits))
        elif current and raw.startswith("BRDA:"):
            number, block, branch, hits = raw[5:].split(",")
            key = (current, number, block, branch)
            branches[key] = max(branches.get(key, 0), 0 if hits == "-" else int(hits))
        elif raw and not raw.startswith(("TN:", "FN", "LF:", "LH:", "BRF:", "BRH:", "end_of_record")):
            print(f"coverage: unparsed line: {raw}")
            sys.exit(1)
if not lines:
    print("coverage: no RTL lines in the report")
    sys.exit(1)
line_pct = 100.0 * sum(1 for hits in lines.values() if hits) / len(lines)
branch_pct = 100.0 * sum(1 for hits in branches.values() if hits) / len(branches) if branches else 0.0
print(f"coverage: RTL lines {line_pct:.1f}% of {len(lines)}, branches {branch_pct:.1f}% of {len(branches)}, goal {goal}%")
per_file = {}
for (name, _), hits in lines.items():
    total, covered = per_file.get(name, (0, 0))
    per_file[name] = (total + 1, covered + (1 if hits else 0))
for name, (total, covered) in sorted(per_file.items()):
    print(f"  {name:<40} lines {100.0 * covered / total:5.1f}%")
sys.exit(0 if line_pct >= goal and branch_pct >= goal else 1)
