#!/usr/bin/env python3
"""Merge Verilator coverage data and report line, branch and cover point figures for rtl/."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
# Verilator types some decision arms as line points and names them by these comments
BRANCH_ARMS = {"if", "else", "elsif", "case"}
ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


class CheckError(Exception):
    pass


def relative(path):
    if os.path.isabs(path):
        path = os.path.relpath(path, ROOT)
    while path.startswith("./"):
        path = path[2:]
    return path


def bin_pattern(text):
    # only * is a wildcard, because bin names hold brackets
    return re.compile(".*".join(re.escape(part) for part in text.split("*")))


def read_exclusions(path):
    rules = []
    bins = []
    if not os.path.isfile(path):
        raise CheckError(f"exclusion file {path} is missing")
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3:
                raise CheckError(f"{path}:{number}: an exclusion needs a file, lines and a reason")
            pattern, lines, reason = fields
            if lines.startswith("bin:"):
                bins.append((pattern, bin_pattern(lines[len("bin:"):]), reason))
                continue
            if lines == "*":
                first, last = 0, sys.maxsize
            elif lines.startswith("function:"):
                for path in sorted(glob.glob(os.path.join(ROOT, pattern))) or [pattern]:
                    first, last = function_span(path, lines[len("function:"):], f"{path}:{number}")
                    rules.append((relative(path), first, last, reason))
                continue
            else:
                match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
                if not match:
                    raise CheckError(f"{path}:{number}: cannot read the line range '{lines}'")
                first = int(match.group(1))
                last = int(match.group(2) or first)
            rules.append((pattern, first, last, reason))
    return rules, bins


def excluded_bin(bins, path, name):
    for pattern, expression, _ in bins:
        if fnmatch.fnmatch(path, pattern) and expression.fullmatch(name):
            return True
    return False


def function_span(path, name, where):
    if not os.path.isfile(path):
        raise CheckError(f"{where}: {path} does not exist")
    first = None
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if first is None and re.match(rf"\s*function\b.*\b{re.escape(name)}\s*[;(]", text):
                first = number
            elif first is not None and re.match(r"\s*endfunction\b", text):
                return first, number
    raise CheckError(f"{where}: function {name} not found in {path}")


def excluded(rules, path, line):
    for pattern, first, last, _ in rules:
        if fnmatch.fnmatch(path, pattern) and first <= line <= last:
            return True
    return False


def merge(inputs, merged):
    command = ["verilator_coverage", "--write", merged] + inputs
    try:
        result = subprocess.run(command, capture_output=True, text=True)
    except FileNotFoundError:
        raise CheckError("verilator_coverage is not on PATH")
    if result.returncode != 0 or not os.path.isfile(merged):
        raise CheckError("verilator_coverage failed:\n" + result.stdout + result.stderr)


def parse(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise CheckError(f"{path} is not a Verilator coverage file")
        for number, text in enumerate(handle, 2):
            text = text.rstrip("\n")
            if not text:
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise CheckError(f"{path}:{number}: cannot parse '{text[:80]}'")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            for key in ("t", "f", "l"):
                if key not in fields:
                    raise CheckError(f"{path}:{number}: point without '{key}'")
            fields["count"] = int(match.group(2))
            fields["f"] = relative(fields["f"])
            points.append(fields)
    return points


def instance_key(hierarchy):
    # generate loop indices are merged, so every copy of one queue or point counts as one
    hierarchy = re.sub(r"__BRA__[^_]*__KET__", "[*]", hierarchy)
    return re.sub(r"\[\d+\]", "[*]", hierarchy)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def source_lines(point):
    spans = point.get("S", point["l"])
    lines = []
    for span in spans.split(","):
        if "-" in span:
            first, last = span.split("-")
            lines.extend(range(int(first), int(last) + 1))
        elif span:
            lines.append(int(span))
    return lines or [int(point["l"])]


def spans(lines):
    result = []
    for size, _, first, last in unhit_areas({"": lines}, gap=1):
        result.append((first, last))
    return [f"{first}" if first == last else f"{first}-{last}" for first, last in sorted(result)]


def unhit_areas(unhit_lines, gap=3):
    areas = []
    for path, lines in unhit_lines.items():
        ordered = sorted(set(lines))
        start = previous = None
        for line in ordered:
            if start is None:
                start = previous = line
            elif line <= previous + gap:
                previous = line
            else:
                areas.append((previous - start + 1, path, start, previous))
                start = previous = line
        if start is not None:
            areas.append((previous - start + 1, path, start, previous))
    return sorted(areas, key=lambda area: (-area[0], area[1], area[2]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("inputs", nargs="+", help="coverage files or folders holding them")
    parser.add_argument("--expect", action="append", default=[],
                        help="file listing the coverage files that the runs must have written")
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv/cov/exclusions.txt"))
    parser.add_argument("--merged", default="coverage.dat", help="merged coverage file to write")
    parser.add_argument("--areas", type=int, default=25, help="largest unhit areas to list")
    options = parser.parse_args()

    inputs = []
    for item in options.inputs:
        if os.path.isdir(item):
            found = sorted(glob.glob(os.path.join(item, "**", "*.dat"), recursive=True))
            if not found:
                raise CheckError(f"{item} holds no coverage file")
            inputs.extend(found)
        elif os.path.isfile(item):
            inputs.append(item)
        else:
            raise CheckError(f"{item} does not exist")
    merged_path = os.path.abspath(options.merged)
    inputs = [path for path in inputs if os.path.abspath(path) != merged_path]
    for listing in options.expect:
        if not os.path.isfile(listing):
            raise CheckError(f"run list {listing} is missing")
        with open(listing) as handle:
            for expected in handle.read().split():
                if not os.path.isfile(expected):
                    raise CheckError(f"run without coverage data: {expected}")
    if not inputs:
        raise CheckError("no coverage files found")

    rules, bin_rules = read_exclusions(options.exclusions)
    merge(inputs, options.merged)
    points = parse(options.merged)

    # code points of rtl/, merged over instances and configurations
    code_lines = {}
    branches = {}
    for point in points:
        path = point["f"]
        if point["t"] not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        count = point["count"]
        for line in source_lines(point):
            if not excluded(rules, path, line):
                code_lines[(path, line)] = code_lines.get((path, line), 0) + count
        comment = point.get("o", "")
        if point["t"] == "branch" or comment in BRANCH_ARMS:
            line = int(point["l"])
            if not excluded(rules, path, line):
                key = (path, line, point.get("n", ""), comment)
                branches[key] = branches.get(key, 0) + count
    if not code_lines:
        raise CheckError("the coverage data holds no line or branch point of rtl/")

    files = defaultdict(lambda: [0, 0, 0, 0])
    unhit = defaultdict(list)
    unhit_lines = defaultdict(list)
    for (path, line), count in sorted(code_lines.items()):
        files[path][0] += count > 0
        files[path][1] += 1
        if count == 0:
            unhit_lines[path].append(line)
    for (path, line, _, comment), count in sorted(branches.items()):
        files[path][2] += count > 0
        files[path][3] += 1
        if count == 0:
            unhit[path].append(f"{line} {comment}")

    line_hit = sum(f[0] for f in files.values())
    line_total = sum(f[1] for f in files.values())
    branch_hit = sum(f[2] for f in files.values())
    branch_total = sum(f[3] for f in files.values())
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)

    print(f"coverage files merged: {len(inputs)}")
    print(f"line coverage of rtl/: {line_hit} of {line_total} lines, {line_percent:.1f}% "
          f"(target {TARGET:.0f}%{', missed' if line_percent < TARGET else ''})")
    print(f"branch coverage of rtl/: {branch_hit} of {branch_total} arms, {branch_percent:.1f}% "
          f"(target {TARGET:.0f}%{', missed' if branch_percent < TARGET else ''})")
    print()
    print(f"{'file':44} {'lines':>15} {'branches':>15}")
    for path, figures in sorted(files.items()):
        print(f"{path:44} {figures[0]:5}/{figures[1]:5} {percent(figures[0], figures[1]):5.1f}% "
              f"{figures[2]:5}/{figures[3]:5} {percent(figures[2], figures[3]):5.1f}%")
    print()
    below = [path for path, figures in sorted(files.items())
             if percent(figures[0], figures[1]) < TARGET or
             (figures[3] and percent(figures[2], figures[3]) < TARGET)]
    print(f"files under {TARGET:.0f}% in lines or branches: {len(below)}")
    for path in below:
        print(f"  {path}")
    print()
    print(f"largest unhit areas (consecutive source lines with no hit point):")
    for size, path, first, last in unhit_areas(unhit_lines)[:options.areas]:
        print(f"  {path}:{first}-{last} ({size} lines)")
    print()
    print("unhit source lines:")
    for path in sorted(unhit_lines):
        print(f"  {path}: " + ", ".join(spans(unhit_lines[path])))
    print()
    print("unhit branch arms (line and kind):")
    for path in sorted(unhit):
        print(f"  {path}: " + ", ".join(unhit[path]))
    print()

    # cover points of the test plan
    cover = {}
    groups_of = {}
    excluded_cover = {}
    for point in points:
        if point["t"] not in ("user", "covergroup") or not point["f"].startswith("dv/cov/"):
            continue
        if point["t"] == "covergroup":
            name = point.get("h", point.get("bin", ""))
            group = name.split(".")[0]
        else:
            name = instance_key(point.get("h", point.get("o", "")))
            group = os.path.basename(point["f"]) + " cover properties"
        key = (point["f"], name)
        if excluded_bin(bin_rules, point["f"], name):
            excluded_cover[key] = excluded_cover.get(key, 0) + point["count"]
            continue
        cover[key] = cover.get(key, 0) + point["count"]
        groups_of[key] = group
    if not cover:
        raise CheckError("the coverage data holds no cover point of dv/cov")
    cover_hit = sum(1 for count in cover.values() if count > 0)
    print(f"cover points and bins of dv/cov: {cover_hit} of {len(cover)} hit, "
          f"{percent(cover_hit, len(cover)):.1f}% ({len(excluded_cover)} excluded)")
    groups = defaultdict(lambda: [0, 0])
    for key, count in cover.items():
        group = groups_of[key]
        groups[group][0] += count > 0
        groups[group][1] += 1
    for group, (hit, total) in sorted(groups.items()):
        print(f"  {group:40} {hit:4}/{total:4}")
    print()
    print("unhit cover points and bins:")
    for (path, name), count in sorted(cover.items()):
        if count == 0:
            print(f"  {path}: {name}")
    # an excluded bin that is hit means the exclusion's reason is wrong or the design breaks a rule
    reached = [(key, count) for key, count in sorted(excluded_cover.items()) if count > 0]
    if reached:
        print()
        print("excluded bins that were hit:")
        for (path, name), count in reached:
            print(f"  {path}: {name} ({count})")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CheckError as error:
        print(f"coverage report FAILED: {error}", file=sys.stderr)
        sys.exit(1)
