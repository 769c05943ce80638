#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "class", "waiver"]
MAX_WAIVERS = 2
RESULT_LINE = re.compile(r"^([A-Za-z]+: )?[1-9][0-9]* passed, 0 failed$", re.MULTILINE)


def read_table(path):
    if not path.is_file():
        sys.exit(f"mutants: no table {path} (dv/mutants/draw.py --draw writes it)")
    lines = path.read_text().rstrip("\n").split("\n")
    header = lines[0].split("\t")
    if header != COLUMNS:
        sys.exit(f"mutants: {path} has columns {header}, expected {COLUMNS}")
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: {path}:{number} has {len(fields)} columns")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


# COPY AND CHANGE
def make_copy(root, work):
    """Copy rtl/ and dv/ so that every relative path of the file lists and
    of the testbench's +root resolves inside the copy."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    shutil.copytree(root / "rtl", work / "rtl", ignore=ignore)
    shutil.copytree(root / "dv", work / "dv", ignore=ignore)


def apply_fault(work, row):
    path = work / row["file"]
    if not path.is_file():
        return f"no file {row['file']}"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if number < 1 or number > len(lines):
        return f"no line {number}"
    found = lines[number - 1].count(row["old"])
    if found != 1:
        elsewhere = [n for n, text in enumerate(lines, start=1) if row["old"] in text]
        hint = f", text now on line {elsewhere[0]}" if len(elsewhere) == 1 else ""
        return f"old text found {found} times on its line{hint}"
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"])
    path.write_text("\n".join(lines))
    return None


# BUILD AND RUN
def run_test(work, test, args):
    """Build and run one test the way the Makefile's test target does.
    Returns (verdict, detail) with verdict pass, fail or unbuilt."""
    name, _, only = test.partition("/")
    test_dir = work / ("dv/tb" if name == "top" else f"dv/unit/{name}")
    if not (test_dir / "files.f").is_file():
        return "unbuilt", f"no test {test_dir.relative_to(work)}"
    out = work / "test"
    out.mkdir(exist_ok=True)

    # Lint warnings on the changed line must not stop the build, because
    # a fault that only warns is still a fault for the test to find.
    build = [
        "verilator", "--binary", "--timing", "--assert", "--x-assign", "unique", "--x-initial",
        "unique", "-Wno-fatal", "-j",
        str(args.vjobs), "-Mdir",
        str(out / "obj"), "-o", "sim", "-F",
        str(test_dir / "files.f"), "--top-module", f"tb_{name}"
    ]
    with open(out / "build.log", "w") as log:
        if subprocess.run(build, stdout=log, stderr=subprocess.STDOUT).returncode:
            error = re.search(r"^%Error.*$", (out / "build.log").read_text(errors="replace"),
                              re.MULTILINE)
            return "unbuilt", f"{error.group(0) if error else 'build failed'}, {out / 'build.log'}"

    prep = test_dir / "prep"
    if prep.is_file() and os.access(prep, os.X_OK):
        with open(out / "prep.log", "w") as log:
            if subprocess.run([str(prep), str(out)], stdout=log, stderr=subprocess.STDOUT).returncode:
                return "unbuilt", f"prep failed, {out / 'prep.log'}"

    runs = [(name, [])]
    if (test_dir / "runs").is_file():
        runs = []
        for line in (test_dir / "runs").read_text().split("\n"):
            if line.strip() and not line.lstrip().startswith("#"):
                run, *plusargs = line.split()
                runs.append((run, plusargs))
    if only:
        runs = [r for r in runs if r[0] == only]
        if not runs:
            return "unbuilt", f"no run {only} in {test_dir.relative_to(work)}/runs"

    for run, plusargs in runs:
        command = [
            "timeout",
            str(args.timeout), "obj/sim", "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}",
            f"+root={work}"
        ] + plusargs
        log_path = out / f"{run}.log"
        with open(log_path, "w") as log:
            code = subprocess.run(command, cwd=out, stdout=log, stderr=subprocess.STDOUT).returncode
        text = log_path.read_text(errors="replace")
        if code or not RESULT_LINE.search(text):
            return "fail", f"{run}: {failure(text, code)}, {log_path}"
    return "pass", f"{len(runs)} runs"


def failure(text, code):
    """The first sign of failure in a run's log."""
    if code == 124:
        return "timeout"
    assertion = re.search(r"Assertion failed in (\S+?):", text)
    if assertion:
        return f"assertion {assertion.group(1).split('.')[-1]}"
    counts = re.findall(r"^(?:[A-Za-z]+: )?\d+ passed, \d+ failed$", text, re.MULTILINE)
    if counts:
        return counts[-1]
    return f"exit {code}"


