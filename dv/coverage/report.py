#!/usr/bin/env python3
"""Merge the coverage data of a test run and report line, branch and cover-point figures of the RTL."""
import argparse
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

TARGET_PERCENT = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path, only_user=False):
    points = []
    with open(path, errors="replace") as fh:
        for number, line in enumerate(fh, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            if only_user and "v_user/" not in line:
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise ValueError("%s:%d: unparsed line" % (path, number))
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            fields["count"] = int(match.group(2))
            fields["f"] = os.path.relpath(os.path.abspath(fields["f"]))
            points.append(fields)
    return points


def read_exclusions(path):
    exclusions = []
    errors = []
    with open(path) as fh:
        for number, line in enumerate(fh, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            place, _, reason = line.partition(" ")
            match = re.fullmatch(r"([^:]+):(\d+)(?:-(\d+))?(?::(\w+))?", place)
            if not match or not reason.strip():
                errors.append("%s:%d: needs path:line[-line][:kind] and a reason" % (path, number))
                continue
            first = int(match.group(2))
            exclusions.append({"file": match.group(1), "first": first, "last": int(match.group(3) or first),
                               "kind": match.group(4), "where": "%s:%d" % (path, number), "used": 0})
    return exclusions, errors


def excluded(point, exclusions):
    for rule in exclusions:
        if (point["f"] == rule["file"] and rule["first"] <= int(point["l"]) <= rule["last"]
                and rule["kind"] in (None, point.get("o"))):
            rule["used"] += 1
            return True
    return False


def unit_of(path):
    parts = path.split(os.sep)
    if len(parts) > 2 and parts[1] == "units":
        return parts[2]
    if len(parts) > 2 and parts[1] == "prim":
        return "prim"
    return "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-files", required=True)
    parser.add_argument("--no-rtl", nargs="*", default=[])
    parser.add_argument("--out", required=True)
    parser.add_argument("--known-unhit", default=None)
    args = parser.parse_args()
    problems = []

    # targets and their data
    listing = os.path.join(args.data, "targets.txt")
    if not os.path.exists(listing):
        print("coverage: FAIL, no test run with coverage (%s missing)" % listing)
        return 1
    with open(listing) as fh:
        targets = [line.split()[0] for line in fh if line.strip()]
    files = {}
    for target in targets:
        files[target] = sorted(glob.glob(os.path.join(args.data, glob.escape(target) + ".*.dat")))
        if not files[target] and target not in args.no_rtl:
            problems.append("no coverage data from %s" % target)
    data = [path for target in targets for path in files[target]]
    if not data:
        print("coverage: FAIL, no coverage data in %s" % args.data)
        return 1

    # merge
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + data, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        print("coverage: FAIL, verilator_coverage could not merge the data")
        return 1
    points = read_points(merged)

    exclusions, errors = read_exclusions(args.exclusions)
    problems += errors

    # lines and branches of the rtl, summed over instances
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    branches = collections.defaultdict(int)
    users = collections.defaultdict(int)
    for point in points:
        kind = point.get("t")
        if kind == "user" and fnmatch.fnmatch(point["f"], args.cover_files):
            users[(point["f"], point["o"])] += point["count"]
            continue
        if not point["f"].startswith("rtl" + os.sep):
            continue
        if kind not in ("line", "branch"):
            problems.append("%s:%s: unknown coverage point type %s" % (point["f"], point["l"], kind))
            continue
        if kind == "line" and point.get("o") not in BRANCH_KINDS | {"block"}:
            problems.append("%s:%s: unknown line point %s" % (point["f"], point["l"], point.get("o")))
            continue
        if excluded(point, exclusions):
            continue
        if "S" in point:
            for number in parse_lines(point["S"]):
                lines[point["f"]][number] += point["count"]
        if kind == "branch" or point.get("o") in BRANCH_KINDS:
            branches[(point["f"], int(point["l"]), int(point.get("n", 0)), point["o"])] += point["count"]
    for rule in exclusions:
        if not rule["used"]:
            problems.append("%s: exclusion matches no coverage point" % rule["where"])

    # figures by unit
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for path, counts in lines.items():
        row = table[unit_of(path)]
        for number, count in counts.items():
            row[0] += 1
            row[1] += count > 0
            if not count:
                missed.append((path, number, 0, "line"))
    for (path, number, column, kind), count in branches.items():
        row = table[unit_of(path)]
        row[2] += 1
        row[3] += count > 0
        if not count:
            missed.append((path, number, column, kind))
    with open(os.path.join(args.out, "missed.txt"), "w") as fh:
        for path, number, column, kind in sorted(missed):
            fh.write("%s:%d %s\n" % (path, number, kind if kind == "line" else "%s column %d" % (kind, column)))

    total = [sum(row[k] for row in table.values()) for k in range(4)]
    report = ["%-10s %8s %8s %7s %9s %8s %7s" % ("unit", "lines", "hit", "%", "branches", "hit", "%")]
    for unit in sorted(table) + ["all"]:
        row = total if unit == "all" else table[unit]
        report.append("%-10s %8d %8d %6.1f%% %9d %8d %6.1f%%" % (unit, row[0], row[1], percent(row[1], row[0]),
                                                                 row[2], row[3], percent(row[3], row[2])))

    # cover points and the targets that hit them
    hits = collections.defaultdict(set)
    for target in targets:
        for path in files[target]:
            for point in read_points(path, only_user=True):
                if point["count"] and fnmatch.fnmatch(point["f"], args.cover_files):
                    hits[(point["f"], point["o"])].add(target)
    with open(os.path.join(args.out, "cover_points.txt"), "w") as fh:
        for key in sorted(users):
            fh.write("%-40s %8d  %s\n" % (key[1], users[key], " ".join(sorted(hits[key])) or "-"))
    unhit = sorted(label for (path, label), count in users.items() if not count)
    if not users:
        problems.append("no cover points in %s" % args.cover_files)

    line_percent = percent(total[1], total[0])
    branch_percent = percent(total[3], total[2])
    if line_percent < TARGET_PERCENT:
        problems.append("line coverage %.1f %% is below %.0f %%" % (line_percent, TARGET_PERCENT))
    if branch_percent < TARGET_PERCENT:
        problems.append("branch coverage %.1f %% is below %.0f %%" % (branch_percent, TARGET_PERCENT))
    # cover points listed as known issues are reported and do not fail the target
    known = {}
    if args.known_unhit:
        with open(args.known_unhit) as fh:
            for number, line in enumerate(fh, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                label, _, reason = line.partition(" ")
                if not reason.strip():
                    problems.append("%s:%d: a listed cover point needs a reason" % (args.known_unhit, number))
                known[label] = reason.strip()
    labels = {label for (path, label) in users}
    for label in sorted(set(known) - labels):
        problems.append("listed cover point %s does not exist" % label)
    for label in sorted(set(known) & labels - set(unhit)):
        print("coverage: %s is listed as not hit but was hit" % label)
    for label in unhit:
        if label in known:
            print("coverage: KNOWN, %s not hit: %s" % (label, known[label]))
    unlisted = [label for label in unhit if label not in known]
    if unlisted:
        problems.append("%d of %d cover points never hit: %s" % (len(unlisted), len(users), " ".join(unlisted)))

    print("\n".join(report))
    print("coverage: %d tests, %d data files, %d exclusions, %d of %d cover points hit" %
          (len(targets), len(data), len(exclusions), len(users) - len(unhit), len(users)))
    print("coverage: lines %.1f %%, branches %.1f %% (target %.0f %% each)" %
          (line_percent, branch_percent, TARGET_PERCENT))
    for problem in problems:
        print("coverage: FAIL, " + problem)
    print("coverage: %s" % ("FAIL" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
