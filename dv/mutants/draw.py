#!/usr/bin/env python3
import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "class", "waiver"]
UNITS = [
    "ingest", "store", "evseq", "align", "coinc", "pse", "expand", "project",
    "engine", "fit", "dedup", "egress", "csr"
]
UNIT_OF_SUBMODULE = {"shifter": "align", "lane": "engine"}

# Words of a target name that mark it as control logic (state, handshakes,
# counters, conditions). Every other target is datapath.
CONTROL_WORDS = set("""
    valid ready state load send done hand halt flush count cnt busy full empty
    push pop last start started cut fresh single req grant gnt ack pending pend
    commit sel en enable we re wr rd ptr pointer head tail room credit stall
    drop owner owned turn phase active open close closed err error flag flags
    idle take taken took takeable issue issued emit replay served released
    switch swap force elig protect pslverr pready tready tvalid tlast seen
    trunc truncated idx age outstanding go live joinable resync over end ends
    is lag stage job fire mark tag same step tot total held timed mapped
""".split())

DECLARATION = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|byte|int|integer|localparam|parameter|"
    r"typedef|import|module|endmodule|function|endfunction|task|endtask|genvar|for|"
    r"foreach)\b")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(if|case|unique\s+case|priority\s+case|while)\b")
TOKEN = re.compile(r"\d*'[sS]?[bBdDhHoO][0-9a-fA-FxXzZ_]+|'[01xXzZ]|\w+"
                   r"|&&|\|\||[=!<>]=|<<|>>|\+:|-:|::|\S")


# SOURCE SCAN
def code_lines(text):
    """Yield (line number, raw line, code) for lines outside the module
    header, comments and the assertion section."""
    lines = text.split("\n")
    in_header = False
    in_block_comment = False
    skip_depth = 0
    for number, raw in enumerate(lines, start=1):
        code = raw
        if in_block_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_block_comment = False
        code = code.split("//", 1)[0]
        if "/*" in code:
            in_block_comment = "*/" not in code.split("/*", 1)[1]
            code = code.split("/*", 1)[0]
        code = code.strip()

        directive = re.match(r"`(ifdef|ifndef|endif|else|elsif)\b\s*(\w*)", code)
        if directive:
            kind, name = directive.groups()
            if skip_depth:
                if kind in ("ifdef", "ifndef"):
                    skip_depth += 1
                elif kind == "endif":
                    skip_depth -= 1
            elif kind == "ifndef" and name == "SYNTHESIS":
                skip_depth = 1
            continue
        if skip_depth or not code:
            continue

        if re.match(r"^module\b", code):
            in_header = True
        if in_header:
            if re.search(r"\)\s*;$", code):
                in_header = False
            continue
        yield number, raw, code


def depth_map(code):
    """Square-bracket and paren/brace depth before each character."""
    square = []
    paren = []
    square_depth = paren_depth = 0
    for char in code:
        square.append(square_depth)
        paren.append(paren_depth)
        if char == "[":
            square_depth += 1
        elif char == "]":
            square_depth -= 1
        elif char in "({":
            paren_depth += 1
        elif char in ")}":
            paren_depth -= 1
    return square, paren


def assignment_at(code):
    """Position of the statement's own assignment operator, or -1."""
    square, paren = depth_map(code)
    for m in re.finditer(r"<=|(?<![=!<>])=(?!=)", code):
        if square[m.start()] == 0 and paren[m.start()] == 0:
            return m.start()
    return -1


def closing_paren(code):
    """Position of the parenthesis that closes the line's first one."""
    depth = 0
    for pos, char in enumerate(code):
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
            if depth == 0:
                return pos
    return len(code)


def binary_at(code, pos):
    """An operator that starts a line continues the expression above."""
    before = code[:pos].rstrip()
    return not before or before[-1].isalnum() or before[-1] in "_)]}'"


# OPERATORS
# Each finds (start, end, replacement) in the code part of a line.
def find_simple(pattern, replace, outside_brackets=False, binary=False):

    def finder(code, context):
        square, _ = depth_map(code)
        found = []
        for m in re.finditer(pattern, code):
            if outside_brackets and square[m.start()]:
                continue
            if binary and not binary_at(code, m.start()):
                continue
            found.append((m.start(), m.end(), replace(m.group(0))))
        return found

    return finder