def clean(work):
    shutil.rmtree(work / "test" / "obj", ignore_errors=True)


# ROWS
def baseline_dir(test, args):
    return args.build / "base" / test.replace("/", "-")


def baseline(test, args):
    work = baseline_dir(test, args)
    start = time.time()
    make_copy(args.root, work)
    verdict, detail = run_test(work, test, args)
    clean(work)
    return test, verdict, detail, time.time() - start


def mutant(row, args, base):
    start = time.time()
    where = f"{row['file']}:{row['line']}"
    test_verdict, test_detail = base[row["test"]]
    if test_verdict != "pass":
        return row, "no baseline", f"{row['test']} fails unchanged: {test_detail}", 0.0

    work = args.build / row["id"]
    make_copy(args.root, work)

    # Start from what the baseline's prep made, which depends on dv/ alone
    base_out = baseline_dir(row["test"], args) / "test"
    if base_out.is_dir():
        shutil.copytree(base_out, work / "test", ignore=shutil.ignore_patterns("obj", "*.log"))

    problem = apply_fault(work, row)
    if problem:
        return row, "not applied", problem, time.time() - start

    verdict, detail = run_test(work, row["test"], args)
    clean(work)
    if verdict == "fail":
        outcome = "killed"
    elif verdict == "pass":
        outcome = "waived" if row["waiver"] else "survived"
        detail = row["waiver"] or detail
    else:
        outcome = "not built"
    return row, outcome, detail, time.time() - start


def main():
    parser = argparse.ArgumentParser(description="Run every row of the mutant table.")
    parser.add_argument("select", nargs="*", help="row ids or unit names to run (all by default)")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "table.tsv")
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--build", type=Path, default=Path("build"))
    parser.add_argument("--jobs", type=int, default=2, help="rows run side by side")
    parser.add_argument("--vjobs", type=int, default=2, help="Verilator build jobs per row")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()
    args.root = args.root.resolve()
    args.build = (args.build / "mutants").resolve()

    rows = read_table(args.table)
    if len({row["id"] for row in rows}) != len(rows):
        sys.exit(f"mutants: {args.table} repeats an id")
    if args.select:
        rows = [row for row in rows if row["id"] in args.select or row["unit"] in args.select]
    failed = 0
    waivers = sum(bool(row["waiver"]) for row in read_table(args.table))
    if waivers > MAX_WAIVERS:
        print(f"table: {waivers} waivers, at most {MAX_WAIVERS} allowed")
        failed += 1

    # Every test first passes unchanged, or its rows prove nothing
    tests = sorted({row["test"] for row in rows})
    width = max([len(test) for test in tests] + [8])
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base = {}
        for test, verdict, detail, seconds in pool.map(lambda t: baseline(t, args), tests):
            base[test] = (verdict, detail)
            print(f"{'base':6}{verdict:13}{test:{width}}  {seconds:4.0f} s  {detail}", flush=True)

        passed = 0
        for row, outcome, detail, seconds in pool.map(lambda r: mutant(r, args, base), rows):
            where = f"{row['file']}:{row['line']}"
            print(f"{row['id']:6}{outcome:13}{row['test']:{width}}  {seconds:4.0f} s  {where}  "
                  f"{detail}",
                  flush=True)
            if outcome in ("killed", "waived"):
                passed += 1
            else:
                failed += 1

    print(f"{passed} passed, {failed} failed")
    sys.exit(0 if failed == 0 and passed > 0 else 1)


if __name__ == "__main__":
    main()
