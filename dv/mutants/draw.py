#!/usr/bin/env python3
import argparse
import hashlib
import random
import re
import subprocess
import tempfile

from place import HERE, ROOT, code_lines, locate, read_tsv, unit_files, unit_of

# OPERATORS
# A binary operator must follow an operand and a space, which keeps ranges
# such as [W-1:0] out. A nonblocking assignment is not a comparison, so <= is
# taken only inside parentheses.
OPERAND = r"(?<=[\w)\]'] )"
OPERATORS = {
    "eq": (r"(?<![=!<>])==(?!=)", "!="),
    "ne": (r"!=(?!=)", "=="),
    "lt": (r"(?<!<)<(?![<=-])", "<="),
    "le": (r"(?<!<)<=", "<"),
    "gt": (r"(?<![-=>])>(?![>=])", ">="),
    "ge": (r"(?<!>)>=", ">"),
    "and": (r"&&", "||"),
    "or": (r"\|\|", "&&"),
    "add": (OPERAND + r"\+(?![+:=])", "-"),
    "sub": (OPERAND + r"-(?![-:=>])", "+"),
    "bitand": (OPERAND + r"&(?![&=])", "|"),
    "bitor": (OPERAND + r"\|(?![|=])", "&"),
    "left": (r"(?<![<>])<<(?![<=])", ">>"),
    "right": (r"(?<![<>])>>(?![>=])", "<<"),
    "zero": (r"(?<![\w'])(1'b|')0(?![\w'])", r"\g<1>1"),
    "one": (r"(?<![\w'])(1'b|')1(?![\w'])", r"\g<1>0"),
    "not": (r"!(?!=)", ""),
    "invert": (r"(?<!\^)~(?![&|^])", ""),
    "index": (r"\[([a-z_][\w.]*)\]", r"[\1 + 1]"),
}
CONTROL = re.compile(r"(^|_)(valid|ready|state|load|done|flush|count|busy|full|empty|push|pop|last|"
                     r"start|cut|req|grant|ack|pend\w*|commit|sel|en|we|wr|rd|ptr|head|tail|stall|drop|"
                     r"own\w*|turn|err\w*|flag|idle|take|issue\w*|emit|served|swap|protect|p?ready|"
                     r"t?valid|tlast|trunc\w*|idx|live|join\w*|end|stage|fire|mark|step|tot\w*|held|"
                     r"mapped)\d*(_|$)")
SKIPPED = re.compile(r"^(input|output|logic|localparam|parameter|typedef|import|module|function|genvar|"
                     r"for)\b|\brst_n\b|\$|\"")


# CANDIDATE LINES
# A line is control when it holds a condition or drives a control signal,
# and a line that drives nothing takes the class of the statement above
def candidates(path):
    text = (ROOT / path).read_text()
    loop_names = set(re.findall(r"for\s*\(\s*(?:int|genvar)\s+(\w+)", text))
    kind = "datapath"
    for number, code in code_lines(text):
        if SKIPPED.search(code):
            continue
        target = re.match(r"^(?:assign\s+|end\s+|else\s+)*([\w.]+)[^=]*?(?<![=!<>])<?=(?!=)", code)
        if re.match(r"^(end\s+)?(else\s+)?(if|case|unique\s+case)\b", code):
            kind = "control"
        elif target:
            kind = "control" if CONTROL.search(target.group(1).lower().replace(".", "_")) else "datapath"
        depth = [code[:i].count("(") - code[:i].count(")") for i in range(len(code))]
        faults = [(op, m.start(), m.end(), m.expand(new)) for op, (pattern, new) in OPERATORS.items()
                  for m in re.finditer(pattern, code) if (op != "le" or depth[m.start()])
                  and (op != "index" or m.group(1) not in loop_names)]
        if faults:
            yield {"file": path, "line": number, "code": code, "class": kind, "faults": faults}


