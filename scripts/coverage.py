#!/usr/bin/env python3
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

TARGET_PERCENT = 90.0
DESIGN_FILE = re.compile(r"^rtl/[^/]+\.sv$")
POINT_KINDS = ("block", "if", "else", "elsif", "case", "cond_then", "cond_else")

# line counters that Verilator puts on the arms of a decision
BRANCH_LINE_KINDS = ("if", "else", "elsif", "case")


# the names of the runs of make test that write counters, one a line
def read_runs(path):
    with open(path) as handle:
        names = [text.split()[0] for text in handle if text.split()]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit("coverage: run names given twice: " + " ".join(duplicates))
    return names


def merge(data_files, build):
    merged = os.path.join(build, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    result = subprocess.run(["verilator_coverage", "--write", merged] + data_files,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        sys.exit("coverage: verilator_coverage could not merge the data\n" + result.stdout)
    return merged


def source_lines(text, line):
    lines = set()
    for part in text.split(","):
        if part:
            first, _, last = part.partition("-")
            lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def format_lines(lines):
    ranges = []
    for line in sorted(lines):
        if ranges and line == ranges[-1][1] + 1:
            ranges[-1][1] = line
        else:
            ranges.append([line, line])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in ranges)


# counters summed over instances, configurations and testbenches, keyed by file, line, column,
# type and kind
def parse_data(path):
    point_line = re.compile(r"^C '(.*)' (\d+)$")
    points = collections.defaultdict(int)
    point_lines = collections.defaultdict(set)
    unparsed = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage-"):
                continue
            match = point_line.match(text)
            fields = {}
            if match:
                for item in match.group(1).split("\x01"):
                    key, separator, value = item.partition("\x02")
                    if separator:
                        fields[key] = value
            if not {"f", "l", "t"} <= fields.keys():
                unparsed.append(f"cannot read {path} line {number}: {text[:80]!r}")
                continue
            line = int(fields["l"])
            key = (fields["f"], line, int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
            points[key] += int(match.group(2))
            point_lines[key] |= source_lines(fields.get("S", ""), line)
    return points, point_lines, unparsed


# file, first-last line, the text of the first line in quotes, optionally counter kinds, reason
def read_waivers(path):
    kind = "(?:" + "|".join(POINT_KINDS) + ")"
    entry = re.compile(r'^(\S+)\s+(\d+)(?:-(\d+))?\s+"([^"]+)"\s+'
                       rf"(?:({kind}(?:,{kind})*)\s+)?(\S.*)$")
    waivers = []
    problems = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = entry.match(text)
            if not match:
                problems.append(f"{path}:{number}: not a waiver")
                continue
            file_name, first, last, anchor, kinds, reason = match.groups()
            first = int(first)
            last = int(last or first)
            if not os.path.exists(file_name):
                problems.append(f"{path}:{number}: {file_name} does not exist")
                continue
            with open(file_name) as source:
                lines = source.read().split("\n")
            if first > last or last > len(lines) or anchor not in lines[first - 1]:
                problems.append(f'{path}:{number}: line {first} of {file_name} no longer holds '
                                f'"{anchor}"')
                continue
            waivers.append({"where": f"{path}:{number}", "file": file_name, "first": first,
                            "last": last, "kinds": kinds.split(",") if kinds else None,
                            "reason": reason, "points": 0, "missed": 0})
    return waivers, problems


# the names in the first column of the cover points section of the test plan
def read_cover_points(path):
    with open(path) as handle:
        text = handle.read().split("\n")
    names = []
    inside = False
    for index, line in enumerate(text):
        if index + 1 < len(text) and re.match(r"^[-~=^]{3,}$", text[index + 1]):
            inside = line.strip() == "Cover points"
            continue
        match = re.match(r"^\s*\* - ``(\w+)``", line)
        if inside and match:
            names.append(match.group(1))
    return names


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def report(points, point_lines, waivers, cover_names):
    problems = []
    design = {key: count for key, count in points.items()
              if DESIGN_FILE.match(key[0]) and key[3] in ("line", "branch")}

    # waivers, each of which must still hold a missed counter
    waived = set()
    for waiver in waivers:
        for key, count in design.items():
            lines = point_lines[key]
            if (key[0] == waiver["file"] and min(lines) >= waiver["first"]
                    and max(lines) <= waiver["last"]
                    and (waiver["kinds"] is None or key[4] in waiver["kinds"])):
                waived.add(key)
                waiver["points"] += 1
                waiver["missed"] += count == 0
        if waiver["missed"] == 0:
            problems.append(f"{waiver['where']}: waiver of {waiver['file']} lines "
                            f"{waiver['first']}-{waiver['last']} holds no missed counter")

    # a line is hit when any counter that holds it is, every branch counter counts once
    line_hit = collections.defaultdict(bool)
    branches = collections.defaultdict(lambda: [0, 0])
    for key, count in design.items():
        if key in waived:
            continue
        for line in point_lines[key]:
            line_hit[(key[0], line)] |= count > 0
        if key[3] == "branch" or key[4] in BRANCH_LINE_KINDS:
            branches[key[0]][0] += count > 0
            branches[key[0]][1] += 1
    lines = collections.defaultdict(lambda: [0, 0])
    for (file_name, _), hit in line_hit.items():
        lines[file_name][0] += hit
        lines[file_name][1] += 1

    # per file, then what is left
    print(f"{'file':34} {'lines':>19} {'branches':>19}")
    for file_name in sorted(set(lines) | set(branches)):
        line_pair = lines[file_name]
        branch_pair = branches[file_name]
        print(f"{file_name:34} {line_pair[0]:5}/{line_pair[1]:<5} {percent(line_pair):6.1f}% "
              f"{branch_pair[0]:5}/{branch_pair[1]:<5} {percent(branch_pair):6.1f}%")
    for file_name in sorted(set(glob.glob("rtl/*.sv")) - {key[0] for key in design}):
        print(f"{file_name:34} no counters")
    for key in sorted(design):
        if design[key] == 0 and key not in waived:
            print(f"missed {key[0]}:{key[1]} {key[4]} (lines {format_lines(point_lines[key])})")
    for waiver in waivers:
        print(f"waived {waiver['file']} {waiver['first']}-{waiver['last']}: {waiver['points']} "
              f"counters, {waiver['missed']} missed ({waiver['reason']})")

    # cover points by label, summed over instances
    covers = collections.defaultdict(int)
    for key, count in points.items():
        if key[3] == "user" and key[4]:
            covers[key[4]] += count
    cover_hit = 0
    for name in cover_names:
        if name not in covers:
            problems.append(f"cover point {name} is not in the coverage data")
            continue
        print(f"cover {name}: {covers[name]}")
        if covers[name] == 0:
            problems.append(f"cover point {name} was never hit")
        else:
            cover_hit += 1
    if not cover_names:
        problems.append("the test plan lists no cover points")

    # summary
    for measure, table in (("lines", lines), ("branches", branches)):
        total = [sum(pair[0] for pair in table.values()), sum(pair[1] for pair in table.values())]
        print(f"coverage {measure}: {percent(total):.1f}% ({total[0]} of {total[1]}), "
              f"target {TARGET_PERCENT:.0f}%")
        if total[1] == 0 or percent(total) < TARGET_PERCENT:
            problems.append(f"{measure} below {TARGET_PERCENT:.0f}%")
    print(f"coverage cover points: {cover_hit} of {len(cover_names)} hit")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--testplan", required=True)
    options = parser.parse_args()

    # the counters of every run of the last make test, none missing
    problems = []
    data_files = []
    for name in read_runs(options.runs):
        data = os.path.join(options.build, "dat", name + ".dat")
        if os.path.exists(data):
            data_files.append(data)
        else:
            problems.append(f"run {name} has no coverage data, run make test first")
    print(f"coverage: {len(data_files)} runs of make test")

    if data_files:
        points, point_lines, unparsed = parse_data(merge(data_files, options.build))
        waivers, waiver_problems = read_waivers(options.waivers)
        problems += unparsed + waiver_problems
        problems += report(points, point_lines, waivers, read_cover_points(options.testplan))
    else:
        problems.append("no coverage data")

    for problem in problems:
        print("coverage: " + problem)
    print("coverage: FAIL" if problems else "coverage: PASS")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
