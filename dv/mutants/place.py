#!/usr/bin/env python3
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
UNITS = "ingest store evseq align coinc pse expand project engine fit dedup egress csr".split()
SUBMODULES = {"shifter": "align", "lane": "engine", "deal": "engine", "seed_table": "engine"}


def unit_of(path):
    name = Path(path).stem
    name = SUBMODULES.get(name[4:], name[4:]) if name.startswith("lst_") else ""
    name = name if name in UNITS else name.split("_")[0]
    return name if name in UNITS else None


def unit_files(unit=None):
    files = (ROOT / "rtl" / "lst.f").read_text().split()
    return [f"rtl/{f}" for f in files if f.endswith(".sv") and unit_of(f) and unit in (None, unit_of(f))]


def read_tsv(*paths):
    rows = []
    for path in paths:
        header, *lines = path.read_text().splitlines()
        rows += [dict(zip(header.split("\t"), line.split("\t"))) for line in lines if line]
    return rows


def normal(text):
    return " ".join(text.split())


# Any run of spaces in the old text matches any other, because the file may
# have been reformatted since the draw
def old_spans(raw, old):
    pattern = r"\s+".join(map(re.escape, old.split()))
    pattern = (r"\s+" if old[:1].isspace() else "") + pattern + (r"\s+" if old[-1:].isspace() else "")
    return [m.span() for m in re.finditer(pattern, raw)]


# Lines outside comments, the assertion block and reset branches, because a
# fault in a reset branch only shows that reset is tested. A reset branch
# ends at the end that closes it, also in an end else.
def code_lines(text):
    skip = reset = 0
    for number, raw in enumerate(text.split("\n"), start=1):
        code = re.sub(r"/\*.*?\*/", "", raw.split("//")[0]).strip()
        if skip or code.startswith("`ifndef SYNTHESIS"):
            skip += code.startswith(("`ifdef", "`ifndef")) - code.startswith("`endif")
        elif reset and not (reset == 1 and re.match(r"end\b", code)):
            reset += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        elif re.search(r"if\s*\(\s*!\s*rst_n\s*\)\s*begin\b", code):
            reset = 1
        elif code:
            reset = 0
            yield number, code


# The drawn line is looked for in every file of the row's unit, and repeats
# are told apart by being code and then by the line before it
def locate(row, drawn):
    if not drawn:
        raise LookupError("unrecorded", f"no drawn line for {row['id']}")
    files = unit_files(row["unit"])
    if row["file"] not in files and (ROOT / row["file"]).is_file():
        files.insert(0, row["file"])
    sites = []
    for path in files:
        text = (ROOT / path).read_text()
        code = {number for number, _ in code_lines(text)}
        before = ""
        for number, raw in enumerate(text.split("\n"), start=1):
            if normal(raw) == normal(drawn["text"]):
                sites.append((path, number, raw, number in code, before == normal(drawn["before"])))
            before = normal(raw) or before
    if not sites:
        raise LookupError("text gone", f"drawn line {drawn['text']!r} is in none of {', '.join(files)}")
    for index in (3, 4):
        if len(sites) > 1:
            sites = [site for site in sites if site[index]] or sites
    if len(sites) > 1:
        places = ", ".join(f"{site[0]}:{site[1]}" for site in sites)
        raise LookupError("ambiguous", f"drawn line and the line before it found on {places}")
    path, number, raw = sites[0][:3]
    if len(old_spans(raw, row["old"])) != 1:
        raise LookupError("ambiguous", f"old text {row['old']!r} is not once on {path}:{number}")
    return path, number


# Prints where the row's line is now and writes its fault into the copy
# given. A row that cannot be placed prints its outcome and exits 3.
if __name__ == "__main__":
    row_id, copy = sys.argv[1], Path(sys.argv[2])
    row = next(r for r in read_tsv(HERE / "table.tsv", HERE / "placed.tsv") if r["id"] == row_id)
    try:
        path, number = locate(row, {r["id"]: r for r in read_tsv(HERE / "lines.tsv")}.get(row_id))
    except LookupError as problem:
        print("\t".join(problem.args))
        sys.exit(3)
    lines = (copy / path).read_text().split("\n")
    (start, end), = old_spans(lines[number - 1], row["old"])
    lines[number - 1] = lines[number - 1][:start] + row["new"] + lines[number - 1][end:]
    (copy / path).write_text("\n".join(lines))
    recorded = f"{row['file']}:{row['line']}"
    print(f"{path}:{number}\t" + ("" if f"{path}:{number}" == recorded else f"moved from {recorded}"))