def find_le(code, context):
    own = assignment_at(code)
    return [(m.start(), m.end(), "<") for m in re.finditer(r"(?<![<])<=", code) if m.start() != own]


def find_lt(code, context):
    return [(m.start(), m.end(), "<=") for m in re.finditer(r"(?<![<])<(?![<=\-])", code)]


def find_index(code, context):
    found = []
    for m in re.finditer(r"\[\s*([a-z_]\w*(?:\.\w+)*)\s*\]", code):
        name = m.group(1)
        if name in context["loop_vars"]:
            continue
        found.append((m.start(), m.end(), f"[{name} + 1]"))
    return found


def flip_const(text):
    return text[:-1] + ("1" if text[-1] == "0" else "0")


OPERATORS = {
    "eq": find_simple(r"(?<![=!<>])==(?!=)", lambda t: "!="),
    "ne": find_simple(r"!=(?!=)", lambda t: "=="),
    "lt": find_lt,
    "le": find_le,
    "gt": find_simple(r"(?<![-=>])>(?![>=])", lambda t: ">="),
    "ge": find_simple(r"(?<![>])>=", lambda t: ">"),
    "and": find_simple(r"&&", lambda t: "||"),
    "or": find_simple(r"\|\|", lambda t: "&&"),
    "inc": find_simple(r"\+\s*(?:\d*'[sS]?[bBdDhH]\s*)?1\b(?!')",
                       lambda t: "-" + t[1:],
                       outside_brackets=True,
                       binary=True),
    "dec": find_simple(r"-\s*(?:\d*'[sS]?[bBdDhH]\s*)?1\b(?!')",
                       lambda t: "+" + t[1:],
                       outside_brackets=True,
                       binary=True),
    "add": find_simple(r"\+(?![+:=])", lambda t: "-", outside_brackets=True, binary=True),
    "sub": find_simple(r"(?<!-)-(?![-:=>])", lambda t: "+", outside_brackets=True, binary=True),
    "mul": find_simple(r"(?<![*(])\*(?![*)])", lambda t: "+", outside_brackets=True, binary=True),
    "bitand": find_simple(r"(?<!&)&(?![&=])", lambda t: "|", binary=True),
    "bitor": find_simple(r"(?<!\|)\|(?![|=\-])", lambda t: "&", binary=True),
    "shift": find_simple(r"(?<![<>])(<<|>>)(?![<>=])", lambda t: "<<" if t == ">>" else ">>"),
    "const": find_simple(r"(?<![\w'])(1'b[01]|'[01])(?![\w'])", flip_const),
    "not": find_simple(r"!(?!=)", lambda t: ""),
    "invert": find_simple(r"(?<!\^)~(?![&|^])", lambda t: ""),
    "index": find_index,
}


# CANDIDATE LINES
def target_name(code):
    """The signal a line drives: its assignment target or its port."""
    code = re.sub(r"^(assign|end|else|begin)\s+", "", code)
    code = re.sub(r"^if\s*\(.*?\)\s*", "", code)
    code = re.sub(r"^[\w',\s]+:(?!:)\s*", "", code)
    port = re.match(r"^\.(\w+)\s*\(", code)
    if port:
        return port.group(1)
    own = assignment_at(code)
    if own < 0:
        return None
    return re.sub(r"\[.*", "", code[:own]).strip()


def is_control(name):
    words = re.split(r"[._\s]", name.lower())
    return any(word.rstrip("0123456789") in CONTROL_WORDS for word in words)


