#!/usr/bin/env python3
# =============================================================================
# coverage.py : RTL line and branch coverage of all tests
# =============================================================================
# Usage: scripts/coverage.py --manifest FILE --out DIR [--jobs N] [--threshold P]
# The manifest is written by dv/coverage.mk from the test registrations.

import argparse
import fnmatch
import math
import os
import re
import subprocess
import sys
import threading
import time
from pathlib import Path

# Verilator point comments that name one arm of an if, case or ?: operator
ARM_COMMENTS = {"if", "else", "elsif", "case", "default", "cond_then", "cond_else"}
CODE_TYPES = {"line", "branch"}
TOP_NAME = "top"
BUILD_TIMEOUT = 2400
RUN_TIMEOUT = 1200
SHOW_LINES = 40
SHOW_ARMS = 20


# =============================================================================
# Manifest
# =============================================================================
def read_manifest(path):
    values = {}
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip():
            continue
        key, sep, value = raw.partition("=")
        if not sep:
            raise ValueError(f"{path}:{number}: no '=' in manifest line")
        values[key.strip()] = value.split()
    return values


def strip_jobs(flags):
    kept = []
    skip = False
    for flag in flags:
        if skip:
            skip = False
        elif flag == "-j":
            skip = True
        else:
            kept.append(flag)
    return kept


# =============================================================================
# Build and run tasks
# =============================================================================
class Task:
    def __init__(self, name, cost, deps, action):
        self.name = name
        self.cost = cost
        self.deps = deps
        self.action = action
        self.state = "wait"
        self.note = ""


def schedule(tasks, slots):
    lock = threading.Condition()
    free = [slots]

    def worker(task):
        try:
            ok, note = task.action()
        except Exception as error:  # a crash of the action is a failure
            ok, note = False, f"{type(error).__name__}: {error}"
        with lock:
            task.state = "ok" if ok else "fail"
            task.note = note
            free[0] += task.cost
            print(f"{'DONE' if ok else 'FAIL'} {task.name} {note}", flush=True)
            lock.notify_all()

    with lock:
        while any(task.state in ("wait", "run") for task in tasks):
            for task in tasks:
                if task.state != "wait":
                    continue
                if any(dep.state in ("fail", "skip") for dep in task.deps):
                    task.state = "skip"
                    task.note = "not run, a build it needs failed"
                    print(f"SKIP {task.name} {task.note}", flush=True)
                    continue
                if all(dep.state == "ok" for dep in task.deps) and task.cost <= free[0]:
                    free[0] -= task.cost
                    task.state = "run"
                    threading.Thread(target=worker, args=(task,), daemon=True).start()
            lock.wait(timeout=5)


def newest_mtime(paths):
    return max(os.path.getmtime(path) for path in paths)


def build_action(directory, command, stamp_command, binary, sources):
    def action():
        directory.mkdir(parents=True, exist_ok=True)
        stamp = directory / "build.cmd"
        missing = [path for path in sources if not os.path.exists(path)]
        if missing:
            return False, f"missing source {' '.join(missing)}"
        if (binary.exists() and stamp.exists() and stamp.read_text() == stamp_command
                and os.path.getmtime(binary) > newest_mtime(sources)):
            return True, "up to date"
        if stamp.exists():
            stamp.unlink()
        start = time.time()
        with open(directory / "build.log", "w") as log:
            try:
                result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                        timeout=BUILD_TIMEOUT)
            except subprocess.TimeoutExpired:
                return False, f"timed out after {BUILD_TIMEOUT} s"
        if result.returncode != 0 or not binary.exists():
            return False, f"exit {result.returncode}, see {directory / 'build.log'}"
        stamp.write_text(stamp_command)
        return True, f"{time.time() - start:.0f} s"

    return action


