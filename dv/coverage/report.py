#!/usr/bin/env python3
"""Per-file line and branch coverage of rtl/, exclusions and the test plan's cover points."""

import argparse
import glob
import os
import re
import sys

REQUIRED_PERCENT = 90.0


def parse_info(path, errors):
    """Hit count of every source line of an lcov file as {file: {line: count}}."""
    lines = {}
    current = None
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            key, _, value = text.partition(":")
            if key == "SF":
                current = os.path.relpath(value)
                lines.setdefault(current, {})
            elif key == "DA" and current:
                line, count = (int(field) for field in value.split(",")[:2])
                lines[current][line] = max(lines[current].get(line, 0), count)
            elif not (key in ("TN", "BRDA", "BRF", "BRH", "LF", "LH") or text in ("", "end_of_record")):
                errors.append(f"{path}:{number}: unparsed line '{text}'")
    return lines


def parse_points(path, errors):
    """Branch arms as {file: {(line, column, arm): count}} and user points as {label: count}.

    Counts are summed over instances, so an arm or cover point is hit when any instance hit it.
    """
    branches = {}
    user = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                errors.append(f"{path}:{number}: unparsed line")
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            count = int(match.group(2))
            if fields.get("t") == "branch":
                arms = branches.setdefault(os.path.relpath(fields["f"]), {})
                key = (int(fields["l"]), int(fields["n"]), fields.get("o", ""))
                arms[key] = arms.get(key, 0) + count
            elif fields.get("t") == "user":
                label = fields.get("o", "")
                user[label] = user.get(label, 0) + count
    return branches, user


def parse_exclusions(path, errors):
    """Rows of file, place, reason and row number. A place is a line, a range or NAME()."""
    rows = []
    if not os.path.exists(path):
        errors.append(f"exclusion list {path} is missing")
        return rows
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or not re.fullmatch(r"\d+(-\d+)?|\w+\(\)", parts[1]):
                errors.append(f"{path}:{number}: needs a file, a line, a range or a "
                              f"function name with (), and a reason")
                continue
            rows.append((parts[0], parts[1], parts[2], number))
    return rows


def find_lines(name, place):
    """First and last line of a place in a source file, or an error text.

    NAME() stands for the function or task of that name, from its header to its end, so
    the row follows the code when lines above it are added or removed.
    """
    match = re.fullmatch(r"(\d+)(?:-(\d+))?", place)
    if match:
        return int(match.group(1)), int(match.group(2) or match.group(1)), None
    routine = place[:-2]
    source = open(name).read().splitlines()
    header = re.compile(rf"^\s*(function|task)\b.*\b{routine}\s*\(")
    starts = [index for index, text in enumerate(source) if header.search(text)]
    if len(starts) != 1:
        return 0, 0, f"{len(starts)} functions or tasks named {routine} in {name}"
    kind = header.search(source[starts[0]]).group(1)
    for index in range(starts[0] + 1, len(source)):
        if re.match(rf"^\s*end{kind}\b", source[index]):
            return starts[0] + 1, index + 1, None
    return 0, 0, f"no end{kind} after {routine} in {name}"


def plan_cover_points(path, errors):
    """Cover point names from the Cover points table of the test plan."""
    if not os.path.exists(path):
        errors.append(f"test plan {path} is missing")
        return []
    text = open(path).read()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]{3,}\n|\Z)", text, re.M | re.S)
    if not match:
        errors.append(f"{path} has no Cover points section")
        return []
    names = re.findall(r"``(\w+_c)``", match.group(1))
    if not names:
        errors.append(f"{path}: no cover point names in the Cover points section")
    return list(dict.fromkeys(names))


def list_sources(filelist):
    with open(filelist) as handle:
        return [os.path.normpath(line.strip()) for line in handle
                if line.strip().endswith(".sv") and not line.startswith("+")]


