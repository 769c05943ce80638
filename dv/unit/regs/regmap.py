#!/usr/bin/env python3
import argparse
import itertools
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
COLUMNS = ["Address", "Name", "Access", "Reset", "Fields"]
ACCESS = {"RO", "RW", "W"}

# Header macros that size arrays rather than name a register
SIZES = {"FIT_STAGE_COUNT", "FIT_SETS", "FIT_PARAMS", "MAP_ENTRIES"}

errors = []


def error(text):
    errors.append(text)


# DOCUMENT
def list_tables(text):
    """Yield each list-table as a list of rows of cell strings."""
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if not lines[index].startswith(".. list-table::"):
            index += 1
            continue
        index += 1
        rows = []
        while index < len(lines):
            line = lines[index]
            if line.startswith("   * - "):
                rows.append([line[7:].strip()])
            elif line.startswith("     - "):
                rows[-1].append(line[7:].strip())
            elif line.startswith("       ") and rows:
                rows[-1][-1] += " " + line.strip()
            elif line.strip() and not line.startswith("   :"):
                break
            index += 1
        yield rows


def split_top(text):
    """Split at commas outside parentheses."""
    parts, depth, current = [], 0, ""
    for char in text:
        depth += (char == "(") - (char == ")")
        if char == "," and depth == 0:
            parts.append(current.strip())
            current = ""
        else:
            current += char
    parts.append(current.strip())
    return parts


def parse_fields(name, text):
    fields = []
    for part in split_top(text):
        match = re.match(r"bits? (\d+)(?::(\d+))?\b(.*)$", part)
        if not match:
            if not fields:
                error(f"doc {name}: field text does not start with a bit range: {part!r}")
            continue
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        notes = set(re.findall(r"\((\w+)\)", match.group(3)))
        words = match.group(3).split()
        fields.append({"high": high, "low": low, "word": words[0] if words else "",
                       "access": (notes & {"RO", "W"} or {None}).pop()})
        if high > 31 or low > high:
            error(f"doc {name}: bad bit range {part!r}")
    mask = 0
    for field in fields:
        field["mask"] = ((1 << (field["high"] - field["low"] + 1)) - 1) << field["low"]
        if mask & field["mask"]:
            error(f"doc {name}: fields overlap at {field['high']}:{field['low']}")
        mask |= field["mask"]
    return fields


def address_expr(text):
    """Turn '0x0200 + 16 l' or '4 (3 j + i)' into a Python expression."""
    return re.sub(r"(\w|\)) (?=[A-Za-z(])", r"\1*", text)


def read_doc(path):
    text = path.read_text()
    section = text[text.index("\nRegisters\n---------"):]
    section = section[:section.index("\nMeeting requests\n")]

    ranges = {m.group(1): range(int(m.group(2)), int(m.group(3)) + 1)
              for m in re.finditer(r"^- ([a-z]) = (\d+) to (\d+)\b", section, re.M)}
    number = r"(?:0x[0-9A-Fa-f]+|\d+)"
    bases = {m.group(1): address_expr(m.group(2))
             for m in re.finditer(rf"\b([A-Z]) = ({number}(?: \+ {number} [a-z])+)", section)}
    if not ranges:
        error("doc: no index ranges found in the Registers section")

    registers = []
    for rows in list_tables(section):
        if not rows or rows[0] != COLUMNS:
            continue
        for cells in rows[1:]:
            if len(cells) != len(COLUMNS):
                error(f"doc: row {cells} has {len(cells)} cells")
                continue
            address, name, access, reset, field_text = cells
            match = re.fullmatch(r"(\w+)(?:\(([a-z, ]+)\))?", name)
            if not match:
                error(f"doc: register name {name!r} is not NAME or NAME(indices)")
                continue
            base = match.group(1)
            indices = [x.strip() for x in match.group(2).split(",")] if match.group(2) else []
            if access not in ACCESS:
                error(f"doc {base}: access {access!r} is not one of {sorted(ACCESS)}")
            reset_match = re.match(r"(0x[0-9A-Fa-f]+|\d+)\b", reset)
            if not reset_match:
                error(f"doc {base}: reset {reset!r} does not start with a value")
                continue
            missing = [x for x in indices if x not in ranges]
            if missing:
                error(f"doc {base}: no range for index {missing}")
                continue
            registers.append({"name": base, "indices": indices, "access": access,
                              "reset": int(reset_match.group(1), 0),
                              "address": address_expr(address),
                              "fields": parse_fields(base, field_text)})
    if not registers:
        error("doc: no register table with the columns " + ", ".join(COLUMNS))
    return registers, ranges, bases


