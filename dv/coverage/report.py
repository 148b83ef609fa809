#!/usr/bin/env python3
"""Line, branch and cover-point figures of a merged Verilator coverage run.

usage: report.py MERGED.dat MERGED.info EXCLUSIONS COVER_SOURCE

Line and branch figures come from the lcov export of verilator_coverage, limited to the
files under rtl/. Cover points are the user points of the merged data. The script exits 1
when a figure is under its target, when any cover point named in COVER_SOURCE has no hit,
or when anything it reads is missing or cannot be parsed.
"""

import collections
import pathlib
import re
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
RTL_PREFIX = "rtl/"


def die(message):
    print(f"report: {message}", file=sys.stderr)
    sys.exit(1)


def rtl_name(path):
    path = path.replace("\\", "/")
    index = path.rfind("/" + RTL_PREFIX)
    if path.startswith(RTL_PREFIX):
        return path
    if index >= 0:
        return path[index + 1:]
    return None


def read_info(path):
    """lines[file][line] = count, branches[file][(line, block, branch)] = count"""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("TN:"):
            continue
        if text.startswith("SF:"):
            current = rtl_name(text[3:])
        elif text == "end_of_record":
            current = None
        elif text.startswith("DA:"):
            fields = text[3:].split(",")
            if len(fields) < 2:
                die(f"{path}:{number}: cannot parse '{text}'")
            if current:
                line, count = int(fields[0]), int(fields[1])
                lines[current][line] = max(lines[current].get(line, 0), count)
        elif text.startswith("BRDA:"):
            fields = text[5:].split(",")
            if len(fields) != 4:
                die(f"{path}:{number}: cannot parse '{text}'")
            if current:
                count = 0 if fields[3] == "-" else int(fields[3])
                key = (int(fields[0]), fields[1], fields[2])
                branches[current][key] = branches[current].get(key, 0) + count
        elif re.match(r"^(FN|FNDA|FNF|FNH|LF|LH|BRF|BRH):", text):
            continue
        else:
            die(f"{path}:{number}: unexpected line '{text}'")
    return lines, branches


def read_points(path):
    """every point of the merged data as (dict of keys, count)"""
    points = []
    for number, text in enumerate(pathlib.Path(path).read_text(errors="replace").splitlines(), 1):
        if not text.startswith("C '"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if not match:
            die(f"{path}:{number}: cannot parse a coverage point")
        keys = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                keys[key] = value
        points.append((keys, int(match.group(2))))
    if not points:
        die(f"{path}: no coverage points")
    return points


def read_exclusions(path):
    """(file, line) -> (text, reason); each entry is FILE:LINE | TEXT | REASON"""
    entries = {}
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in text.split(" | ")]
        if len(fields) != 3 or not fields[2]:
            die(f"{path}:{number}: expected 'FILE:LINE | TEXT | REASON'")
        where = fields[0].rsplit(":", 1)
        if len(where) != 2 or not where[1].isdigit():
            die(f"{path}:{number}: bad location '{fields[0]}'")
        entries[(where[0], int(where[1]))] = (fields[1], fields[2])
    return entries


def check_exclusions(entries):
    """every exclusion must still name its line, or the target fails"""
    moved = []
    for (name, line), (text, _) in sorted(entries.items()):
        source = pathlib.Path(name)
        if not source.is_file():
            moved.append(f"{name}:{line}: file is gone")
            continue
        content = source.read_text().splitlines()
        if line > len(content) or content[line - 1].strip() != text:
            moved.append(f"{name}:{line}: the line no longer reads '{text}'")
    return moved


def cover_names(path):
    names = re.findall(r"^\s*(cover_\w+)\s*:", pathlib.Path(path).read_text(), re.M)
    if not names:
        die(f"{path}: no cover points found")
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    if len(sys.argv) != 5:
        die("usage: report.py MERGED.dat MERGED.info EXCLUSIONS COVER_SOURCE")
    data, info, exclusion_file, cover_source = sys.argv[1:]
    for path in (data, info, exclusion_file, cover_source):
        if not pathlib.Path(path).is_file():
            die(f"{path} is missing")

    lines, branches = read_info(info)
    if not lines:
        die(f"{info}: no line records for files under {RTL_PREFIX}")
    exclusions = read_exclusions(exclusion_file)
    moved = check_exclusions(exclusions)

    ok = True
    totals = [0, 0, 0, 0]
    excluded_lines = 0
    excluded_branches = 0
    print(f"{'file':32} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for name in sorted(set(lines) | set(branches)):
        file_lines = {
            line: count for line, count in lines[name].items() if (name, line) not in exclusions
        }
        file_branches = {
            key: count for key, count in branches[name].items()
            if (name, key[0]) not in exclusions
        }
        excluded_lines += len(lines[name]) - len(file_lines)
        excluded_branches += len(branches[name]) - len(file_branches)
        line_hit = sum(1 for count in file_lines.values() if count > 0)
        branch_hit = sum(1 for count in file_branches.values() if count > 0)
        totals[0] += line_hit
        totals[1] += len(file_lines)
        totals[2] += branch_hit
        totals[3] += len(file_branches)
        print(f"{name:32} {line_hit:6}/{len(file_lines):<6} "
              f"{percent(line_hit, len(file_lines)):6.1f} "
              f"{branch_hit:6}/{len(file_branches):<6} "
              f"{percent(branch_hit, len(file_branches)):6.1f}")

    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"lines: {totals[0]} of {totals[1]} hit, {line_percent:.2f}% "
          f"(target {LINE_TARGET:.0f}%, {excluded_lines} excluded)")
    print(f"branches: {totals[2]} of {totals[3]} hit, {branch_percent:.2f}% "
          f"(target {BRANCH_TARGET:.0f}%, {excluded_branches} excluded)")
    if totals[1] == 0 or totals[3] == 0:
        print("FAIL no lines or no branches were measured")
        ok = False
    if line_percent < LINE_TARGET:
        print("FAIL line coverage below target")
        ok = False
    if branch_percent < BRANCH_TARGET:
        print("FAIL branch coverage below target")
        ok = False
    for text in moved:
        print(f"FAIL exclusion {text}")
        ok = False

    # cover points: every labelled point, summed over its instances
    hits = collections.defaultdict(int)
    for keys, count in read_points(data):
        if not keys.get("page", "").startswith("v_user/"):
            continue
        label = keys.get("o", "")
        match = re.search(r"(cover_\w+)", label)
        if not match:
            continue
        hits[match.group(1)] += count
    expected = cover_names(cover_source)
    missed = []
    for name in expected:
        if name not in hits:
            print(f"FAIL cover point {name} is not in the coverage data")
            ok = False
            continue
        print(f"cover {name:40} {hits[name]}")
        if hits[name] == 0:
            missed.append(name)
    for key in missed:
        print(f"FAIL cover point {key} was not hit")
        ok = False
    print(f"cover points: {len([k for k in hits if hits[k] > 0])} of {len(hits)} hit")
    print("PASS coverage" if ok else "FAIL coverage")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