def run_action(command, log_path, dat_path):
    def action():
        if dat_path.exists():
            dat_path.unlink()
        start = time.time()
        with open(log_path, "w") as log:
            try:
                result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                        timeout=RUN_TIMEOUT)
            except subprocess.TimeoutExpired:
                return False, f"timed out after {RUN_TIMEOUT} s"
        text = Path(log_path).read_text(errors="replace")
        passed = re.search(r"^TEST PASSED", text, re.MULTILINE) is not None
        problems = []
        if result.returncode != 0:
            problems.append(f"exit {result.returncode}")
        if not passed:
            problems.append("no TEST PASSED")
        if not dat_path.exists():
            problems.append("no coverage data")
        if problems:
            return False, f"{', '.join(problems)}, see {log_path}"
        return True, f"{time.time() - start:.0f} s"

    return action


def make_tasks(manifest, out, jobs):
    verilator = manifest["verilator"][0]
    flags = strip_jobs(manifest["vsim_flags"])
    run_flags = manifest["vsim_run"]
    cov_flags = manifest["cov_flags"]
    dat_dir = out / "dat"
    log_dir = out / "logs"
    dat_dir.mkdir(parents=True, exist_ok=True)
    log_dir.mkdir(parents=True, exist_ok=True)
    tasks = []
    runs = []

    def build_task(name, top, extra, sources, deps, cost):
        directory = out / name
        binary = directory / f"V{top}"
        tail = [top] + extra + ["-Mdir", str(directory)] + sources
        command = [verilator, "-j", str(cost)] + cov_flags + flags + tail
        stamp_command = " ".join([verilator] + cov_flags + flags + tail)
        inputs = [path for path in sources + deps if not path.startswith("-")]
        return Task(f"build-{name}", cost, [],
                    build_action(directory, command, stamp_command, binary, inputs)), binary

    def run_task(name, binary, build, args):
        dat = dat_dir / f"{name}.dat"
        command = [str(binary)] + run_flags + args + [f"+verilator+coverage+file+{dat}"]
        runs.append((name, dat))
        return Task(name, 1, [build], run_action(command, log_dir / f"{name}.log", dat))

    # Top-level testbench, built once for every top test
    top_build, top_binary = build_task(TOP_NAME, manifest["top.module"][0],
                                       manifest.get("top.flags", []), manifest["top.src"],
                                       manifest.get("top.deps", []), min(2, jobs))
    tasks.append(top_build)

    # Unit testbenches, shared where top, sources and flags agree
    unit_builds = {}
    unit_runs = []
    unit_names = sorted(manifest.get("unit.tests", []),
                        key=lambda name: -len(manifest[f"unit.{name}.src"]))
    for name in unit_names:
        top = manifest[f"unit.{name}.top"][0]
        sources = manifest[f"unit.{name}.src"]
        extra = manifest.get(f"unit.{name}.flags", [])
        key = (top, tuple(sources), tuple(extra))
        if key not in unit_builds:
            unit_builds[key] = build_task(f"unit-{name}", top, extra, sources,
                                          manifest.get(f"unit.{name}.deps", []), 1)
            tasks.append(unit_builds[key][0])
        build, binary = unit_builds[key]
        unit_runs.append(run_task(f"unit-{name}", binary, build,
                                  manifest.get(f"unit.{name}.args", [])))

    # Longest top tests first
    top_names = manifest.get("top.tests", [])
    ordered = sorted(top_names, key=lambda name: 0 if name.startswith("linerate") else 1)
    top_runs = [
        run_task(f"top-{name}", top_binary, top_build,
                 [f"+TEST={name}"] + manifest.get(f"top.{name}.args", [])) for name in ordered
    ]
    return tasks + unit_runs + top_runs, runs