def candidates(root, path, unit):
    text = (root / path).read_text()
    loop_vars = set(re.findall(r"for\s*\(\s*(?:int|integer|genvar)\s+(?:unsigned\s+)?(\w+)", text))
    context = {"loop_vars": loop_vars}
    scanned = list(code_lines(text))
    rows = []
    statement_class = "datapath"
    reset_depth = 0
    for index, (number, raw, code) in enumerate(scanned):
        following = scanned[index + 1][2] if index + 1 < len(scanned) else ""

        # A fault in a reset branch only shows that reset is tested. The
        # branch ends at the end that closes it, also in an "end else".
        if reset_depth:
            if re.match(r"^end\b", code) and reset_depth == 1:
                reset_depth = 0
            else:
                reset_depth += len(re.findall(r"\bbegin\b", code))
                reset_depth -= len(re.findall(r"\bend\b", code))
                continue
        if re.search(r"if\s*\(\s*!\s*rst_n\s*\)\s*begin\b", code):
            reset_depth = 1
            continue
        if '"' in code or "\t" in raw or code not in raw:
            continue
        if "rst_n" in code or re.search(r"\$(error|fatal|display|info|warning)", code):
            continue
        if DECLARATION.match(code) or re.match(r"^\w+_t\b", code) and assignment_at(code) < 0:
            continue
        # Elaboration-time size checks only stop the build
        if re.search(r"\$(error|fatal)", following):
            continue

        # A one-line if is classed by what it drives, and a datapath fault
        # stays out of its condition
        allowed_from = 0
        if CONDITION.match(code):
            kind = "control"
            close = closing_paren(code)
            statement = re.sub(r"^\s*begin\b.*", "", code[close + 1:]).strip()
            if statement and assignment_at(statement) >= 0 and not is_control(target_name(statement)):
                kind = "datapath"
                allowed_from = close + 1
        else:
            name = target_name(code)
            if name is not None:
                statement_class = "control" if is_control(name) else "datapath"
            kind = statement_class

        faults = []
        for op, finder in OPERATORS.items():
            for start, end, replacement in finder(code, context):
                if start >= allowed_from:
                    faults.append((op, start, end, replacement))
        if faults:
            rows.append({
                "unit": unit,
                "file": path,
                "line": number,
                "raw": raw,
                "code": code,
                "class": kind,
                "faults": faults
            })
    return rows


def unit_of(path):
    name = Path(path).stem
    if not name.startswith("lst_"):
        return None
    name = name[len("lst_"):]
    name = UNIT_OF_SUBMODULE.get(name, name)
    if name not in UNITS:
        name = name.split("_")[0]
    return name if name in UNITS else None


def unit_files(root):
    files = []
    for entry in (root / "rtl" / "lst.f").read_text().split():
        if entry.endswith(".sv") and unit_of(entry):
            files.append(f"rtl/{entry}")
    return files


# FINDING A DRAWN LINE
class Unplaced(Exception):

    def __init__(self, outcome, detail):
        super().__init__(detail)
        self.outcome = outcome
        self.detail = detail


def normal(text):
    return " ".join(text.split())


def files_of_unit(root, unit, recorded=None):
    files = [path for path in unit_files(root) if unit_of(path) == unit]
    if recorded and recorded not in files and (root / recorded).is_file():
        files.insert(0, recorded)
    return files


def previous_line(lines, index):
    return next((text.strip() for text in reversed(lines[:index]) if text.strip()), "")


def old_span(raw, old):
    """Where the row's old text sits on a line whose spacing may have been
    reformatted since the draw. Returns the list of (start, end) matches."""
    pattern = r"\s+".join(re.escape(part) for part in old.split())
    if old[:1].isspace():
        pattern = r"\s+" + pattern
    if old[-1:].isspace():
        pattern += r"\s+"
    return [(m.start(), m.end()) for m in re.finditer(pattern, raw)]


