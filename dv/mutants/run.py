#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import draw  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
LINE_COLUMNS = draw.LINE_COLUMNS
MAX_WAIVERS = 2
LIVE_ROWS = 30
TIMES_LOCK = threading.Lock()
RESULT_LINE = re.compile(r"^([A-Za-z]+: )?[1-9][0-9]* passed, 0 failed$", re.MULTILINE)


def known_runs(root):
    """Runs that dv/known_issues.txt names. make test does not fail on them,
    so they are left out of every baseline and every mutant run alike."""
    path = root / "dv" / "known_issues.txt"
    if not path.is_file():
        return set()
    return {line.split()[0] for line in path.read_text().split("\n") if line.strip()}

# Outcomes that pass, that take the row out of the table, and that fail
ACCEPTED = ("killed", "equivalent", "waived")
DROPPED = ("not built", "text gone")


def read_tsv(path, columns):
    lines = path.read_text().rstrip("\n").split("\n")
    header = lines[0].split("\t")
    if header != columns:
        sys.exit(f"mutants: {path} has columns {header}, expected {columns}")
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split("\t")
        if len(fields) != len(columns):
            sys.exit(f"mutants: {path}:{number} has {len(fields)} columns")
        rows.append(dict(zip(columns, fields)))
    return rows


# COPY
def make_copy(root, work):
    """Copy rtl/ and dv/ so that every relative path of the file lists and
    of the testbench's +root resolves inside the copy."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    shutil.copytree(root / "rtl", work / "rtl", ignore=ignore)
    shutil.copytree(root / "dv", work / "dv", ignore=ignore)


# FINDING THE LINE
Unplaced = draw.Unplaced


def place(root, row, drawn):
    """Returns (file, line number, note) for the row's drawn line."""
    path, number = draw.locate(root, row, drawn)
    recorded = f"{row['file']}:{row['line']}"
    note = "" if f"{path}:{number}" == recorded else f"moved from {recorded}"
    return path, number, note


def apply_fault(work, path, number, row):
    file = work / path
    lines = file.read_text().split("\n")
    raw = lines[number - 1]
    spans = draw.old_span(raw, row["old"])
    if len(spans) != 1:
        raise Unplaced("ambiguous", f"old text {row['old']!r} is not once on {path}:{number}")
    start, end = spans[0]
    lines[number - 1] = raw[:start] + row["new"] + raw[end:]
    file.write_text("\n".join(lines))


# BUILD AND RUN
def environment(args):
    env = dict(os.environ)
    if args.ccache:
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(args.build / "ccache"))
    return env


def test_folder(tree, test):
    name = test.partition("/")[0]
    return tree / ("dv/tb" if name == "top" else f"dv/unit/{name}")