# =============================================================================
# Coverage data
# =============================================================================
def parse_dat(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not raw or raw.startswith("#"):
            continue
        match = pattern.match(raw)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed coverage line")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            key, sep, value = item.partition("\x02")
            if not sep:
                raise ValueError(f"{path}:{number}: unparsed coverage key '{item}'")
            fields[key] = value
        for key in ("f", "l", "t", "o"):
            if key not in fields:
                raise ValueError(f"{path}:{number}: coverage point without '{key}'")
        points.append((fields, int(match.group(2)), raw))
    return points


def expand_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def code_points(points, rtl_files):
    merged = {}
    for fields, count, _ in points:
        path = os.path.normpath(fields["f"])
        if path not in rtl_files or fields["t"] not in CODE_TYPES:
            continue
        key = (path, int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"])
        entry = merged.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] += count
        entry["lines"] |= expand_lines(fields.get("S", ""))
    return merged


# =============================================================================
# Waivers
# =============================================================================
def directive_regions(text, macro):
    regions = []
    stack = []
    for number, line in enumerate(text.splitlines(), 1):
        word = line.strip().split()
        if not word:
            continue
        if word[0] in ("`ifdef", "`ifndef"):
            stack.append((number, word[0] == "`ifndef" and len(word) > 1 and word[1] == macro))
        elif word[0] in ("`else", "`elsif") and stack:
            start, active = stack[-1]
            if active:
                regions.append((start, number))
            stack[-1] = (number, False)
        elif word[0] == "`endif" and stack:
            start, active = stack.pop()
            if active:
                regions.append((start, number))
    return regions


def function_regions(text, pattern):
    regions = []
    start = None
    header = re.compile(r"^\s*function\b.*?(\w+)\s*\(")
    for number, line in enumerate(text.splitlines(), 1):
        match = header.match(line)
        if match and start is None and fnmatch.fnmatch(match.group(1), pattern):
            start = number
        elif start is not None and re.match(r"^\s*endfunction\b", line):
            regions.append((start, number))
            start = None
    return regions


def read_waivers(path, rtl_files):
    waivers = []
    errors = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 3)
        if len(words) < 4 or words[1] not in ("ifndef", "function", "lines"):
            errors.append(f"{path}:{number}: expected FILES KIND ARGUMENT REASON")
            continue
        files, kind, argument, reason = words
        matched = sorted(name for name in rtl_files if fnmatch.fnmatch(name, files))
        regions = {}
        for name in matched:
            text = Path(name).read_text()
            if kind == "ifndef":
                found = directive_regions(text, argument)
            elif kind == "function":
                found = function_regions(text, argument)
            else:
                first, _, last = argument.partition("-")
                if not (first.isdigit() and last.isdigit()):
                    errors.append(f"{path}:{number}: line range must be FIRST-LAST")
                    break
                found = [(int(first), int(last))]
            if found:
                regions[name] = found
        waivers.append({"text": f"{files} {kind} {argument}", "reason": reason,
                        "regions": regions, "lines": 0, "arms": 0})
    return waivers, errors


def waiver_for(waivers, path, line):
    for waiver in waivers:
        for first, last in waiver["regions"].get(path, []):
            if first <= line <= last:
                return waiver
    return None


# =============================================================================
# Scoring
# =============================================================================
def floor_percent(hit, total):
    if total == 0:
        return "-"
    return f"{math.floor(1000.0 * hit / total) / 10:.1f}"


def meets(hit, total, threshold):
    return total > 0 and hit * 100 >= threshold * total


def score(merged, rtl_order, waivers):
    per_file = {name: {"lines": {}, "arms": [], "waived_lines": 0, "waived_arms": 0}
                for name in rtl_order}
    for (path, line, column, kind, comment), entry in sorted(merged.items()):
        record = per_file[path]
        for number in entry["lines"]:
            hit = record["lines"].get(number, False)
            record["lines"][number] = hit or entry["count"] > 0
        if comment in ARM_COMMENTS:
            record["arms"].append((line, column, comment, entry["count"]))

    # Waived lines and arms leave the figure but are counted by waiver
    for path, record in per_file.items():
        for number in sorted(record["lines"]):
            waiver = waiver_for(waivers, path, number)
            if waiver:
                waiver["lines"] += 1
                record["waived_lines"] += 1
                del record["lines"][number]
        kept = []
        for arm in record["arms"]:
            waiver = waiver_for(waivers, path, arm[0])
            if waiver:
                waiver["arms"] += 1
                record["waived_arms"] += 1
            else:
                kept.append(arm)
        record["arms"] = kept
    return per_file


