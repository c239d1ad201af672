#!/usr/bin/env python3
"""Coverage report of the RTL and the cover points."""

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
COVER_FILE = "dv/tb/imd_tb_cover.sv"


def relative(path):
    return os.path.relpath(os.path.abspath(os.path.join(ROOT, path)), ROOT)


def parse_data(dat_path):
    """Yield the keys and count of every coverage point of a Verilator data file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(dat_path, errors="replace") as handle:
        for raw in handle:
            match = pattern.match(raw.rstrip("\n"))
            if match:
                items = match.group(1).split("\x01")
                yield dict(item.split("\x02", 1) for item in items if "\x02" in item), int(match.group(2))


def source_lines(spec, first):
    """Expand a point's line list such as 117,119,126-131."""
    lines = {first}
    for part in filter(None, spec.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_code(dat_path):
    """Return {file: (lines {line: hit}, branches {(line, column, arm): hit})} of the RTL.

    Points of every instance are merged. A line is hit when any point that covers it was reached.
    The branches are both arms of every if and conditional operator and every case arm.
    """
    files = {}
    for keys, count in parse_data(dat_path):
        if keys.get("t") not in ("line", "branch"):
            continue
        name = relative(keys["f"])
        if not (name.startswith("rtl/") and name.endswith(".sv")):
            continue
        lines, branches = files.setdefault(name, ({}, {}))
        first = int(keys["l"])
        for line in source_lines(keys.get("S", ""), first):
            lines[line] = lines.get(line, False) or count > 0
        if keys["t"] == "branch" or keys.get("o") == "case":
            key = (first, int(keys.get("n", 0)), keys.get("o", ""))
            branches[key] = branches.get(key, False) or count > 0
    return files


def read_points(dat_path):
    """Return the user cover points and covergroup bins of the merged data file."""
    properties = defaultdict(int)
    groups = defaultdict(dict)
    for keys, count in parse_data(dat_path):
        if not keys.get("f", "").endswith(COVER_FILE):
            continue
        if keys.get("t") == "user":
            properties[keys["o"]] += count
        elif keys.get("t") == "covergroup":
            group, point, bin_name = keys["h"].split(".", 2)
            bins = groups[f"{group}.{point}"]
            bins[bin_name] = bins.get(bin_name, 0) + count
    return properties, groups


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            if len(fields) != 3 or not all(fields):
                sys.exit(f"FAIL coverage: {path}:{number} needs file | lines | reason")
            rules.append((number, *fields))
    return rules


def region_lines(source, directive):
    """Lines from each occurrence of the directive to its matching `else or `endif."""
    selected = set()
    depth = 0
    for number, text in enumerate(source, 1):
        stripped = text.strip()
        if depth == 0:
            if stripped == directive:
                depth = 1
                selected.add(number)
            continue
        selected.add(number)
        if stripped.startswith(("`ifdef", "`ifndef")):
            depth += 1
        elif stripped.startswith("`endif"):
            depth -= 1
        elif stripped.startswith("`else") and depth == 1:
            depth = 0
    return selected


def text_lines(source, selector):
    """Lines whose text is the selector, each with its block when the line opens one."""
    wanted = " ".join(selector.split())
    selected = set()
    for number, text in enumerate(source, 1):
        if " ".join(text.split()) != wanted:
            continue
        selected.add(number)
        depth = len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
        following = number
        while depth > 0 and following < len(source):
            following += 1
            line = source[following - 1]
            depth += len(re.findall(r"\bbegin\b", line)) - len(re.findall(r"\bend\b", line))
            if depth <= 0 and re.match(r"\s*end\s+else\b", line):
                break
            selected.add(following)
    return selected


def excluded_lines(rules, files):
    """Map each file to its excluded lines and each rule to the lines it took."""
    excluded = defaultdict(dict)
    taken = {}
    for number, pattern, selector, reason in rules:
        taken[number] = 0
        for name in files:
            if not fnmatch.fnmatch(name, pattern):
                continue
            with open(os.path.join(ROOT, name)) as handle:
                source = handle.read().split("\n")
            if selector.startswith("`ifndef") or selector.startswith("`ifdef"):
                lines = region_lines(source, selector)
            else:
                lines = text_lines(source, selector)
            instrumented = set(files[name][0]) | {key[0] for key in files[name][1]}
            lines &= instrumented
            for line in lines:
                excluded[name].setdefault(line, reason)
            taken[number] += len(lines)
    return excluded, taken


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--misses", required=True)
    args = parser.parse_args()

    problems = []

    # List the tests that left data
    tests = args.tests.split()
    without = [t for t in tests if not os.path.exists(os.path.join(args.runs, t, "coverage.dat"))]
    print(f"coverage: {len(tests) - len(without)} of {len(tests)} tests left data"
          + (f", none from {' '.join(without)}" if without else ""))
    if not os.path.exists(args.data):
        print("FAIL coverage: no merged data file")
        return 1

    # Read the line and branch points of the RTL
    files = read_code(args.data)
    if not files:
        problems.append("no RTL line data")

    # Apply the exclusions
    rules = read_exclusions(args.exclusions)
    excluded, taken = excluded_lines(rules, files)
    for number, pattern, selector, _ in rules:
        if taken[number] == 0:
            problems.append(f"exclusion on line {number} ({pattern} | {selector}) matches nothing")

    # Count lines and branches per file
    rows = []
    misses = {}
    totals = [0, 0, 0, 0, 0]
    for name in sorted(files):
        lines, branches = files[name]
        skip = excluded.get(name, {})
        kept_lines = {n: c for n, c in lines.items() if n not in skip}
        kept_branches = {k: c for k, c in branches.items() if k[0] not in skip}
        counts = (sum(kept_lines.values()), len(kept_lines),
                  sum(kept_branches.values()), len(kept_branches),
                  len(set(lines) & set(skip)))
        rows.append((name, counts))
        totals = [a + b for a, b in zip(totals, counts)]
        missed_lines = sorted(n for n, c in kept_lines.items() if not c)
        missed_branches = sorted(k for k, c in kept_branches.items() if not c)
        if missed_lines or missed_branches:
            misses[name] = (missed_lines, missed_branches)

    print(f"{'file':28} {'lines':>16} {'branches':>16} {'excluded':>9}")
    for name, (line_hit, line_total, branch_hit, branch_total, skipped) in rows:
        print(f"{os.path.basename(name):28} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}% {skipped:9}")
    line_hit, line_total, branch_hit, branch_total, skipped = totals
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"{'total':28} {line_hit:5}/{line_total:<5} {line_percent:5.1f}%"
          f" {branch_hit:5}/{branch_total:<5} {branch_percent:5.1f}% {skipped:9}")

    # Write every missed line and branch with its source text
    with open(args.misses, "w") as handle:
        ranked = sorted(misses.items(), key=lambda item: -(len(item[1][0]) + len(item[1][1])))
        for name, (missed_lines, missed_branches) in ranked:
            with open(os.path.join(ROOT, name)) as source_handle:
                source = source_handle.read().split("\n")
            handle.write(f"{name}: {len(missed_lines)} lines, {len(missed_branches)} branches missed\n")
            branch_lines = defaultdict(list)
            for line, _, branch in missed_branches:
                branch_lines[line].append(branch)
            for line in sorted(set(missed_lines) | set(branch_lines)):
                tag = "line" if line in missed_lines else "branch " + ",".join(branch_lines[line])
                handle.write(f"  {line:5} {tag:18} {source[line - 1].strip()}\n")
    print(f"coverage: missed lines and branches per file in {os.path.relpath(args.misses, ROOT)}")

    # Report the cover points
    properties, groups = read_points(args.data)
    if not properties or not groups:
        problems.append("no cover point data")
    names = sorted(properties) + sorted(groups)
    missed = [n for n in sorted(properties) if properties[n] == 0]
    for name in sorted(groups):
        empty = sorted(b for b, c in groups[name].items() if c == 0)
        if empty:
            missed.append(f"{name} ({len(empty)} of {len(groups[name])} bins empty: {' '.join(empty[:6])}"
                          + (" ..." if len(empty) > 6 else "") + ")")
    points_hit = len(names) - len(missed)
    print(f"coverage: cover points hit {points_hit} of {len(names)}")
    for name in missed:
        print(f"  missed {name}")

    # Judge
    summary = (f"lines {line_percent:.1f}%, branches {branch_percent:.1f}% (target {args.target:g}%),"
               f" cover points {points_hit}/{len(names)}")
    if line_percent < args.target:
        problems.append("line coverage under target")
    if branch_percent < args.target:
        problems.append("branch coverage under target")
    if missed:
        problems.append("cover points missed")
    if problems:
        print(f"FAIL coverage: {summary}: {'; '.join(problems)}")
        return 1
    print(f"PASS coverage: {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
