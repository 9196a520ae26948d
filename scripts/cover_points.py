#!/usr/bin/env python3
# =============================================================================
# cover_points.py : Check the plan's cover points in Verilator data
# =============================================================================
"""Usage: cover_points.py MERGED_DAT PLAN_RST

The listed points are the names in double back quotes that open a row of
the plan's table headed "Cover point" and "Reached when". get_coverage() returns 0 in Verilator, so
the hit counts come from the user points of the coverage data. A listed
point that is missing or has no hit fails, and so does a cover point in the
data that the plan does not list.
"""

import re
import sys

HEADER = re.compile(r"^Cover point\s+Reached when\s*$")
ROW = re.compile(r"^``(c_\w+)``\s")
POINT = re.compile(r"^C '(.*)' (\d+)$")


def plan_points(path):
    names = []
    rules = None
    for text in open(path):
        if rules is None:
            rules = 0 if HEADER.match(text) else None
        elif text.startswith("="):
            rules += 1
            if rules == 2:
                break
        else:
            match = ROW.match(text)
            if match:
                names.append(match.group(1))
    return names


def data_points(path):
    counts = {}
    for number, text in enumerate(open(path, errors="replace"), 1):
        text = text.rstrip("\n")
        if not text or text.startswith("#"):
            continue
        match = POINT.match(text)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if fields.get("t") == "user" and fields.get("page", "").startswith("v_user/nwl_cover"):
            name = fields["o"]
            counts[name] = counts.get(name, 0) + int(match.group(2))
    return counts


def main():
    if len(sys.argv) != 3:
        print(__doc__)
        return 2
    listed = plan_points(sys.argv[2])
    counts = data_points(sys.argv[1])
    problems = []
    if not listed:
        problems.append("the plan lists no cover points")
    if len(set(listed)) != len(listed):
        problems.append("a cover point is listed twice")
    for name in listed:
        if name not in counts:
            problems.append(f"{name}: not in the coverage data")
        elif counts[name] == 0:
            problems.append(f"{name}: not hit")
    for name in sorted(set(counts) - set(listed)):
        problems.append(f"{name}: in the data but not listed in the plan")
    hit = sum(1 for name in listed if counts.get(name, 0) > 0)
    for name in listed:
        print(f"  {name:<24} {counts.get(name, 0):>10}")
    print(f"cover points: {hit} of {len(listed)} hit")
    for text in problems:
        print(f"cover points: {text}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