def uncovered_ranges(numbers):
    ranges = []
    for number in sorted(numbers):
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return [f"{first}" if first == last else f"{first}-{last}" for first, last in ranges]


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--manifest", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--rescore", action="store_true",
                        help="score the coverage data of the last run without building or running")
    options = parser.parse_args()

    out = Path(options.out)
    failures = []
    manifest = read_manifest(options.manifest)
    rtl_order = [os.path.normpath(name) for name in Path(manifest["rtl_f"][0]).read_text().split()]
    rtl_files = set(rtl_order)

    # Build and run
    tasks, runs = make_tasks(manifest, out, max(1, options.jobs))
    status = out / "status.txt"
    if options.rescore:
        # Failures of the last run still count
        print("Rescoring the data of the last run, nothing is built or run", flush=True)
        states = {}
        if status.exists():
            for line in status.read_text().splitlines():
                name, state, note = (line.split(None, 2) + ["", ""])[:3]
                states[name] = state
                if state != "ok":
                    failures.append(f"{name}: {note}")
        for task in tasks:
            if task.name not in states:
                failures.append(f"{task.name}: no result from the last run")
                states[task.name] = "fail"
    else:
        if status.exists():
            status.unlink()
        start = time.time()
        schedule(tasks, max(2, options.jobs))
        print(f"builds and runs took {time.time() - start:.0f} s", flush=True)
        for task in tasks:
            if task.state != "ok":
                failures.append(f"{task.name}: {task.note}")
        states = {task.name: task.state for task in tasks}
        status.write_text("".join(f"{task.name} {task.state} {task.note}\n" for task in tasks))
    dats = [dat for _, dat in runs if dat.exists()]
    for name, dat in runs:
        if not dat.exists() and states[name] == "ok":
            failures.append(f"{name}: coverage data {dat} missing")

    # Merge, annotate
    merged_dat = out / "merged.dat"
    rtl_dat = out / "rtl.dat"
    annotate_dir = out / "annotate"
    points = []
    if dats:
        if merged_dat.exists():
            merged_dat.unlink()
        result = subprocess.run(["verilator_coverage", "--write", str(merged_dat)] +
                                [str(dat) for dat in dats], capture_output=True, text=True)
        if result.returncode != 0 or not merged_dat.exists():
            failures.append(f"verilator_coverage merge failed: {result.stderr.strip()}")
        else:
            points = parse_dat(merged_dat)
    else:
        failures.append("no coverage data at all")

    rtl_points = [raw for fields, _, raw in points
                  if os.path.normpath(fields["f"]) in rtl_files]
    rtl_dat.write_text("# SystemC::Coverage-3\n" + "".join(raw + "\n" for raw in rtl_points))
    if rtl_points:
        result = subprocess.run(["verilator_coverage", "--annotate", str(annotate_dir),
                                 "--annotate-all", "--annotate-points", str(rtl_dat)],
                                capture_output=True, text=True)
        if result.returncode != 0:
            failures.append(f"verilator_coverage annotate failed: {result.stderr.strip()}")

    # Score
    waivers, waiver_errors = read_waivers(options.waivers, rtl_files)
    failures += waiver_errors
    per_file = score(code_points(points, rtl_files), rtl_order, waivers)
    user_points = [(fields, count) for fields, count, _ in points
                   if os.path.normpath(fields["f"]) in rtl_files and fields["t"] == "user"]

    report = []
    report.append("Counting")
    report.append("  Points of Verilator types 'line' and 'branch' in the files of "
                  f"{manifest['rtl_f'][0]}, summed over instances and tests.")
    report.append("  Line: a source line named by the line set (S) of any point. It is hit "
                  "when a point naming it has a nonzero count.")
    report.append("  Branch: a point whose comment is an arm kind "
                  f"({', '.join(sorted(ARM_COMMENTS))}), one per arm at each source location, "
                  "hit when its count is nonzero. An else arm with no statement counts too.")
    report.append("  Code in generate branches that is not elaborated has no points, and "
                  "functions of nwl_pkg carry none either.")
    report.append("")
    report.append(f"Data from {len(dats)} of {len(runs)} runs"
                  + (" (rescored, runs not repeated)" if options.rescore else ""))
    missing = [name for name, dat in runs if not dat.exists()]
    if missing:
        report.append(f"  No data from: {' '.join(missing)}")
    report.append("")
    header = f"{'File':<24} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6} {'Waived':>11}"
    table = [header, "-" * len(header)]
    total = {"line_hit": 0, "line_all": 0, "arm_hit": 0, "arm_all": 0}
    uncovered_lines = []
    uncovered_arms = []
    for name in rtl_order:
        record = per_file[name]
        line_all = len(record["lines"])
        line_hit = sum(1 for hit in record["lines"].values() if hit)
        arm_all = len(record["arms"])
        arm_hit = sum(1 for arm in record["arms"] if arm[3] > 0)
        total["line_hit"] += line_hit
        total["line_all"] += line_all
        total["arm_hit"] += arm_hit
        total["arm_all"] += arm_all
        missed = [number for number, hit in record["lines"].items() if not hit]
        uncovered_lines.append((name, missed))
        uncovered_arms += [(name, arm) for arm in record["arms"] if arm[3] == 0]
        table.append(f"{name:<24} {f'{line_hit}/{line_all}':>13} "
                     f"{floor_percent(line_hit, line_all):>6} {f'{arm_hit}/{arm_all}':>13} "
                     f"{floor_percent(arm_hit, arm_all):>6} "
                     f"{record['waived_lines']:>5}/{record['waived_arms']:<5}")
    table.append("-" * len(header))
    line_text = f"{total['line_hit']}/{total['line_all']}"
    arm_text = f"{total['arm_hit']}/{total['arm_all']}"
    table.append(f"{'Total':<24} {line_text:>13} "
                 f"{floor_percent(total['line_hit'], total['line_all']):>6} {arm_text:>13} "
                 f"{floor_percent(total['arm_hit'], total['arm_all']):>6}")
    report += table
    report.append("")
    report.append("Waived is lines/arms removed by dv/coverage_waivers.txt. Percentages are "
                  "rounded down.")
    report.append(f"User cover points in the RTL: "
                  f"{sum(1 for _, count in user_points if count > 0)}/{len(user_points)} hit")
    report.append("")
    report.append("Waivers")
    for waiver in waivers:
        report.append(f"  {waiver['text']}: {waiver['lines']} lines, {waiver['arms']} arms "
                      f"({waiver['reason']})")
        if waiver["lines"] == 0 and waiver["arms"] == 0:
            report.append("    matches no point not already waived above")

    # Verdict
    lines_ok = meets(total["line_hit"], total["line_all"], options.threshold)
    arms_ok = meets(total["arm_hit"], total["arm_all"], options.threshold)
    if not lines_ok:
        failures.append(f"line coverage below {options.threshold:g}%")
    if not arms_ok:
        failures.append(f"branch coverage below {options.threshold:g}%")

    # Uncovered, files with most misses first
    uncovered_lines.sort(key=lambda item: -len(item[1]))
    flat = [f"{name}:{number}" for name, missed in uncovered_lines for number in sorted(missed)]
    arms = [f"{name}:{arm[0]} ({arm[2]})" for name, arm in uncovered_arms]
    full = list(report)
    full.append("")
    full.append("Uncovered lines")
    for name, missed in uncovered_lines:
        if missed:
            full.append(f"  {name}: {', '.join(uncovered_ranges(missed))}")
    full.append("")
    full.append("Uncovered branch arms")
    full += [f"  {text}" for text in arms]
    full.append("")
    full.append("Failures")
    full += [f"  {text}" for text in failures] or ["  none"]
    full.append("")
    full.append("PASS coverage" if not failures else "FAIL coverage")
    (out / "summary.txt").write_text("\n".join(full) + "\n")

    print()
    print("\n".join(report))
    print(f"Annotated sources in {annotate_dir}, summary in {out / 'summary.txt'}")
    if failures:
        print()
        for text in failures:
            print(f"  {text}")
        if flat:
            print(f"Top uncovered lines ({min(len(flat), SHOW_LINES)} of {len(flat)}):")
            for text in flat[:SHOW_LINES]:
                print(f"  {text}")
        if arms:
            print(f"Uncovered branch arms ({min(len(arms), SHOW_ARMS)} of {len(arms)}):")
            for text in arms[:SHOW_ARMS]:
                print(f"  {text}")
        print("FAIL coverage")
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
