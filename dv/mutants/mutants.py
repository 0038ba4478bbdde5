#!/usr/bin/env python3
"""Draw, apply and run the RTL mutants of the mutant table.

draw:  picks lines with shuf (fixed random source) across the units, half of
       them control logic, and the fault of each line from a fixed operator
       list; appends the new rows to the table.
run:   applies each selected row to a copy of the repository and runs the
       row's test there; a row is killed when the test fails by a check, an
       assertion or the testbench's cycle watchdog. A build error or a
       wall-clock time-out is not a kill.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/table.csv"
WAIVERS = "dv/mutants/waivers.csv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

UNIT_TESTS = {
    "axi": "test-axi",
    "seq": "test-seq",
    "safe_regs": "test-seq",
    "rfft": "test-rfft",
    "dfft": "test-dfft",
    "cfar": "test-dfft",
    "angle": "test-angle",
    "post": "test-angle",
    "ingress": "test-dfe",
    "dfe": "test-dfe",
    "cube_wr": "test-top-capture_512",
}

# fixed operator list, tried in this order on the expression part of a line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    (" & ", " | "), (" | ", " & "), (" + ", " - "), (" - ", " + "),
    (">=", ">"), (" > ", " >= "), (" < ", " <= "),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), ("'1", "'0"), ("'0", "'1"),
    ("!", ""), ("~", ""), (">>>", ">>"), ("<<", ">>"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|count|last|first|done|busy|full|empty|"
    r"req|grant|hold|abort|enable|owner|release|credit|pending)\w*", re.I)
SKIP = re.compile(r"^\s*(//|logic|input|output|localparam|parameter|typedef|import|"
                  r"module|endmodule|end|begin|else\s*begin|endcase|default:|"
                  r"assert|cover|property|endproperty|`|\)|\(|\.\w+\s*\()")


def candidates():
    rows = []
    for unit in sorted(UNIT_TESTS):
        folder = os.path.join("rtl/units", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or "coef_pkg" in name:
                continue
            path = os.path.join(folder, name)
            with open(path) as fh:
                for number, text in enumerate(fh, 1):
                    body = text.split("//")[0].rstrip()
                    if not body.strip() or SKIP.match(body):
                        continue
                    if "=" not in body and not re.search(r"\bif\s*\(", body):
                        continue
                    if fault_for(body) is None:
                        continue
                    if CONTROL_WORDS.search(body) or any(op in body for op in ("==", "!=", "&&", "||")):
                        kind = "control"
                    elif any(op in body for op in (" + ", " - ", "*", ">>", "<<", "^")):
                        kind = "data"
                    else:
                        continue
                    rows.append((unit, kind, path, number, body))
    return rows


def fault_for(line):
    # only touch the expression, never the assignment operator itself
    match = re.match(r"^(\s*(?:assign\s+)?[\w\[\]\.:'\s]+?(?:<=|=)\s*)(.*)$", line)
    if re.search(r"\bif\s*\(", line):
        head, expr = line[:line.index("if")], line[line.index("if"):]
    elif match:
        head, expr = match.group(1), match.group(2)
    else:
        return None
    for old, new in OPERATORS:
        if old in expr:
            return head + expr.replace(old, new, 1)
    return None


def shuf(lines, count, seed):
    source = "dv/mutants/.random_source"
    with open(source, "wb") as fh:
        fh.write((seed * 4096).encode())
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                         input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    os.remove(source)
    return [l for l in out.stdout.splitlines() if l]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as fh:
        return [r for r in csv.DictReader(l for l in fh if not l.startswith("#"))]


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidates() if (c[2], str(c[3])) not in taken]
    picked = []
    for kind, count in (("control", args.count // 2), ("data", args.count - args.count // 2)):
        keys = ["%s:%d" % (c[2], c[3]) for c in pool if c[1] == kind]
        for key in shuf(keys, count, args.seed + kind):
            picked.append(next(c for c in pool if "%s:%d" % (c[2], c[3]) == key))
    # identifiers of rows that left the table (up to M30 so far) are never reused
    next_id = max([int(r["id"][1:]) for r in rows] + [30]) + 1
    for unit, kind, path, number, body in picked:
        rows.append({"id": "M%02d" % next_id, "unit": unit, "kind": kind, "file": path,
                     "line": str(number), "old": body.strip(), "new": fault_for(body).strip(),
                     "test": UNIT_TESTS[unit]})
        next_id += 1
    with open(TABLE, "w", newline="") as fh:
        fh.write("# deliberate test bugs: each row is applied to a copy of the RTL, never to the product\n")
        writer = csv.DictWriter(fh, FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    print("table: %d rows" % len(rows))


def locate(lines, number, old):
    # a line that moved with edits above it is still the drawn line when its text is unique
    if number < len(lines) and old in lines[number]:
        return number
    hits = [i for i, text in enumerate(lines) if old in text]
    return hits[0] if len(hits) == 1 else None


def run_one(row, args):
    copy = os.path.join(args.build, "mutants", row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(".", copy, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(copy, row["file"])
    with open(path) as fh:
        lines = fh.readlines()
    number = locate(lines, int(row["line"]) - 1, row["old"])
    if number is None:
        return row, "GONE", "line no longer matches"
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    with open(path, "w") as fh:
        fh.writelines(lines)
    log = os.path.join(copy, "mutant.log")
    try:
        with open(log, "w") as fh:
            rc = subprocess.call(["make", "--no-print-directory", "-C", copy, row["test"],
                                  "BUILD=build", "JOBS=%d" % args.jobs],
                                 stdout=fh, stderr=subprocess.STDOUT, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return row, "TIMEOUT", "wall-clock limit, not a kill"
    text = open(log, errors="replace").read()
    ran = re.search(r"\d+ passed, \d+ failed|FAIL|watchdog|Assertion|checks", text) is not None
    if rc == 0:
        result = ("SURVIVED", "test passed")
    elif not ran:
        result = ("BUILD-ERROR", "not a kill")
    else:
        result = ("KILLED", "")
    if result[0] == "KILLED" and not args.keep:
        shutil.rmtree(copy, ignore_errors=True)
    return row, result[0], result[1]


def read_waivers():
    if not os.path.exists(WAIVERS):
        return {}
    with open(WAIVERS) as fh:
        return {r[0]: r[1] for r in csv.reader(l for l in fh if not l.startswith("#"))}


def run(args):
    rows = [r for r in read_table() if not args.ids or r["id"] in args.ids]
    waivers = read_waivers()
    if len(waivers) > 2:
        print("mutants: more than two waivers")
        return 1
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        for row, verdict, note in pool.map(lambda r: run_one(r, args), rows):
            if verdict == "SURVIVED" and row["id"] in waivers:
                verdict, note = "WAIVED", waivers[row["id"]]
            counts[verdict] = counts.get(verdict, 0) + 1
            print("%s %-11s %-22s %s:%s %s" % (row["id"], verdict, row["test"], row["file"], row["line"], note))
            sys.stdout.flush()
    killed = counts.get("KILLED", 0)
    waived = counts.get("WAIVED", 0)
    print("mutants: %s" % ", ".join("%d %s" % (v, k.lower()) for k, v in sorted(counts.items())))
    print("mutants: %d of %d killed, %d waived" % (killed, len(rows), waived))
    return 0 if killed + waived == len(rows) else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", default="purlin-rsp")
    r = sub.add_parser("run")
    r.add_argument("ids", nargs="*")
    r.add_argument("--build", default="build")
    r.add_argument("--jobs", type=int, default=2)
    r.add_argument("--parallel", type=int, default=4)
    r.add_argument("--timeout", type=int, default=900)
    r.add_argument("--keep", action="store_true")
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