def expand(registers, ranges, bases):
    """Every concrete register as (address, name, index values, row)."""
    concrete = []
    for row in registers:
        for values in itertools.product(*(ranges[x] for x in row["indices"])):
            scope = dict(zip(row["indices"], values))
            for letter, expr in bases.items():
                try:
                    scope[letter] = eval(expr, {}, dict(scope))
                except NameError:
                    pass
            try:
                address = eval(row["address"], {}, scope)
            except Exception as exc:
                error(f"doc {row['name']}: address {row['address']!r}: {exc}")
                break
            concrete.append((address, row["name"], values, row))
    seen = {}
    for address, name, values, _ in concrete:
        label = f"{name}{list(values) if values else ''}"
        if address % 4:
            error(f"doc {label}: address 0x{address:04X} is not a multiple of 4")
        if address in seen:
            error(f"doc {label}: address 0x{address:04X} also holds {seen[address]}")
        seen[address] = label
    return concrete


# HEADER
def read_header(path):
    text = re.sub(r"/\*.*?\*/", "", path.read_text(), flags=re.S)
    macros = {}
    for line in text.splitlines():
        match = re.match(r"#define\s+(\w+)(\(([^)]*)\))?\s*(.*)$", line.strip())
        if not match:
            continue
        params = [x.strip() for x in match.group(3).split(",")] if match.group(2) else None
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", match.group(4).strip())
        macros[match.group(1)] = (params, body)

    scope = {}
    for name, (params, body) in macros.items():
        if body and params is not None:
            scope[name] = eval(f"lambda {', '.join(params)}: {body}", scope)
    for name, (params, body) in macros.items():
        if body and params is None:
            scope[name] = eval(body, scope)

    helpers = {name for name in macros
               if any(re.search(rf"\b{name}\b", other[1])
                      for key, other in macros.items() if key != name)}
    return macros, scope, helpers


def header_groups(macros, helpers):
    registers, masks, positions, values, sizes = {}, {}, {}, {}, {}
    for name, (params, body) in macros.items():
        if not body or name in helpers:
            continue
        if not name.startswith("LST_"):
            error(f"header: {name} lacks the prefix LST_")
            continue
        short = name[4:]
        if short.endswith("_MASK"):
            masks[short[:-5]] = params
        elif short.endswith("_POS"):
            positions[short[:-4]] = params
        elif short.endswith("_VALUE"):
            values[short[:-6]] = params
        elif short in SIZES:
            sizes[short] = params
        else:
            registers[short] = params
    return registers, masks, positions, values, sizes


def aliases(register):
    """Names under which the header may give a register's fields."""
    names = [register]
    for prefix in ("FIT_", "PROJ_"):
        if register.startswith(prefix):
            names.append(register[len(prefix):])
    if register.endswith(("_X", "_Y")):
        names.append(register[:-2])
    return names


def mask_owners(masks, registers):
    owners = {}
    for mask in masks:
        best = []
        for register in registers:
            for alias in aliases(register):
                if mask == alias or mask.startswith(alias + "_"):
                    if not best or len(alias) > best[0][0]:
                        best = [(len(alias), register)]
                    elif len(alias) == best[0][0]:
                        best.append((len(alias), register))
        if not best:
            error(f"header: LST_{mask}_MASK belongs to no register")
        for _, register in best:
            owners.setdefault(register, []).append(mask)
    return owners


def header_field_masks(register, owned, scope, macros, ranges):
    result = set()
    for mask in owned.get(register, []):
        params = macros["LST_" + mask + "_MASK"][0] or []
        for values in itertools.product(*(ranges.get(p, []) for p in params)):
            value = scope["LST_" + mask + "_MASK"]
            value = value(*values) if params else value
            if ("LST_" + mask + "_POS") in scope:
                position = scope["LST_" + mask + "_POS"]
                position = position(*values) if params else position
                if value == 0 or position != (value & -value).bit_length() - 1:
                    error(f"header: LST_{mask}_POS {position} is not the lowest bit of its mask "
                          f"0x{value:08X}")
            result.add(value)
    return result or {0xFFFFFFFF}