def run_test(work, test, args, times, run_jobs=1):
    """Build and run one test the way the Makefile's test target does.
    Returns (verdict, detail) with verdict pass, fail, timeout, error or unbuilt,
    and adds the CPU seconds of each step to times."""
    name, _, only = test.partition("/")
    test_dir = test_folder(work, test)
    if not (test_dir / "files.f").is_file():
        return "unbuilt", f"no test {test_dir.relative_to(work)}"
    out = work / "test"
    out.mkdir(exist_ok=True)

    # Lint warnings on the changed line must not stop the build, because
    # a fault that only warns is still a fault for the test to find.
    build = [
        "verilator", "--binary", "--timing", "--assert", "--x-assign", "unique", "--x-initial",
        "unique", "-Wno-fatal", "-j",
        str(args.vjobs), "-Mdir", "test/obj", "-o", "sim", "-F",
        str((test_dir / "files.f").relative_to(work)), "--top-module", f"tb_{name}"
    ]

    # The build runs inside the copy with relative paths, because the source
    # paths end up in the generated C++ and would otherwise differ in every
    # copy. Verilator also joins its output into one file per build job, so
    # it is kept apart. A mutant then compiles only the files that its fault
    # changes and takes the others from the baseline's entries in the cache.
    if args.ccache:
        build += ["--output-groups", "0"]
    with open(out / "build.log", "w") as log:
        if timed(times, "build", build, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                 env=environment(args)):
            error = re.search(r"^%Error.*$", (out / "build.log").read_text(errors="replace"),
                              re.MULTILINE)
            return "unbuilt", f"{error.group(0) if error else 'build failed'}, {out / 'build.log'}"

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
    known = known_runs(work)
    runs = [r for r in runs if (name if r[0] == name else f"{name}/{r[0]}") not in known]
    if not runs:
        return "unbuilt", f"every run of {test} is a known issue"

    # The copy's runs file keeps only the runs to be made, so that prep
    # generates their cases alone and not the whole top-level suite
    prep = test_dir / "prep"
    if prep.is_file() and os.access(prep, os.X_OK):
        if (test_dir / "runs").is_file():
            (test_dir / "runs").write_text("".join(f"{' '.join([run] + plusargs)}\n"
                                                   for run, plusargs in runs))
        with open(out / "prep.log", "w") as log:
            if timed(times, "prep", [str(prep), str(out)], stdout=log, stderr=subprocess.STDOUT):
                return "unbuilt", f"prep failed, {out / 'prep.log'}"

    def run_one(run, plusargs):
        command = [
            "timeout",
            str(args.timeout), "obj/sim", "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}",
            f"+root={work}"
        ] + plusargs
        log_path = out / f"{run}.log"
        with open(log_path, "w") as log:
            code = timed(times, "run", command, cwd=out, stdout=log, stderr=subprocess.STDOUT)
        text = log_path.read_text(errors="replace")
        if code == 124:
            return "timeout", f"{run}: no result within {args.timeout} s, {log_path}"
        # SIGKILL comes from outside, most likely the out-of-memory killer, so
        # it says nothing about the row. An assertion aborts with SIGABRT.
        if code in (-9, 128 + 9):
            return "error", f"{run}: ended by SIGKILL, {log_path}"
        if code or not RESULT_LINE.search(text):
            return "fail", f"{run}: {failure(text, code)}, {log_path}"
        return "pass", ""

    # A baseline makes every run, side by side. A mutant runs one at a time
    # and stops at its first run that does not pass, which spends the least
    # CPU on rows that are killed early.
    if run_jobs > 1:
        with ThreadPoolExecutor(max_workers=run_jobs) as pool:
            verdicts = list(pool.map(lambda run: run_one(*run), runs))
    else:
        verdicts = []
        for run in runs:
            verdicts.append(run_one(*run))
            if verdicts[-1][0] != "pass":
                break
    return next((v for v in verdicts if v[0] != "pass"), ("pass", f"{len(runs)} runs"))


def timed(times, kind, command, **named):
    """Runs command and adds its CPU seconds, with those of every process
    it waited for, to times[kind]. Returns the exit code."""
    process = subprocess.Popen(command, **named)
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    with TIMES_LOCK:
        times[kind] += usage.ru_utime + usage.ru_stime
    return process.returncode


def failure(text, code):
    """The first sign of failure in a run's log."""
    if re.search(r"watchdog", text, re.IGNORECASE):
        return "watchdog"
    assertion = re.search(r"Assertion failed in (\S+?):", text)
    if assertion:
        return f"assertion {assertion.group(1).split('.')[-1]}"
    counts = re.findall(r"^(?:[A-Za-z]+: )?\d+ passed, \d+ failed$", text, re.MULTILINE)
    if counts:
        return counts[-1]
    return f"exit {code}"


def clean(work):
    shutil.rmtree(work / "test" / "obj", ignore_errors=True)


# EQUIVALENCE
def module_of(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)
    return match.group(1) if match else None


def prove_equivalent(work, path, args, times):
    """eqy on the module of the changed file, original against mutant, at
    the default configuration. Returns (proved, detail)."""
    if not shutil.which("eqy"):
        return False, "eqy is not installed"
    module = module_of(work / path)
    if module is None:
        return False, f"no module in {path}"
    design = []
    for side, tree in (("gold", args.root), ("gate", work)):
        design += [
            f"[{side}]", f"read_slang -DSYNTHESIS -F {tree / 'rtl' / 'lst.f'} --top {module}",
            f"prep -top {module}", "memory_map", ""
        ]
    config = work / "eqy" / f"{module}.eqy"
    config.parent.mkdir(parents=True, exist_ok=True)
    config.write_text("\n".join(design + ["[strategy sat]", "use sat", "depth 10", ""]))
    log = config.with_suffix(".log")
    with open(log, "w") as out:
        code = timed(times, "eqy",
                     ["timeout", str(args.eqy_timeout), "eqy", "-f", "-j",
                      str(args.eqy_jobs), config.name],
                     cwd=config.parent,
                     stdout=out,
                     stderr=subprocess.STDOUT,
                     env=dict(os.environ, TMPDIR="/tmp"))
    text = log.read_text(errors="replace")
    if code == 0 and "Successfully proved designs equivalent" in text:
        return True, f"eqy proved {module} equivalent, {log}"
    if code == 124:
        return False, f"eqy gave no answer within {args.eqy_timeout} s, {log}"
    reason = re.search(r"Could not prove[^\n]*", text)
    return False, f"eqy: {reason.group(0) if reason else f'exit {code}'}, {log}"


