#!/usr/bin/env python3
# =============================================================================
# mutants.py : Draw and run one-line RTL fault mutants
# =============================================================================
"""Usage:
  mutants.py draw COUNT [FILE ...]
                                 add COUNT rows to the table (existing rows are kept),
                                 drawn from the given RTL files or from all of them
  mutants.py run [UNIT|ID ...]   run the rows of the given units or ids (default: CI units)

The table dv/mutants/mutants.tsv holds one row per mutant: id, unit, class,
file, line, old text, new text, catching test, waiver reason and note. Each
mutant is applied to a copy of the tree under build/mutants/ and must make its
test fail. A row whose test is "dsec" is proved equivalent instead: Yosys
writes the unit before and after the fault as AIGER, and the dsec command of
yosys-abc must report the two networks equivalent. A build error, a wall-clock
time-out, an undecided proof or a line that is no longer found is reported and
never counted as a kill or a proof. MUTANTS_JOBS sets the rows run at once,
by default half the CPUs that nproc reports.
A mutant build starts from a copy of the model folder that its test runs
(make model-dir-TEST names it) where that folder is built, so that make
recompiles only the C++ files whose text the fault changed. The test writes
its log line by line, and a row is killed as soon as the log shows a line
starting with ERROR, since every testbench counts such a line as an error
that fails the test.
"""

import concurrent.futures
import os
import random
import re
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
CI_UNITS = "dv/mutants/ci_units.txt"
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test", "waiver", "note"]
SEED = 20261220
TIMEOUT = 1800
PROOF_TIMEOUT = 1200
MAX_WAIVERS = 2
PROOF_TEST = "dsec"
STDBUF_LIBRARIES = ["/usr/libexec/coreutils/libstdbuf.so", "/usr/lib/coreutils/libstdbuf.so"]

# Unit netlist for the equivalence proof: assertions left out, RAMs as flops
# (FORMAL keeps the wrappers' flop arrays instead of the macro tiles), every
# flop starting at zero as AIGER requires
PROOF_SCRIPT = ("read_slang -D SYNTHESIS -D FORMAL -f rtl/nwl_top.f --top {top}; "
                "prep -top {top} -flatten; memory_map; opt; async2sync; techmap; opt -fast; "
                "dffunmap; setundef -undriven -zero; setundef -init -zero; aigmap; opt_clean; "
                "write_aiger -zinit -map {name}.map {name}.aig")

# Fixed fault operators, tried in this order from a random start
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r">=", ">"),
    (r"(?<=\s)>(?=\s)", ">="),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[\w(])", ""),
    (r"~(?=[\w(])", ""),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|ptr|pointer|_en\b|enable|drop|gap|toggle|pending|"
    r"wait|busy|irq|sticky|status|full|empty|hit|action|exc|reject|commit|"
    r"rst|engine|select|write|read|req|accept|open|done|lane")

# Catching test of each unit's rows
UNIT_TEST = {
    "rx": "unit-rx",
    "wfifo": "unit-rx",
    "loc": "unit-extalu",
    "ext": "unit-extalu",
    "alu": "unit-extalu",
    "out": "unit-out",
    "rfifo": "unit-out",
    "disp": "unit-disp",
    "ucode": "unit-stage",
    "tcam": "unit-stage",
    "key": "unit-stage",
    "step": "unit-stage",
    "stage": "unit-stage",
    "cfg": "unit-cfg",
    "commit": "unit-cfg",
    "check": "unit-check",
    "secded": "unit-secded",
    "csum": "unit-csum",
    "cnt": "unit-cfg",
}


def unit_of(path):
    name = os.path.basename(path)[len("nwl_"):-len(".sv")]
    for unit in sorted(UNIT_TEST, key=len, reverse=True):
        if name == unit or name.startswith(unit + "_"):
            return unit
    return name


