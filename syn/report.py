#!/usr/bin/env python3
# =============================================================================
# report.py : Synthesis figures from the OpenSTA log
# =============================================================================
"""Print the synthesis figures read from the log written by syn/sta.tcl.

Fails when a section or a figure is missing or a line cannot be read.
"""
import re
import sys

SECTIONS = ("slack all", "slack without reset", "paths", "register paths", "cells", "end")
PATH_COUNT = 20


def fail(message):
    print(f"report: {message}")
    sys.exit(1)


def split_sections(text):
    sections = {}
    name = None
    for line in text.splitlines():
        match = re.match(r"^== (.+)$", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    missing = [s for s in SECTIONS if s not in sections]
    if missing:
        fail("missing sections: " + ", ".join(missing))
    return sections


def slack_figures(lines, label):
    text = "\n".join(lines)
    wns = re.search(r"^worst slack(?: max)? (\S+)", text, re.M)
    tns = re.search(r"^tns(?: max)? (\S+)", text, re.M)
    if not wns or not tns:
        fail(f"no worst slack or TNS in section '{label}'")
    return float(wns.group(1)), float(tns.group(1))


def unit_of(name):
    """Instance path down to the second u_ instance, or the top itself."""
    parts = [p for p in re.split(r"[./]", name.replace("\\", "")) if p]
    if len(parts) <= 1:
        return "(top)"
    units = []
    for part in parts[:-1]:
        units.append(part)
        if part.startswith("u_") and sum(p.startswith("u_") for p in units) == 2:
            break
    while units and not units[-1].startswith("u_"):
        units.pop()
    return ".".join(units) if units else "(top)"


def paths(lines, label):
    found = []
    current = {}
    for line in lines:
        start = re.match(r"^Startpoint: (\S+)", line)
        end = re.match(r"^Endpoint: (\S+)", line)
        slack = re.match(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", line)
        arrival = re.match(r"^\s*(-?[\d.]+)\s+data arrival time", line)
        if start:
            current = {"start": start.group(1)}
        elif end:
            current["end"] = end.group(1)
        elif arrival and "arrival" not in current:
            current["arrival"] = float(arrival.group(1))
        elif slack:
            if not {"start", "end", "arrival"} <= current.keys():
                fail("path without start, end or arrival")
            current["slack"] = float(slack.group(1))
            found.append(current)
            current = {}
    if not found:
        fail(f"no path in section '{label}'")
    return found


def print_paths(title, found):
    print()
    print(f"{title}, {min(PATH_COUNT, len(found))} of at most {PATH_COUNT}")
    print(f"{'Slack':>9} {'Arrival':>9}  {'Start unit':<30} {'End unit':<30} Start, end")
    for path in found[:PATH_COUNT]:
        print(f"{path['slack']:9.1f} {path['arrival']:9.1f}  {unit_of(path['start']):<30} "
              f"{unit_of(path['end']):<30} {path['start']}, {path['end']}")


def cells(lines):
    figures = {"macros": {}, "top": {}, "instances": {}}
    for line in lines:
        if not line.strip():
            continue
        match = re.match(r"^(cells|flops) (\d+)$", line)
        macro = re.match(r"^macro (\S+) (\d+)$", line)
        top = re.match(r"^top (cells|flops|macros) (\d+)$", line)
        instance = re.match(r"^instance (\S+) (\S+)$", line)
        if match:
            figures[match.group(1)] = int(match.group(2))
        elif macro:
            figures["macros"][macro.group(1)] = int(macro.group(2))
        elif top:
            figures["top"][top.group(1)] = int(top.group(2))
        elif instance:
            figures["instances"][instance.group(1)] = instance.group(2)
        else:
            fail(f"unread line in section 'cells': {line}")
    if "cells" not in figures or "flops" not in figures:
        fail("cell or flop count missing")
    if set(figures["top"]) != {"cells", "flops", "macros"}:
        fail("top-level cell, flop or macro count missing")
    return figures


def print_hierarchy(count):
    """Top level and the modules placed in it, which must add up to the whole."""
    top = count["top"]
    instances = count["instances"]
    total = {"cells": count["cells"], "flops": count["flops"],
             "macros": sum(count["macros"].values())}
    print(f"{'Part':<24} {'Count':>6} {'Cells':>12} {'Flops':>10} {'Macros':>7}")
    print(f"{'(top)':<24} {1:6d} {top['cells']:12d} {top['flops']:10d} {top['macros']:7d}")
    refs = sorted(set(instances.values()))
    if not refs:
        if top != total:
            fail("leaf cells outside the top level without any module instance")
        return
    if len(refs) > 1:
        fail("instances of more than one module: " + ", ".join(refs))
    placed = len(instances)
    each = {}
    for key in ("cells", "flops", "macros"):
        each[key], rest = divmod(total[key] - top[key], placed)
        if rest or each[key] < 0:
            fail(f"{key} below the top level do not split evenly over {placed} instances")
    print(f"{refs[0]:<24} {placed:6d} {each['cells']:12d} {each['flops']:10d} {each['macros']:7d}")
    print(f"{'Whole design':<24} {'':6} {total['cells']:12d} {total['flops']:10d} {total['macros']:7d}")


def main():
    if len(sys.argv) != 2:
        fail("usage: report.py STA_LOG")
    try:
        with open(sys.argv[1], encoding="utf-8") as handle:
            sections = split_sections(handle.read())
    except OSError as error:
        fail(str(error))

    wns, tns = slack_figures(sections["slack all"], "slack all")
    data_wns, data_tns = slack_figures(sections["slack without reset"],
                                       "slack without reset")
    worst = paths(sections["paths"], "paths")
    internal = paths(sections["register paths"], "register paths")
    count = cells(sections["cells"])

    macro_bits = 0
    for name, number in count["macros"].items():
        geometry = re.search(r"_(\d+)x(\d+)$", name)
        if not geometry:
            fail(f"macro without geometry in its name: {name}")
        macro_bits += number * int(geometry.group(1)) * int(geometry.group(2))
    flop_bits = count["flops"]
    total_bits = flop_bits + macro_bits

    print(f"WNS all endpoints        {wns:12.1f} ps")
    print(f"TNS all endpoints        {tns:12.1f} ps")
    print(f"WNS without reset paths  {data_wns:12.1f} ps")
    print(f"TNS without reset paths  {data_tns:12.1f} ps")
    print(f"Cells                    {count['cells']:12d}")
    print(f"Flops                    {count['flops']:12d}")
    print(f"Flop bits                {flop_bits:12d}")
    for name, number in sorted(count["macros"].items()):
        print(f"Macros {name:<17} {number:12d}")
    print(f"Macros                   {sum(count['macros'].values()):12d}")
    print(f"Macro bits, capacity     {macro_bits:12d}")
    if total_bits:
        print(f"Flop share of bits       {100.0 * flop_bits / total_bits:11.1f} %")
        print(f"Macro share of bits      {100.0 * macro_bits / total_bits:11.1f} %")
    print()
    print_hierarchy(count)
    print_paths("Worst paths without reset paths", worst)
    print_paths("Worst register-to-register paths", internal)


if __name__ == "__main__":
    main()