# ROWS
def baseline_dir(test, args):
    return args.build / "base" / test.replace("/", "-")


def baseline(test, args):
    work = baseline_dir(test, args)
    start = time.time()
    make_copy(args.root, work)
    times = {"build": 0.0, "prep": 0.0, "run": 0.0}
    verdict, detail = run_test(work, test, args, times, run_jobs=args.vjobs)
    clean(work)
    return test, verdict, detail, time.time() - start, times


def source_bytes(files, seen=None):
    """Bytes of the sources a Verilator file list names, nested lists included."""
    seen = set() if seen is None else seen
    if files in seen or not files.is_file():
        return 0
    seen.add(files)
    total = 0
    words = files.read_text().split()
    for index, word in enumerate(words):
        if word in ("-F", "-f") and index + 1 < len(words):
            total += source_bytes((files.parent / words[index + 1]).resolve(), seen)
        elif not word.startswith(("-", "+")) and (index == 0 or words[index - 1] not in ("-F", "-f")):
            path = files.parent / word
            total += path.stat().st_size if path.is_file() else 0
    return total


def mutant(row, drawn, args, base):
    """Applies and runs one row. base is the finished baseline of its test."""
    start = time.time()
    where = f"{row['file']}:{row['line']}"
    try:
        path, number, note = place(args.root, row, drawn)
    except Unplaced as problem:
        return row, where, problem.outcome, problem.detail, 0.0, {}
    where = f"{path}:{number}"

    _, test_verdict, test_detail, _, _ = base
    if test_verdict != "pass":
        return row, where, "no baseline", f"{row['test']} fails unchanged: {test_detail}", 0.0, {}

    work = args.build / row["id"]
    make_copy(args.root, work)

    # Start from what the baseline's prep made, which depends on dv/ alone
    base_out = baseline_dir(row["test"], args) / "test"
    if base_out.is_dir():
        shutil.copytree(base_out, work / "test", ignore=shutil.ignore_patterns("obj", "*.log"))
    apply_fault(work, path, number, row)

    times = {"build": 0.0, "prep": 0.0, "run": 0.0, "eqy": 0.0}
    verdict, detail = run_test(work, row["test"], args, times)
    clean(work)
    if verdict == "fail":
        outcome = "killed"
    elif verdict == "pass":
        # Every survivor goes to eqy, and a waiver counts only where it fails
        proved, proof = prove_equivalent(work, path, args, times)
        if proved:
            outcome, detail = "equivalent", proof
        elif row["waiver"]:
            outcome, detail = "waived", f"{row['waiver']} ({proof})"
        else:
            outcome, detail = "survived", f"{row['test']} passes ({proof})"
    elif verdict == "timeout":
        outcome = "timed out"
    elif verdict == "error":
        outcome = "run error"
    elif Path(path).name in detail:
        outcome = "not built"
    else:
        # A build that fails away from the changed file says nothing about the row
        outcome = "build error"
    if note:
        detail = f"{detail}; {note}"
    return row, where, outcome, detail, time.time() - start, times


def cpu(times):
    return "  ".join(f"{kind} {seconds:.0f} s" for kind, seconds in times.items() if seconds)


def run_all(rows, tests, drawn, args, width):
    """Runs the baselines and then the rows, each in a free thread, the
    most costly first. A baseline is ranked by the size of its sources and
    its number of rows, and a row by its baseline's time, so that the rows
    of the slowest tests start first and the short ones fill the tail. A
    row with a waiver is expected to survive and wait for eqy, so its
    ranking adds the eqy time limit. Rows start as soon as their baseline is
    done. Returns the row results in table order."""
    rows_of = {test: [row for row in rows if row["test"] == test] for test in tests}
    ready = []
    order = 0
    for test in tests:
        rank = source_bytes(test_folder(args.root, test) / "files.f") * (1 + len(rows_of[test]))
        ready.append((rank, order, baseline, (test, args)))
        order += 1
    results = {}
    running = {}
    spent = {"build": 0.0, "prep": 0.0, "run": 0.0, "eqy": 0.0}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        while ready or running:
            ready.sort(key=lambda job: (-job[0], job[1]))
            while ready and len(running) < args.jobs:
                _, _, job, job_args = ready.pop(0)
                running[pool.submit(job, *job_args)] = job
            done, _ = wait(running, return_when=FIRST_COMPLETED)
            for future in done:
                job = running.pop(future)
                if job is baseline:
                    test, verdict, detail, seconds, times = result = future.result()
                    for kind in times:
                        spent[kind] += times[kind]
                    print(f"{'base':6}{verdict:13}{test:{width}}  {seconds:4.0f} s  {detail}  "
                          f"(CPU {cpu(times)})",
                          flush=True)
                    for row in rows_of[test]:
                        rank = seconds + (args.eqy_timeout if row["waiver"] else 0)
                        ready.append((rank, order, mutant, (row, drawn.get(row["id"]), args, result)))
                        order += 1
                    continue
                row, where, outcome, detail, seconds, times = future.result()
                for kind in times:
                    spent[kind] += times[kind]
                results[row["id"]] = (row, where, outcome, detail)
                print(f"{row['id']:6}{outcome:13}{row['test']:{width}}  {seconds:4.0f} s  {where}  "
                      f"{detail}" + (f"  (CPU {cpu(times)})" if times else ""),
                      flush=True)
    print(f"\nCPU of baselines and rows: {cpu(spent)}")
    return [results[row["id"]] for row in rows]


