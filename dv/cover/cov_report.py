#!/usr/bin/env python3
import argparse
import collections
import os
import re
import sys

BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}

# Excluded in the flow, no RTL owner needed
EXCLUDED_FOLDERS = {
    "rtl/macro/": "simulation models of the ASAP7 macros, replaced by the macros in layout",
    "rtl/pkg/": "declarations only",
}
SIM_ONLY_REASON = "assertions and their checking logic under `ifndef SYNTHESIS"


def read_points(path):
    points = []
    with open(path) as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
            fields["f"] = os.path.normpath(fields["f"])
            points.append((fields, int(count)))
    return points


def point_lines(fields):
    span = fields.get("S")
    if not span:
        return [int(fields["l"])]
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


# Line ranges between `ifndef SYNTHESIS and its `else or `endif
def sim_only_ranges(path):
    ranges = []
    stack = []
    with open(path) as source:
        for number, text in enumerate(source, 1):
            directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
            if not directive:
                continue
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                stack.append([word == "ifndef" and name == "SYNTHESIS", number])
            elif stack and word in ("else", "elsif", "endif"):
                sim_only, start = stack[-1]
                if sim_only:
                    ranges.append((start, number))
                if word == "endif":
                    stack.pop()
                else:
                    stack[-1] = [False, number]
    return ranges


def read_waivers(path):
    waivers = []
    if not os.path.exists(path):
        return waivers, []
    errors = []
    with open(path) as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)", text)
            if not match:
                errors.append(f"{path}:{number}: needs a file, a line or range and a reason")
                continue
            name, first, last, reason = match.groups()
            waivers.append((os.path.normpath(name), int(first), int(last or first), reason))
    return waivers, errors


def rtl_files(file_list):
    files = []
    with open(file_list) as listing:
        for text in listing:
            text = text.split("//")[0].strip()
            if text.endswith(".sv"):
                files.append(os.path.normpath(os.path.join(os.path.dirname(file_list), text)))
    return files


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}% ({hit}/{total})" if total else "no statements"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--files", default="rtl/lst.f")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()

    problems = []
    files = rtl_files(args.files)
    measured = [name for name in files
                if not any(name.startswith(folder) for folder in EXCLUDED_FOLDERS)]
    waivers, errors = read_waivers(args.waivers)
    problems.extend(errors)

    # EXCLUSIONS
    excluded = collections.defaultdict(list)
    exclusions = []
    for folder, reason in EXCLUDED_FOLDERS.items():
        exclusions.append(f"{folder}*: {reason}")
    for name in measured:
        for first, last in sim_only_ranges(name):
            excluded[name].append((first, last))
            exclusions.append(f"{name}:{first}-{last}: {SIM_ONLY_REASON}")
    for name, first, last, reason in waivers:
        excluded[name].append((first, last))
        exclusions.append(f"{name}:{first}-{last}: {reason}")

    def is_excluded(name, line):
        return any(first <= line <= last for first, last in excluded[name])

    # MERGE OVER INSTANCES
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    covers = {}
    for fields, count in read_points(args.data):
        name = fields["f"]
        if fields.get("t") == "user":
            if name.startswith("dv/cover/"):
                covers[fields["o"]] = covers.get(fields["o"], 0) + count
            continue
        if name not in measured:
            continue
        for line in point_lines(fields):
            if not is_excluded(name, line):
                lines[name][line] = lines[name].get(line, False) or count > 0
        if fields.get("o") in BRANCH_KINDS and not is_excluded(name, int(fields["l"])):
            key = (fields["l"], fields.get("n"), fields["o"])
            branches[name][key] = branches[name].get(key, False) or count > 0

    # PER MODULE
    print(f"{'module':<16} {'lines':<22} {'branches':<22}")
    totals = [0, 0, 0, 0]
    for name in measured:
        line_hit = sum(lines[name].values())
        branch_hit = sum(branches[name].values())
        counts = [line_hit, len(lines[name]), branch_hit, len(branches[name])]
        totals = [a + b for a, b in zip(totals, counts)]
        module = os.path.splitext(os.path.basename(name))[0]
        print(f"{module:<16} {percent(counts[0], counts[1]):<22} {percent(counts[2], counts[3]):<22}")
    print(f"{'total':<16} {percent(totals[0], totals[1]):<22} {percent(totals[2], totals[3]):<22}")

    print("\nexclusions:")
    for text in exclusions:
        print(f"  {text}")

    print("\ncover points:")
    for name, count in sorted(covers.items()):
        print(f"  {'hit ' if count else 'MISS'}  {name:<24} {count}")
    if not covers:
        problems.append("no cover point data from the top-level testbench")

    for kind, hit, total in (("lines", totals[0], totals[1]), ("branches", totals[2], totals[3])):
        if total == 0 or 100.0 * hit / total < args.min:
            problems.append(f"total {kind} under {args.min:g}%")
    for text in problems:
        print(f"coverage: {text}")
    print("coverage: " + ("failed" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
