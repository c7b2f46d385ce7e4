#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
from collections import defaultdict

KEY_SEP = "\x01"
VALUE_SEP = "\x02"


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for raw in data:
            if not raw.startswith("C '"):
                continue
            text, count = raw.rstrip("\n").rsplit(" ", 1)
            fields = {}
            for item in text[3:-1].split(KEY_SEP):
                if VALUE_SEP in item:
                    key, value = item.split(VALUE_SEP, 1)
                    fields[key] = value
            points.append((raw, fields, int(count)))
    return points


def relative(path, root):
    path = os.path.normpath(path)
    return os.path.relpath(path, root) if path.startswith(root + os.sep) else path


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, raw in enumerate(table, 1):
            line = raw.strip()
            if line and not line.startswith("#"):
                rows.append((number, line))
    return rows


# EXCLUSIONS
# A row names a file, a line, the point kind (line, or the branch arm such as if,
# else, cond_then, cond_else, case) and a piece of that line's text, which keeps
# a row from drifting onto other code when the file changes.
def apply_exclusions(points, rows, root, errors):
    removed = set()
    used = []
    for number, line in rows:
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 5 or not all(parts):
            errors.append(f"exclusions line {number}: expected file | line | point | text | reason")
            continue
        file_name, line_text, kind, snippet, reason = parts
        try:
            source = open(os.path.join(root, file_name), encoding="utf-8").read().split("\n")
            at = int(line_text)
        except (OSError, ValueError) as err:
            errors.append(f"exclusions line {number}: {err}")
            continue
        if at < 1 or at > len(source) or snippet not in source[at - 1]:
            errors.append(f"exclusions line {number}: {file_name}:{at} no longer holds '{snippet}'")
            continue
        matched = 0
        for index, (_, fields, _) in enumerate(points):
            if relative(fields.get("f", ""), root) != file_name or fields.get("l") != str(at):
                continue
            if kind == "line" and fields.get("t") == "line":
                pass
            elif fields.get("t") == "branch" and fields.get("o") == kind:
                pass
            else:
                continue
            removed.add(index)
            matched += 1
        if matched == 0:
            errors.append(f"exclusions line {number}: no {kind} point at {file_name}:{at}")
            continue
        used.append((file_name, at, kind, matched, reason))
    return removed, used


# LINES AND BRANCHES
# Lines are the DA records of verilator_coverage's lcov output. Branch arms are
# the branch points of the merged data, one per file, line, column and arm, summed
# over the instances and benches that hold them.
def sum_lines(path, root):
    files = defaultdict(dict)
    current = None
    with open(path, encoding="utf-8") as info:
        for raw in info:
            line = raw.strip()
            if line.startswith("SF:"):
                current = files[relative(line[3:], root)]
            elif line.startswith("DA:") and current is not None:
                number, count = (int(value) for value in line[3:].split(",")[:2])
                current[number] = max(current.get(number, 0), count)
    return files


def sum_arms(points, removed, root):
    files = defaultdict(lambda: defaultdict(int))
    for index, (_, fields, count) in enumerate(points):
        if index in removed or fields.get("t") != "branch":
            continue
        key = (fields.get("l"), fields.get("n"), fields.get("o"))
        files[relative(fields.get("f", ""), root)][key] += count
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    root = os.path.normpath(args.root)
    errors = []

    points = read_points(args.data)
    if not points:
        print(f"coverage FAIL: no points in {args.data}")
        return 1

    # FILTER AND ANNOTATE
    removed, used = apply_exclusions(points, read_table(args.exclusions), root, errors)
    kept = os.path.join(args.out, "kept.dat")
    with open(kept, "w", encoding="utf-8") as data:
        data.write("# SystemC::Coverage-3\n")
        for index, (raw, _, _) in enumerate(points):
            if index not in removed:
                data.write(raw)
    info = os.path.join(args.out, "kept.info")
    for command in (["verilator_coverage", "--write-info", info, kept],
                    ["verilator_coverage", "--annotate-min", "1", "--annotate", os.path.join(args.out, "annotate"),
                     kept]):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            print(f"coverage FAIL: {' '.join(command)}: {result.stderr.strip()[:400]}")
            return 1

    # PER FILE
    files = sum_lines(info, root)
    branches = sum_arms(points, removed, root)
    rtl = sorted(name for name in files if name.startswith("rtl/") and not name.startswith("rtl/chk/"))
    if not rtl:
        errors.append("no design file in the coverage data")
    print(f"{'file':28} {'lines':>16} {'branches':>16}")
    line_hit = line_total = arm_hit = arm_total = 0
    for name in rtl:
        lines = files[name]
        arms = branches[name]
        hit_l = sum(1 for count in lines.values() if count > 0)
        hit_b = sum(1 for count in arms.values() if count > 0)
        line_hit += hit_l
        line_total += len(lines)
        arm_hit += hit_b
        arm_total += len(arms)
        print(f"{name[4:]:28} {hit_l:5}/{len(lines):<5} {percent(hit_l, len(lines)):5.1f}%"
              f" {hit_b:5}/{len(arms):<5} {percent(hit_b, len(arms)):5.1f}%")
    line_pct = percent(line_hit, line_total)
    arm_pct = percent(arm_hit, arm_total)
    print(f"{'total':28} {line_hit:5}/{line_total:<5} {line_pct:5.1f}% {arm_hit:5}/{arm_total:<5} {arm_pct:5.1f}%")
    for name, pct in (("lines", line_pct), ("branches", arm_pct)):
        if pct < args.target:
            errors.append(f"{name} {pct:.1f}% under the target of {args.target:.0f}%")

    print(f"\nexcluded points ({len(used)} rows, {len(removed)} points):")
    for file_name, at, kind, matched, reason in used:
        print(f"  {file_name}:{at} {kind} ({matched}): {reason}")

    # COVER POINTS
    # The checkers share some point names with the test plan, so their own
    # cover statements are left out.
    hits = defaultdict(int)
    seen = set()
    for _, fields, count in points:
        if fields.get("t") == "user" and not relative(fields.get("f", ""), root).startswith("rtl/chk/"):
            hits[fields.get("o", "")] += count
            seen.add(fields.get("o", ""))
    print("\ncover points:")
    for number, line in read_table(args.points):
        name = line.split()[0]
        if name not in seen:
            errors.append(f"cover point {name} is not in the coverage data")
            print(f"  {name:32} absent")
        else:
            print(f"  {name:32} {hits[name]}")
            if hits[name] == 0:
                errors.append(f"cover point {name} never hit")

    for error in errors:
        print(f"coverage FAIL: {error}")
    if not errors:
        print(f"coverage PASS: lines {line_pct:.1f}%, branches {arm_pct:.1f}%, every cover point hit")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