def read_table():
    if not os.path.exists(TABLE):
        return []
    rows = []
    with open(TABLE) as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults applied to a copy of the tree.\n")
        handle.write("# Drawn by scripts/mutants.py draw, except rows marked as placed rather than drawn; waiver reasons, notes and dsec proofs are written into the table.\n")
        handle.write("#" + "\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def candidates(only=()):
    files = [line.strip() for line in open("rtl/nwl_top.f") if line.strip()]
    if only:
        files = [path for path in files if path in only]
    found = []
    for path in files:
        base = os.path.basename(path)
        if base in ("nwl_pkg.sv", "nwl_ram_sp.sv", "nwl_ram_tp.sv", "nwl_top.sv"):
            continue
        in_assertions = False
        lines = open(path).read().split("\n")
        for number, text in enumerate(lines, start=1):
            # Only lines that are unique in their file, so a moved line is found again
            if sum(1 for other in lines if other.strip() == text.strip()) != 1:
                continue
            code = text.split("//")[0]
            if "ifndef SYNTHESIS" in code or re.search(r"\bassert\b|\bcover\b", code):
                in_assertions = True
            if in_assertions and "endif" in code:
                in_assertions = False
                continue
            if in_assertions or not code.strip():
                continue
            if re.match(r"\s*(input|output|logic|localparam|parameter|typedef|import|module|"
                        r"function|for\s*\(genvar)", code):
                continue
            if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                found.append((path, number, text.rstrip("\n"), kind))
    return found


def mutate(text, generator):
    code, _, comment = text.partition("//")
    start = generator.randrange(len(OPERATORS))
    for step in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        matches = list(re.finditer(pattern, code))
        if matches:
            match = matches[generator.randrange(len(matches))]
            new_code = code[:match.start()] + replacement + code[match.end():]
            return new_code + ("//" + comment if comment else "")
    return None


def draw(count, only=()):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    generator = random.Random(SEED + len(rows))
    pool = [item for item in candidates(only) if (item[0], str(item[1])) not in taken]
    # shuf draws the order of the pooled lines of all units
    listing = "\n".join(f"{path}:{number}" for path, number, _, _ in pool) + "\n"
    os.makedirs("build", exist_ok=True)
    source = os.path.join("build", "mutants_random_source")
    with open(source, "wb") as handle:
        handle.write(random.Random(SEED).randbytes(1 << 20))
    order = subprocess.run(["shuf", f"--random-source={source}"], input=listing,
                           capture_output=True, text=True, check=True).stdout.split()
    lookup = {f"{path}:{number}": (path, number, text, kind) for path, number, text, kind in pool}
    want = {"control": count // 2, "data": count - count // 2}
    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    for key in order:
        path, number, text, kind = lookup[key]
        if want[kind] == 0:
            continue
        new = mutate(text, generator)
        if new is None or new == text:
            continue
        unit = unit_of(path)
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "class": kind, "file": path,
                     "line": str(number), "old": text.strip(), "new": new.strip(),
                     "test": UNIT_TEST[unit], "waiver": "", "note": ""})
        next_id += 1
        want[kind] -= 1
        if not any(want.values()):
            break
    write_table(rows)
    print(f"mutants: table has {len(rows)} rows")


def apply_fault(row, work):
    """Write the fault into the copy; return the line used, or None if it is gone."""
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line has moved: accept exactly one match of the old text
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return index + 1


def netlist(work, top, name):
    script = PROOF_SCRIPT.format(top=top, name=name)
    with open(name + ".log", "w") as log:
        result = subprocess.run(["yosys", "-q", "-p", script], cwd=work, stdout=log,
                                stderr=subprocess.STDOUT, timeout=PROOF_TIMEOUT,
                                env=dict(os.environ, TMPDIR="/tmp"))
    return result.returncode == 0 and os.path.exists(name + ".aig")


def ports(name):
    return [text for text in open(name + ".map") if text.split()[0] in ("input", "output")]