# FAULT
# The old text grows by whole words on both sides until it is found once on the line
def make_row(line, seed):
    chooser = random.Random(f"{seed}:{line['file']}:{line['line']}")
    op = chooser.choice(sorted({f[0] for f in line["faults"]}))
    _, start, end, new = chooser.choice([f for f in line["faults"] if f[0] == op])
    raw = (ROOT / line["file"]).read_text().split("\n")[line["line"] - 1]
    start, end = start + raw.index(line["code"]), end + raw.index(line["code"])
    low, high = start, end
    for step in range(len(raw)):
        if step >= 2 and raw.count(raw[low:high]) == 1:
            break
        if step % 2 == 0:
            low = raw.rfind(" ", 0, max(low - 1, 0)) + 1
        else:
            space = raw.find(" ", high + 1)
            high = len(raw) if space < 0 else space
    unit = unit_of(line["file"])
    test = unit if (ROOT / "dv" / "unit" / unit / "files.f").exists() else "top"
    return {"id": "", "unit": unit, "file": line["file"], "line": str(line["line"]),
            "old": raw[low:high], "new": raw[low:start] + new + raw[end:high], "test": test,
            "class": line["class"], "waiver": ""}


def record(row):
    lines = (ROOT / row["file"]).read_text().split("\n")[:int(row["line"])]
    before = next((line.strip() for line in reversed(lines[:-1]) if line.strip()), "")
    return {"id": row["id"], "file": row["file"], "line": row["line"], "before": before,
            "text": lines[-1].strip()}


def found_at(row, drawn):
    try:
        return locate(row, drawn)
    except LookupError:
        return None


# DRAW
def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults for the mutant table.")
    parser.add_argument("--add", type=int, metavar="N", help="append N rows (without it, print 30)")
    parser.add_argument("--seed", default="1")
    args = parser.parse_args()
    table = HERE / "table.tsv"
    rows = read_tsv(table) if table.exists() else []
    recorded = {row["id"]: row for row in read_tsv(HERE / "lines.tsv")} if rows else {}

    # Earlier rows keep their lines, where they were drawn and where they are now
    live = [row for row in rows if found_at(row, recorded.get(row["id"]))]
    taken = {(row["file"], int(row["line"])) for row in rows}
    taken |= {found_at(row, recorded[row["id"]]) for row in live}
    pool = {f"{line['file']}:{line['line']}": line for path in unit_files() for line in candidates(path)
            if (line["file"], line["line"]) not in taken}

    # A later draw has a seed of its own. Half the live rows are control, and
    # a line is taken only where the runner finds it again.
    count = args.add or 30
    seed = f"{args.seed}+{len(rows)}" if rows else args.seed
    control = (len(live) + count + 1) // 2 - sum(row["class"] == "control" for row in live)
    control = min(count, max(0, control))
    need = {"control": control, "datapath": count - control}
    with tempfile.NamedTemporaryFile() as stream:
        for block in range(8192):
            stream.write(hashlib.sha256(f"lestes-mutants:{seed}:{block}".encode()).digest())
        stream.flush()
        order = subprocess.run(["shuf", f"--random-source={stream.name}"], input="\n".join(pool) + "\n",
                               capture_output=True, text=True, check=True).stdout.split()
    new_rows = []
    for key in order:
        row = make_row(pool[key], seed)
        row["id"] = f"m{1 + max([int(r['id'][1:]) for r in rows + new_rows] or [0]):02d}"
        if need[row["class"]] > 0 and found_at(row, record(row)) == (row["file"], int(row["line"])):
            need[row["class"]] -= 1
            new_rows.append(row)
            print(f"{row['id']}  {row['class']:8}  {row['file']}:{row['line']}  "
                  f"{row['old']!r} -> {row['new']!r}")
    print(f"{len(pool)} candidate lines, {len(live) + len(new_rows)} live rows, "
          f"{sum(need.values())} short")

    if args.add:
        for path, records in ((table, new_rows), (HERE / "lines.tsv", list(map(record, new_rows)))):
            columns = list(records[0]) if records else []
            with open(path, "a") as out:
                out.write("" if path.exists() and path.stat().st_size else "\t".join(columns) + "\n")
                out.writelines("\t".join(r[c] for c in columns) + "\n" for r in records)


if __name__ == "__main__":
    main()