def ranges(numbers):
    out = []
    for number in sorted(numbers):
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--line-info")
    parser.add_argument("--branch-info")
    parser.add_argument("--data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--logs", default="")
    parser.add_argument("--failed", action="append", default=[])
    parser.add_argument("--known", action="append", default=[])
    parser.add_argument("--filelist", action="append", default=[])
    parser.add_argument("--error", action="append", default=[])
    args = parser.parse_args()
    errors = list(args.error)

    # Source lines of line and branch points, then branch arms and cover points
    lines, branches, user = {}, {}, {}
    for path in filter(None, (args.line_info, args.branch_info)):
        for name, counts in parse_info(path, errors).items():
            merged = lines.setdefault(name, {})
            for line, count in counts.items():
                merged[line] = max(merged.get(line, 0), count)
    if args.data:
        branches, user = parse_points(args.data, errors)
    lines = {f: v for f, v in lines.items() if f.startswith("rtl/")}
    branches = {f: v for f, v in branches.items() if f.startswith("rtl/")}

    # Exclusions, checked against files that were measured at all
    excluded = []
    for name, place, reason, number in parse_exclusions(args.exclusions, errors):
        where = f"{args.exclusions}:{number}"
        if not os.path.exists(name):
            errors.append(f"{where}: {name} does not exist")
            continue
        first, last, problem = find_lines(name, place)
        if problem:
            errors.append(f"{where}: {problem}")
            continue
        if name not in lines and name not in branches:
            continue
        span = range(first, last + 1)
        line_hits = {n: lines.get(name, {}).pop(n) for n in span if n in lines.get(name, {})}
        arm_hits = {k: branches.get(name, {}).pop(k) for k in list(branches.get(name, {}))
                    if k[0] in span}
        if not line_hits and not arm_hits:
            errors.append(f"{where}: no coverage point in {name} {first}-{last}, stale exclusion")
        reached = sorted({n for n, c in line_hits.items() if c} |
                         {k[0] for k, c in arm_hits.items() if c})
        if reached:
            errors.append(f"{where}: excluded lines {ranges(reached)} of {name} were reached")
        label = f"{place} at {first}-{last}" if place.endswith("()") else f"{first}-{last}"
        excluded.append(f"  {name} {label}: {len(line_hits)} lines, {len(arm_hits)} arms, "
                        f"{reason}")

    # Files of the shipped lists that no passing test simulated
    shipped = set()
    for filelist in sorted(glob.glob("rtl/*/sw_*.f")):
        shipped.update(list_sources(filelist))
    compiled = set()
    for filelist in set(args.filelist):
        if os.path.exists(filelist):
            compiled.update(list_sources(filelist))
        else:
            errors.append(f"file list {filelist} is missing")
    measured = set(lines) | set(branches)
    no_points = []
    for name in sorted(shipped - measured):
        has_logic = os.path.exists(name) and re.search(r"^\s*always", open(name).read(), re.M)
        if name in compiled and not has_logic:
            no_points.append(name)
        else:
            errors.append(f"{name} was not simulated by any passing test")

    # Per-file table
    print("Tests not counted (failed or not run):" if args.failed else "Every test passed.")
    for name in args.failed:
        known = ", a known failure" if name in args.known else ""
        print(f"  {name}  log {os.path.join(args.logs, name + '.log')}{known}")
    print()
    print(f"{'file':44} {'lines':>18} {'branches':>18}")
    line_hit = line_total = arm_hit = arm_total = 0
    for name in sorted(measured):
        file_lines = lines.get(name, {})
        file_arms = branches.get(name, {})
        lh = sum(1 for c in file_lines.values() if c)
        bh = sum(1 for c in file_arms.values() if c)
        line_hit += lh
        line_total += len(file_lines)
        arm_hit += bh
        arm_total += len(file_arms)
        print(f"{name:44} {lh:>5}/{len(file_lines):<5} {percent(lh, len(file_lines)):5.1f}%"
              f" {bh:>5}/{len(file_arms):<5} {percent(bh, len(file_arms)):5.1f}%")
    for name in no_points:
        print(f"{name:44} {'no points':>18} {'no points':>18}")
    print(f"{'total':44} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
          f" {arm_hit:>5}/{arm_total:<5} {percent(arm_hit, arm_total):5.1f}%")
    print()
    print(f"Excluded by {args.exclusions}:")
    print("\n".join(excluded) if excluded else "  nothing")

    # Uncovered lines and branch arms
    print()
    print("Uncovered lines and branches:")
    for name in sorted(measured):
        missed = [n for n, c in lines.get(name, {}).items() if not c]
        arms = sorted(k for k, c in branches.get(name, {}).items() if not c)
        if missed:
            print(f"  {name} lines {ranges(missed)}")
        if arms:
            text = ", ".join(f"{line} {arm}" for line, _, arm in arms)
            print(f"  {name} branches {text}")

    # Cover points of the test plan
    print()
    print("Cover points:")
    points = plan_cover_points(args.plan, errors)
    points_hit = 0
    for name in points:
        count = user.get(name)
        if count:
            points_hit += 1
        state = "not in the coverage data" if count is None else f"hit {count}"
        print(f"  {name:28} {state}")
        if not count:
            errors.append(f"cover point {name} was never hit")

    line_percent = percent(line_hit, line_total)
    branch_percent = percent(arm_hit, arm_total)
    if line_total == 0:
        errors.append("no line points were measured")
    if line_percent < REQUIRED_PERCENT:
        errors.append(f"line coverage {line_percent:.1f}% is below {REQUIRED_PERCENT:.0f}%")
    if branch_percent < REQUIRED_PERCENT:
        errors.append(f"branch coverage {branch_percent:.1f}% is below {REQUIRED_PERCENT:.0f}%")

    print()
    for error in errors:
        print(f"FAIL {error}")
    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"cover points {points_hit}/{len(points)}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