def locate(root, row, drawn):
    """Find a row's drawn line among every file of its unit, which may have
    moved or been split since the draw. Only the drawn text and the line
    before it, as lines.tsv keeps them, identify the line; the old text alone
    never does, because it is short and repeats. Returns (file, line)."""
    recorded = f"{row['file']}:{row['line']}"
    if drawn is None:
        raise Unplaced("unrecorded", f"no drawn line for {row['id']} ({recorded} at the draw)")
    files = files_of_unit(root, row["unit"], row["file"])
    text = normal(drawn["text"])
    sites = []
    for path in files:
        lines = (root / path).read_text().split("\n")
        drawable = {c["line"] for c in candidates(root, path, row["unit"])}
        for number, raw in enumerate(lines, start=1):
            if normal(raw) == text:
                sites.append({
                    "where": f"{path}:{number}",
                    "file": path,
                    "line": number,
                    "raw": raw,
                    "before": normal(previous_line(lines, number - 1)),
                    "drawable": number in drawable
                })
    if not sites:
        raise Unplaced("text gone",
                       f"drawn line {drawn['text']!r} is in none of {', '.join(files)}")

    # Repeats are told apart by being drawable code, then by the line before
    if len(sites) > 1:
        sites = [s for s in sites if s["drawable"]] or sites
    if len(sites) > 1:
        sites = [s for s in sites if s["before"] == normal(drawn["before"])] or sites
    if len(sites) > 1:
        raise Unplaced(
            "ambiguous", f"drawn line and the line before it found on {len(sites)} lines: "
            f"{', '.join(s['where'] for s in sites)}")
    site = sites[0]
    if len(old_span(site["raw"], row["old"])) != 1:
        raise Unplaced("ambiguous", f"old text {row['old']!r} is not once on {site['where']}")
    return site["file"], site["line"]


# FAULT CHOICE
def unique_snippet(raw, start, end):
    """Grow the fault's span by whole tokens until the text is unique on
    the line, starting with one operand on each side."""
    tokens = [(m.start(), m.end()) for m in TOKEN.finditer(raw)]
    left = [t for t in tokens if t[1] <= start]
    right = [t for t in tokens if t[0] >= end]
    lo, hi = start, end
    grow_left = True
    steps = 0
    while True:
        if steps >= 2 and raw.count(raw[lo:hi]) == 1:
            return lo, hi
        if not left and not right:
            return lo, hi
        if (grow_left and left) or not right:
            lo = left.pop()[0]
        else:
            hi = right.pop(0)[1]
        grow_left = not grow_left
        steps += 1


def make_row(candidate, seed, test):
    chooser = random.Random(f"{seed}:{candidate['file']}:{candidate['line']}")
    ops = sorted({f[0] for f in candidate["faults"]})
    op = chooser.choice(ops)
    _, start, end, replacement = chooser.choice([f for f in candidate["faults"] if f[0] == op])

    # Code offsets map onto the raw line past its indentation
    raw = candidate["raw"]
    offset = raw.index(candidate["code"])
    start += offset
    end += offset
    lo, hi = unique_snippet(raw, start, end)
    old = raw[lo:hi]
    new = raw[lo:start] + replacement + raw[end:hi]
    return {
        "unit": candidate["unit"],
        "file": candidate["file"],
        "line": str(candidate["line"]),
        "old": old,
        "new": new,
        "test": test,
        "class": candidate["class"],
        "waiver": "",
        "op": op
    }


# DRAW
def drawn_record(root, row):
    source = (root / row["file"]).read_text().split("\n")
    number = int(row["line"])
    return {
        "id": row["id"],
        "file": row["file"],
        "line": row["line"],
        "before": previous_line(source, number - 1),
        "text": source[number - 1].strip()
    }


def findable(root, candidate, seed):
    row = make_row(candidate, seed, "")
    row["id"] = "new"
    try:
        where = locate(root, row, drawn_record(root, row))
    except Unplaced:
        return False
    return where == (candidate["file"], candidate["line"])


def shuffled(keys, seed):
    """shuf on a fixed byte stream, so one seed gives one order."""
    stream = b"".join(
        hashlib.sha256(f"lestes-mutants:{seed}:{block}".encode()).digest() for block in range(8192))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"],
                                input="\n".join(keys) + "\n",
                                capture_output=True,
                                text=True,
                                check=True)
    return result.stdout.split()


def read_table(path):
    lines = path.read_text().rstrip("\n").split("\n")
    header = lines[0].split("\t")
    if header != COLUMNS:
        sys.exit(f"draw: {path} has columns {header}, expected {COLUMNS}")
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line]


def read_lines(path):
    lines = path.read_text().rstrip("\n").split("\n")
    if lines[0].split("\t") != LINE_COLUMNS:
        sys.exit(f"draw: {path} has columns {lines[0].split()}, expected {LINE_COLUMNS}")
    return [dict(zip(LINE_COLUMNS, line.split("\t"))) for line in lines[1:] if line]


def write_table(path, rows):
    with open(path, "w") as out:
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(row[c] for c in COLUMNS) + "\n")


