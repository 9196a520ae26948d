#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : Layout figures and checks per unit
# =============================================================================
"""Print the layout figures of each unit folder given and check them.

A unit passes with every net routed, no router DRC violation and no negative
setup or hold slack at each corner. A missing file, figure or corner fails.
"""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class Missing(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise Missing(f"no {path.name}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise Missing(f"{path.name} unreadable: {error}") from error


def metric(data, key, name):
    if key not in data:
        raise Missing(f"no {key} in {name}")
    return data[key]


def read_corners(path):
    if not path.is_file():
        raise Missing(f"no {path.name}")
    figures = {}
    slacks = {}
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            break
        words = line.split()
        if not words:
            continue
        if words[0] == "slack" and len(words) == 5:
            slacks[(words[1], words[2])] = (float(words[3]), float(words[4]))
        elif words[0] in ("cells", "macros", "nets", "unrouted") and len(words) == 2:
            figures[words[0]] = int(words[1])
        else:
            raise Missing(f"unparsed line in {path.name}: {line}")
    for key in ("cells", "macros", "nets", "unrouted"):
        if key not in figures:
            raise Missing(f"no {key} in {path.name}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise Missing(f"no {check} slack at {corner} in {path.name}")
    return figures, slacks


def unit_figures(folder):
    unit = folder.name
    logs = folder / "logs" / "asap7" / unit / "base"
    reports = folder / "reports" / "asap7" / unit / "base"
    route = read_json(logs / "5_2_route.json")
    finish = read_json(logs / "6_report.json")
    figures, slacks = read_corners(reports / "6_corners.rpt")
    figures["drc"] = int(metric(route, "detailedroute__route__drc_errors", "5_2_route.json"))
    figures["core"] = float(metric(finish, "finish__design__core__area", "6_report.json"))
    figures["util"] = 100.0 * float(
        metric(finish, "finish__design__instance__utilization", "6_report.json"))
    elapsed = folder / "elapsed.txt"
    figures["elapsed"] = elapsed.read_text().split()[1] if elapsed.is_file() else "?"
    return figures, slacks


def last_step(folder):
    # A step writes its metrics file only when it completes
    done = sorted((folder / "logs" / "asap7" / folder.name / "base").glob("[0-9]_*.json"))
    return done[-1].stem if done else "none"


def main(folders):
    failed = False
    header = (f"{'unit':<10} {'cells':>8} {'macros':>6} {'core um2':>9} {'util':>6} "
              f"{'unrouted':>8} {'drc':>5}")
    for corner in CORNERS:
        for check in CHECKS:
            header += f" {corner + ' ' + check + ' WNS/TNS ps':>24}"
    print(header + f" {'time s':>7} result")
    for folder in map(Path, folders):
        try:
            figures, slacks = unit_figures(folder)
        except (Missing, ValueError, IndexError) as error:
            print(f"{folder.name:<10} FAIL: {error}, last finished step {last_step(folder)}")
            failed = True
            continue
        problems = []
        if figures["unrouted"]:
            problems.append("unrouted nets")
        if figures["drc"]:
            problems.append("router DRC")
        row = (f"{folder.name:<10} {figures['cells']:>8} {figures['macros']:>6} "
               f"{figures['core']:>9.0f} {figures['util']:>5.1f}% "
               f"{figures['unrouted']:>8} {figures['drc']:>5}")
        for corner in CORNERS:
            for check in CHECKS:
                worst, total = slacks[(corner, check)]
                row += f" {f'{worst:.1f} / {total:.1f}':>24}"
                if worst < 0:
                    problems.append(f"{check} at {corner}")
        row += f" {figures['elapsed']:>7}"
        print(row + (" FAIL: " + ", ".join(problems) if problems else " PASS"))
        failed |= bool(problems)
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) < 2:
        print("usage: pnr_report.py UNIT_FOLDER...")
        sys.exit(2)
    sys.exit(main(sys.argv[1:]))