# COMPARISON
def compare(doc_rows, concrete, ranges, macros, scope, helpers):
    registers, masks, positions, values, sizes = header_groups(macros, helpers)
    doc_names = {row["name"] for row in doc_rows}
    for name in sorted(set(registers) - doc_names):
        error(f"header: LST_{name} is not in the document")
    for name in sorted(doc_names - set(registers)):
        error(f"doc: {name} has no LST_{name} in the header")
    for name in sorted(set(positions) - set(masks)):
        error(f"header: LST_{name}_POS has no mask")

    for address, name, index_values, row in concrete:
        if name not in registers:
            continue
        params = registers[name]
        takes = len(params) if params is not None else 0
        if (params is None) != (not row["indices"]) or takes != len(index_values):
            error(f"{name}: the header takes {params or 'no'} indices, "
                  f"the document {row['indices'] or 'none'}")
            continue
        header_address = scope["LST_" + name](*index_values) if params else scope["LST_" + name]
        if header_address != address:
            error(f"{name}{list(index_values) if index_values else ''}: document 0x{address:04X}, "
                  f"header 0x{header_address:04X}")

    owned = mask_owners(masks, registers)
    for row in doc_rows:
        if row["name"] not in registers:
            continue
        doc_masks = {field["mask"] for field in row["fields"]}
        header_masks = header_field_masks(row["name"], owned, scope, macros, ranges)
        if doc_masks != header_masks:
            listing = lambda masks: ", ".join(f"0x{m:08X}" for m in sorted(masks))
            error(f"{row['name']}: document fields {listing(doc_masks)}, "
                  f"header {listing(header_masks)}")

    by_name = {row["name"]: row for row in doc_rows}
    for name in values:
        if name not in by_name:
            error(f"header: LST_{name}_VALUE names no register of the document")
        elif scope["LST_" + name + "_VALUE"] != by_name[name]["reset"]:
            error(f"{name}: document reset 0x{by_name[name]['reset']:08X}, "
                  f"header value 0x{scope['LST_' + name + '_VALUE']:08X}")

    # Array sizes against the document's index ranges and field widths
    def field_width(register, word):
        for field in by_name.get(register, {"fields": []})["fields"]:
            if field["word"] == word:
                return field["high"] - field["low"] + 1
        error(f"doc: {register} has no field {word!r}")
        return 0

    expected = {
        "MAP_ENTRIES": len(ranges.get((by_name.get("MAP", {}).get("indices") or ["?"])[-1], [])),
        "FIT_STAGE_COUNT": sum(1 for c in concrete if c[1] == "FIT_STAGE"),
        "FIT_SETS": 1 << field_width("FIT_CMD", "set"),
        "FIT_PARAMS": 1 << field_width("FIT_CMD", "parameter"),
    }
    for name, value in expected.items():
        if name not in sizes:
            error(f"header: LST_{name} is missing")
        elif scope["LST_" + name] != value:
            error(f"header: LST_{name} is {scope['LST_' + name]}, the document gives {value}")


# OUTPUT
def write_map(path, concrete):
    with path.open("w") as out:
        for address, name, values, row in sorted(concrete, key=lambda c: c[0]):
            storage = pattern = 0
            every = 0
            for field in row["fields"]:
                every |= field["mask"]
                if row["access"] == "RW" and field["access"] is None:
                    storage |= field["mask"]
            if row["access"] == "RW":
                pattern = 0xFFFFFFFF & ~sum(f["mask"] for f in row["fields"] if f["access"] == "W")
            elif row["access"] == "W":
                pattern = every
            else:
                pattern = 0xFFFFFFFF & ~row["reset"]
            label = name + "".join(f"_{v}" for v in values)
            out.write(f"{address:04x} {row['access']} {row['reset']:08x} {pattern:08x} "
                      f"{storage:08x} {label}\n")


def main():
    parser = argparse.ArgumentParser(
        description="Compare the register map of the specification with the C header and "
        "write it out for the register testbench.")
    parser.add_argument("--doc", type=Path, default=ROOT / "doc" / "interface.rst")
    parser.add_argument("--header", type=Path, default=ROOT / "sw" / "lst_regs.h")
    parser.add_argument("--out", type=Path, help="register list for the testbench")
    args = parser.parse_args()

    missing = [path for path in (args.doc, args.header) if not path.is_file()]
    for path in missing:
        print(f"FAIL regmap: cannot read {path}")
    if missing:
        return 1

    doc_rows, ranges, bases = read_doc(args.doc)
    concrete = expand(doc_rows, ranges, bases)
    macros, scope, helpers = read_header(args.header)
    compare(doc_rows, concrete, ranges, macros, scope, helpers)

    for text in errors:
        print("FAIL " + text)
    if errors:
        print(f"regmap: {len(errors)} disagreements between {args.doc.name} and {args.header.name}")
        return 1
    if args.out:
        write_map(args.out, concrete)
    print(f"regmap: {len(doc_rows)} rows, {len(concrete)} registers agree")
    return 0


if __name__ == "__main__":
    sys.exit(main())