# The drawn line and the one before it, so that the runner finds a row again
# after its line has moved or its file has been split
LINE_COLUMNS = ["id", "file", "line", "before", "text"]


def add_lines(path, root, rows):
    if not path.exists():
        path.write_text("\t".join(LINE_COLUMNS) + "\n")
    with open(path, "a") as out:
        for row in rows:
            record = drawn_record(root, row)
            out.write("\t".join(record[c] for c in LINE_COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults for the mutant table.")
    action = parser.add_mutually_exclusive_group()
    action.add_argument("--draw", type=int, nargs="?", const=30, metavar="N",
                        help="write a new table of N rows (30 by default)")
    action.add_argument("--add", type=int, metavar="N", help="append N rows to the table")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "table.tsv")
    parser.add_argument("--lines", type=Path, default=ROOT / "dv" / "mutants" / "lines.tsv")
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--files", nargs="+", help="RTL files to draw from instead of rtl/lst.f")
    parser.add_argument("--seed", default="1")
    args = parser.parse_args()
    root = args.root.resolve()

    existing = []
    if args.draw is not None:
        if args.table.exists():
            sys.exit(f"draw: {args.table} exists, and a table is drawn only once (use --add)")
        count = args.draw
    elif args.add is not None:
        existing = read_table(args.table)
        count = args.add
    else:
        count = 30

    files = args.files or unit_files(root)
    pool = {}
    for path in files:
        unit = unit_of(path)
        if unit is None:
            sys.exit(f"draw: {path} is not a unit file")
        for candidate in candidates(root, path, unit):
            pool[f"{path}:{candidate['line']}"] = candidate

    # Lines of earlier rows are taken where they were drawn and where they are now
    taken = {f"{row['file']}:{row['line']}" for row in existing}
    drawn = {}
    if args.lines.exists():
        drawn = {row["id"]: row for row in read_lines(args.lines)}
    live = []
    for row in existing:
        try:
            path, number = locate(root, row, drawn.get(row["id"]))
            taken.add(f"{path}:{number}")
            live.append(row)
        except Unplaced:
            pass
    keys = [key for key in pool if key not in taken]

    # Later draws take a seed of their own, so that they add new lines
    seed = args.seed if not existing else f"{args.seed}+{len(existing)}"
    order = shuffled(keys, seed)

    # Half control and half datapath over the rows still in the table
    total = len(live) + count
    have_control = sum(row["class"] == "control" for row in live)
    need = {"control": max(0, (total + 1) // 2 - have_control)}
    need["control"] = min(need["control"], count)
    need["datapath"] = count - need["control"]

    # A line is drawn only if its text and the line before it find it again
    picked = []
    for key in order:
        candidate = pool[key]
        kind = candidate["class"]
        if need[kind] > 0 and findable(root, candidate, seed):
            picked.append(candidate)
            need[kind] -= 1
    short = need["control"] + need["datapath"]
    if short:
        print(f"draw: {short} rows short of candidates in one class", file=sys.stderr)

    rows = list(existing)
    next_id = 1 + max([int(row["id"].lstrip("m")) for row in existing] or [0])
    for candidate in picked:
        unit = candidate["unit"]
        test = unit if (root / "dv" / "unit" / unit / "files.f").exists() else "top"
        row = make_row(candidate, seed, test)
        row["id"] = f"m{next_id:02d}"
        next_id += 1
        rows.append(row)
        print(f"{row['id']}  {row['class']:8}  {row['op']:6}  {row['file']}:{row['line']}  "
              f"{row['old']!r} -> {row['new']!r}  [{row['test']}]")

    live_rows = live + rows[len(existing):]
    controls = sum(row["class"] == "control" for row in live_rows)
    print(f"{len(pool)} candidate lines in {len(files)} files; {len(rows)} rows, "
          f"{len(live_rows)} live, {controls} control, {len(live_rows) - controls} datapath")
    if args.draw is not None or args.add is not None:
        write_table(args.table, rows)
        add_lines(args.lines, root, rows[len(existing):])
        print(f"wrote {args.table} and {args.lines}")


if __name__ == "__main__":
    main()