def tally(results):
    counts = {}
    for _, _, outcome, _ in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    return ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()))


def main():
    parser = argparse.ArgumentParser(description="Run every row of the mutant table.")
    parser.add_argument("select", nargs="*", help="row ids or unit names to run (all by default)")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "table.tsv")
    parser.add_argument("--lines", type=Path, default=ROOT / "dv" / "mutants" / "lines.tsv")
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--build", type=Path, default=Path("build"))
    parser.add_argument("--jobs", type=int, default=2, help="rows run side by side")
    parser.add_argument("--vjobs", type=int, default=2, help="Verilator build jobs per row")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test run")
    parser.add_argument("--eqy-timeout", type=int, default=1200, help="seconds per eqy proof")
    parser.add_argument("--eqy-jobs", type=int, default=4, help="eqy partitions run side by side")
    parser.add_argument("--placed", type=Path, default=ROOT / "dv" / "mutants" / "placed.tsv",
                        help="rows placed by hand, run beside the drawn ones and not counted as drawn")
    parser.add_argument("--no-ccache", dest="ccache", action="store_false")
    args = parser.parse_args()
    args.root = args.root.resolve()
    args.build = (args.build / "mutants").resolve()
    args.ccache = args.ccache and shutil.which("ccache") is not None
    start = time.time()

    table = read_tsv(args.table, draw.COLUMNS)
    placed = read_tsv(args.placed, draw.COLUMNS) if args.placed.is_file() else []
    placed_ids = {row["id"] for row in placed}
    table += placed
    if len({row["id"] for row in table}) != len(table):
        sys.exit(f"mutants: {args.table} and {args.placed} repeat an id")
    drawn = {row["id"]: row for row in read_tsv(args.lines, LINE_COLUMNS)}
    rows = table
    if args.select:
        rows = [row for row in rows if row["id"] in args.select or row["unit"] in args.select]
    failed = 0
    waivers = sum(bool(row["waiver"]) for row in table)
    if waivers > MAX_WAIVERS:
        print(f"table: {waivers} waivers, at most {MAX_WAIVERS} allowed")
        failed += 1

    # Every test first passes unchanged, or its rows prove nothing
    tests = sorted({row["test"] for row in rows})
    width = max([len(test) for test in tests] + [8])
    results = run_all(rows, tests, drawn, args, width)

    # SUMMARY
    dropped = [r for r in results if r[2] in DROPPED]
    if dropped:
        print("\nrows that leave the table (their line is gone or the fault does not build):")
        for row, where, outcome, detail in dropped:
            print(f"  {row['id']}  {outcome}: {where} {row['old']!r} -> {row['new']!r}: {detail}")
    print(f"\nmutants: {tally(results)}, {time.time() - start:.0f} s")
    for label, placed_row in (("drawn", False), ("placed", True)):
        part = [r for r in results if (r[0]["id"] in placed_ids) == placed_row]
        if part:
            print(f"{label}: {tally(part)}")
    passed = sum(r[2] in ACCEPTED for r in results)
    failed += sum(r[2] not in ACCEPTED + DROPPED for r in results)
    # A drawn row may leave the table, a placed row must be placed again
    live = sum(r[2] not in DROPPED and r[0]["id"] not in placed_ids for r in results)
    if not args.select and live < LIVE_ROWS:
        print(f"table: {live} live drawn rows, {LIVE_ROWS} needed (draw more with draw.py --add)")
        failed += 1
    failed += sum(r[2] in DROPPED and r[0]["id"] in placed_ids for r in results)
    print(f"{passed} passed, {failed} failed")
    sys.exit(0 if failed == 0 and passed > 0 else 1)


if __name__ == "__main__":
    main()