def prove(row, work):
    top = os.path.basename(row["file"])[:-len(".sv")]
    proof = os.path.abspath(os.path.join("build", "mutants", row["id"] + "-proof"))
    shutil.rmtree(proof, ignore_errors=True)
    os.makedirs(proof)
    gold = os.path.join(proof, "gold")
    gate = os.path.join(proof, "gate")
    # The gold netlist is read from the unchanged tree, so both are written at once
    where = apply_fault(row, work)
    if where is None:
        return "LINE-GONE", ""
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pair:
            gold_done = pair.submit(netlist, ".", top, gold)
            gate_done = pair.submit(netlist, work, top, gate)
            gold_ok, gate_ok = gold_done.result(), gate_done.result()
        if not gold_ok:
            return "NO-BUILD", f"gold netlist failed, see {gold}.log"
        if not gate_ok:
            return "NO-BUILD", f"gate netlist failed, see {gate}.log"
        if ports(gold) != ports(gate):
            return "NO-BUILD", "gold and gate ports differ"
        result = subprocess.run(["yosys-abc", "-c", f"dsec {gold}.aig {gate}.aig"],
                                capture_output=True, text=True, timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", ""
    open(os.path.join(proof, "dsec.log"), "w").write(result.stdout + result.stderr)
    if result.returncode == 0 and "Networks are equivalent" in result.stdout:
        return "PROVED", f"line {where}"
    if "NOT EQUIVALENT" in result.stdout.upper():
        return "SURVIVED", "dsec found a difference"
    return "UNDECIDED", result.stdout[-500:]


SEEDS = {}


def model_folder(test):
    """Build folder of the model that TEST runs, relative to the tree, if it is built."""
    if test not in SEEDS:
        result = subprocess.run(["make", "--no-print-directory", "-s", "BUILD=build",
                                 f"model-dir-{test}"], capture_output=True, text=True)
        folder = os.path.normpath(result.stdout.strip()) if result.returncode == 0 else ""
        SEEDS[test] = folder if folder and os.path.isdir(folder) else None
    return SEEDS[test]


def run_one(row):
    work = os.path.join("build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    if row["test"] == PROOF_TEST:
        verdict, detail = prove(row, work)
        shutil.rmtree(work, ignore_errors=True)
        return row, verdict, detail
    where = apply_fault(row, work)
    if where is None:
        return row, "LINE-GONE", ""
    # Start from the model build of the unchanged tree where there is one: the
    # build recompiles only the C++ files whose text the fault changed. Test
    # logs are left behind, as the test phase may be writing them.
    seed = model_folder(row["test"])
    if seed:
        shutil.copytree(seed, os.path.join(work, seed), symlinks=True,
                        ignore=shutil.ignore_patterns("*.log"))
    # The row's test runs until it passes, fails or logs its first ERROR
    # line: every testbench counts such a line as an error that fails the
    # test, so the rest of the run cannot change the verdict
    output_path = os.path.join(work, "make.out")
    log = test_log(work, row["test"])
    start = time.monotonic()
    with open(output_path, "w") as output_file:
        process = subprocess.Popen(["make", "--no-print-directory", "-C", work, row["test"],
                                    "BUILD=build", "NPROC=2", "TOP_NPROC=2"],
                                   stdout=output_file, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=line_buffered())
        watch = LogWatch(log)
        while process.poll() is None:
            if watch.first_error():
                stop(process)
                shutil.rmtree(work, ignore_errors=True)
                return row, "KILLED", ""
            if time.monotonic() - start > TIMEOUT:
                stop(process)
                return row, "TIMEOUT", ""
            time.sleep(1)
    output = open(output_path, errors="replace").read()
    shutil.rmtree(work, ignore_errors=True)
    if f"PASS {row['test']}" in output:
        return row, "SURVIVED", ""
    if f"FAIL {row['test']}" in output:
        return row, "KILLED", ""
    return row, "NO-BUILD", output[-2000:]


def line_buffered():
    """Environment in which the test writes its log line by line (coreutils
    stdbuf), so that its first ERROR line is seen when it is printed."""
    env = dict(os.environ)
    for library in STDBUF_LIBRARIES:
        if os.path.exists(library):
            env["LD_PRELOAD"] = " ".join(filter(None, [env.get("LD_PRELOAD"), library]))
            env["_STDBUF_O"] = "L"
            break
    return env


def test_log(work, test):
    """Log that the make target TEST writes in the copy WORK (plain builds)."""
    if test.startswith("top-"):
        return os.path.join(work, "build", "top", test[len("top-"):] + ".log")
    return os.path.join(work, "build", test, "run.log")


class LogWatch:
    """Reads a growing log and tells whether a line starting with ERROR has come."""

    def __init__(self, path):
        self.path = path
        self.offset = 0
        self.partial = b""

    def first_error(self):
        try:
            with open(self.path, "rb") as handle:
                handle.seek(self.offset)
                chunk = handle.read()
        except OSError:
            return False
        self.offset += len(chunk)
        lines = (self.partial + chunk).split(b"\n")
        self.partial = lines.pop()
        return any(line.startswith(b"ERROR") for line in lines)


def stop(process):
    """End the make of a row and everything it started."""
    try:
        os.killpg(process.pid, 9)
    except ProcessLookupError:
        pass
    process.wait()


def timed(row):
    start = time.monotonic()
    row, verdict, detail = run_one(row)
    return row, verdict, detail, round(time.monotonic() - start)


def run(units):
    rows = read_table()
    if not rows:
        print("mutants: no table")
        return 1
    if not units:
        units = [line.split("#")[0].strip() for line in open(CI_UNITS)]
        units = [unit for unit in units if unit]
    selected = [row for row in rows if row["unit"] in units or row["id"] in units]
    print(f"mutants: {len(selected)} of {len(rows)} rows for {' '.join(units)}")
    waivers = [row for row in rows if row["waiver"]]
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waived rows, at most {MAX_WAIVERS} allowed")
        return 1
    # Half the CPUs this process may run on, as nproc reports them
    jobs = int(os.environ.get("MUTANTS_JOBS", max(1, len(os.sched_getaffinity(0)) // 2)))
    tally = {"KILLED": 0, "PROVED": 0, "waived": 0, "failed": 0}
    # Rows with a top-level test first, as they take longest;
    # results in table order
    order = sorted(selected, key=lambda row: not row["test"].startswith("top-"))
    for test in sorted({row["test"] for row in order if row["test"] != PROOF_TEST}):
        model_folder(test)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {row["id"]: pool.submit(timed, row) for row in order}
        for row, verdict, detail, seconds in (futures[row["id"]].result() for row in selected):
            note = ""
            if verdict in ("KILLED", "PROVED"):
                tally[verdict] += 1
            elif verdict == "SURVIVED" and row["waiver"]:
                tally["waived"] += 1
                note = f"\twaived: {row['waiver']}"
            else:
                tally["failed"] += 1
            print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\t{seconds} s{note}")
            if detail:
                print(f"  {detail}")
    print(f"mutants: {tally['KILLED']} killed, {tally['PROVED']} proved equivalent, "
          f"{tally['waived']} waived, {tally['failed']} failed")
    return 1 if tally["failed"] else 0


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "draw":
        draw(int(sys.argv[2]), tuple(sys.argv[3:]))
        return 0
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        return run(sys.argv[2:])
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
