#!/usr/bin/env python3
"""Draw the RTL mutants of the mutant table and run them against their tests."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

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


# testbench of each test and the make target that builds it
def bench_of(test):
    return "top" if test.startswith("test-top-") else test[len("test-"):]


BUILD_TARGETS = {
    "top": "build-top",
    "seq": "build/seq/Vseq_tb",
    "angle": "build/angle/Vprs_angle_tb",
    "angle-reduced": "build/angle_reduced/Vprs_angle_tb",
    "dfft": "dfft-build",
    "dfft-reduced": "build/dfft_reduced/Vprs_dfft_tb",
    "rfft": "build/rfft/Vprs_rfft_tb",
    "rfft-reduced": "build/rfft_reduced_7/Vprs_rfft_tb",
    "axi": "build/axi/Vprs_axi_tb",
    "dfe": "build/dfe/Vprs_dfe_tb",
}

# compile settings of the copies, passed to every make call in a copy so that a test target never rebuilds;
# the Verilator library is not optimized, because the runs spend almost no time in it
SPLIT = "--output-split 20000 --output-split-cfuncs 4000"
UNIT_OPT = {"seq": "-O1", "axi": "-O1", "rfft": "-O1", "dfe": "-O1", "angle": "-O2", "dfft": "-O1",
            "dfft-reduced": "-O1"}
TOP_OPT = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
TOP_HARNESS_OPT = "-O1"


def included_sources(root, path, seen):
    # the source itself and the sources of the local headers it includes, as paths below root
    if path in seen or not os.path.exists(os.path.join(root, path)):
        return
    seen.add(path)
    with open(os.path.join(root, path)) as fh:
        for name in re.findall(r'^#include "(\w+)\.h"', fh.read(), re.M):
            for folder in ("dv/tests/top", "dv/tb"):
                for suffix in (".h", ".cpp"):
                    included_sources(root, os.path.join(folder, name + suffix), seen)


def top_sources(copy, rows):
    # the top-level binary of a copy holds only the case files of its rows, so that the other cases are not
    # compiled; the cases register themselves, and a case that is missing fails the run as unknown
    cases = {r["test"][len("test-top-"):] for r in rows}
    seen = set()
    for folder in ("dv/tests/top", "dv/tb"):
        for name in sorted(os.listdir(os.path.join(copy, folder))):
            path = os.path.join(folder, name)
            if not name.endswith(".cpp"):
                continue
            with open(os.path.join(copy, path)) as fh:
                text = fh.read()
            registered = set(re.findall(r'CaseRegistration\s+\w+\(\s*"(\w+)"', text))
            if folder == "dv/tb" or registered & cases or "int main(" in text:
                included_sources(copy, path, seen)
    model = sorted(os.path.join("dv/model", n) for n in os.listdir(os.path.join(copy, "dv/model"))
                   if n.startswith("prs_model") and n.endswith(".cpp"))
    return sorted(p for p in seen if p.endswith(".cpp")) + model


def make_variables(copy, bench, rows):
    if bench == "top":
        return ["VTOP_SPLIT=" + SPLIT, "VTOP_OPT=" + TOP_OPT, "TOP_CXX_OPT=" + TOP_HARNESS_OPT,
                "TOP_CPP=" + " ".join(top_sources(copy, rows))]
    # the unit copies share one build of Verilator's run-time library, beside the copies
    return ['VERILATOR_OPT=%s -MAKEFLAGS "OPT_FAST=%s OPT_SLOW=-O0 OPT_GLOBAL=-O0"'
            % (SPLIT, UNIT_OPT.get(bench, "-O2")),
            "VLIB_DIR=" + os.path.join(os.path.dirname(copy), "verilated")]


# the selector comes from a file rather than a plusarg, because the top-level harness does not pass its
# command line on to the model
SELECT_FILE = "build/mutant_select"


class SchemaError(Exception):
    pass


def strip_comment(text):
    body, newline = (text[:-1], "\n") if text.endswith("\n") else (text, "")
    return body.split("//")[0].rstrip() + newline


def closing(text, start, stop):
    # index of the first stop character at depth zero from start
    depth = 0
    for index in range(start, len(text)):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0 and char in stop:
                return index
            depth -= 1
        elif depth == 0 and char in stop:
            return index
    return None


def expression(text, column):
    # the if condition, or the right-hand side of the assignment up to its semicolon
    statement = text[column:]
    condition = re.match(r"(?:end\s+)?(?:else\s+)?if\s*\(", statement)
    if condition:
        start = column + condition.end()
        end = closing(text, start, ")")
    else:
        match = re.match(r"((?:assign\s+)?[\w\[\]\.:'\s]+?(?:<=|=)\s*)", statement)
        if not match:
            raise SchemaError("no if condition or assignment")
        start = column + match.end()
        end = closing(text, start, ";")
    if end is None:
        raise SchemaError("statement does not end within the lines read")
    return start, end


def schema_edit(lines, number, row, selector):
    # the statement from the row's line to its end, comments removed
    span = [strip_comment(l) for l in lines[number:number + 12]]
    first = span[0]
    column = first.find(row["old"])
    if column < 0:
        raise SchemaError("old text not on the line")
    old_text = "".join(span)
    new_text = first[:column] + row["new"] + first[column + len(row["old"]):] + "".join(span[1:])
    old_start, old_end = expression(old_text, column)
    new_start, new_end = expression(new_text, column)
    if old_text[:old_start] != new_text[:new_start] or old_text[old_end:] != new_text[new_end:]:
        raise SchemaError("the fault reaches outside the expression")
    if old_text[old_start:old_end] == new_text[new_start:new_end]:
        raise SchemaError("the fault does not change the expression")
    last = number + old_text[:old_end].count("\n")
    rest = old_text[old_end:].split("\n", 1)[0]
    text = "%s(prs_mutant_sel == %d ? (%s) : (%s))%s\n" % (
        old_text[:old_start], selector, new_text[new_start:new_end], old_text[old_start:old_end], rest)
    return number, last, text


def header_end(lines):
    # line index of the semicolon that closes the module header
    start = next((i for i, l in enumerate(lines) if re.match(r"\s*module\b", l)), None)
    if start is None:
        raise SchemaError("module header not found")
    opened = False
    depth = 0
    for index in range(start, len(lines)):
        for char in strip_comment(lines[index]):
            if char == "(":
                depth += 1
                opened = True
            elif char == ")":
                depth -= 1
            elif char == ";" and depth == 0 and opened:
                return index
    raise SchemaError("module header not closed")


def selector_lines(path):
    return [
        "  int prs_mutant_sel = 0;\n",
        "  initial begin\n",
        "    int prs_mutant_file;\n",
        "    prs_mutant_file = $fopen(\"%s\", \"r\");\n" % path,
        "    if (prs_mutant_file != 0) begin\n",
        "      void'($fscanf(prs_mutant_file, \"%d\", prs_mutant_sel));\n",
        "      $fclose(prs_mutant_file);\n",
        "    end\n",
        "  end\n",
    ]


# the copy takes the source folders only, so that a build folder of any name is never copied into itself
SOURCE_ENTRIES = ("Makefile", "rtl", "dv", "syn", "include")


def copy_repository(copy):
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for entry in SOURCE_ENTRIES:
        if os.path.isdir(entry):
            shutil.copytree(entry, os.path.join(copy, entry), ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy2(entry, copy)
    os.makedirs(os.path.join(copy, "build"), exist_ok=True)


def apply_schema(copy, rows):
    # every row of the testbench goes behind the selector in one copy; returns the rows left out
    left_out = {}
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    select = os.path.abspath(os.path.join(copy, SELECT_FILE))
    for name, file_rows in by_file.items():
        path = os.path.join(copy, name)
        if not os.path.exists(path):
            for row in file_rows:
                left_out[row["id"]] = ("GONE", "file no longer exists")
            continue
        with open(path) as fh:
            lines = fh.readlines()
        edits = []
        for row in file_rows:
            number = locate(lines, int(row["line"]) - 1, row["old"])
            if number is None:
                left_out[row["id"]] = ("GONE", "line no longer matches")
                continue
            try:
                edits.append(schema_edit(lines, number, row, int(row["id"][1:])) + (row["id"],))
            except SchemaError as error:
                left_out[row["id"]] = ("SCHEMA-ERROR", str(error) + ", not a kill")
        edits.sort()
        for before, after in zip(edits, edits[1:]):
            if after[0] <= before[1]:
                raise SchemaError("%s and %s share a statement" % (before[3], after[3]))
        for first, last, text, _ in reversed(edits):
            lines[first:last + 1] = [text]
        if edits:
            end = header_end(lines)
            lines[end + 1:end + 1] = selector_lines(select)
        with open(path, "w") as fh:
            fh.writelines(lines)
    return left_out


def apply_plain(copy, row):
    path = os.path.join(copy, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as fh:
        lines = fh.readlines()
    number = locate(lines, int(row["line"]) - 1, row["old"])
    if number is None:
        return False
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    with open(path, "w") as fh:
        fh.writelines(lines)
    return True


def make(copy, target, log, args, timeout, stop=False, variables=()):
    # own process group, so that a time-out ends the simulator as well; the CPU time counts every process
    # that make waited for. The tests write their log through stdbuf, line by line, so that a failure
    # message is seen as soon as it is printed.
    command = ["stdbuf", "-oL", "make", "--no-print-directory", "-C", copy, target, "BUILD=build", "COVERAGE=0",
               "JOBS=%d" % args.jobs] + list(variables)
    start = time.time()
    with open(log, "w") as fh:
        process = subprocess.Popen(command, stdout=fh, stderr=subprocess.STDOUT, start_new_session=True)
    timed_out = stopped = False
    ended = None
    seen = ""
    with open(log, errors="replace") as reader:
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            now = time.time()
            if ended is None and now - start > timeout:
                timed_out = True
            elif ended is None and stop:
                seen = (seen + reader.read())[-100000:]
                # a failing check decides the row, so the rest of the run is not needed
                stopped = FAILURE.search(seen) is not None
            if ended is None and (timed_out or stopped):
                os.killpg(process.pid, signal.SIGTERM)
                ended = now
            elif ended is not None and now - ended > 10:
                os.killpg(process.pid, signal.SIGKILL)
            time.sleep(0.5)
    rc = None if timed_out else os.waitstatus_to_exitcode(status)
    process.returncode = -1 if rc is None else rc
    return rc, time.time() - start, usage.ru_utime + usage.ru_stime, stopped


# what a test prints when a check, an assertion or the cycle watchdog fails it
FAILURE = re.compile(r"^\s*FAIL\b.*|.*: FAIL$|^FATAL at cycle.*|^\[[^\]]+\] %Error: .*", re.M)
REBUILD = re.compile(r"^verilator .*--cc|^Verilating", re.M)
RECIPE_EXIT = re.compile(r"^make(?:\[\d+\])?: \*\*\* \[[^\]]*\] (Error (\d+)|[A-Z][\w ]+)", re.M)


def verdict(rc, log, stopped=False):
    if rc is None:
        return "TIMEOUT", "runner's wall-clock limit, not a kill"
    if rc == 0:
        return "SURVIVED", "test passed"
    text = open(log, errors="replace").read()
    exits = RECIPE_EXIT.findall(text)
    if any(code == "124" for _, code in exits):
        return "TIMEOUT", "timeout in the test target, not a kill"
    if REBUILD.search(text):
        return "NO-VERDICT", "the test target rebuilt the testbench, not a kill"
    failure = FAILURE.search(text)
    if failure is None:
        reason = exits[0][0] if exits else "exit %d" % rc
        return "NO-VERDICT", "failed without a check, assertion or watchdog message (%s), not a kill" % reason
    return "KILLED", ("stopped at " if stopped else "") + failure.group(0).strip()[:100]


def run_bench(bench, rows, args, report):
    # one copy and one build per testbench; a control run with no fault, then each row alone
    copy = os.path.abspath(os.path.join(args.build, "mutants", bench))
    copy_repository(copy)
    logs = os.path.join(copy, "logs")
    os.makedirs(logs)
    try:
        left_out = apply_schema(copy, rows)
    except SchemaError as error:
        for row in rows:
            report(row, "SCHEMA-ERROR", str(error) + ", not a kill")
        return
    for row in rows:
        if row["id"] in left_out:
            report(row, *left_out[row["id"]])
    rows = [r for r in rows if r["id"] not in left_out]
    if not rows:
        return
    select = os.path.join(copy, SELECT_FILE)
    variables = make_variables(copy, bench, rows)

    rc, *times = make(copy, BUILD_TARGETS[bench], os.path.join(logs, "build.log"), args, args.build_timeout,
                      variables=variables)
    report(None, "BUILD", "%s %s" % (bench, "built" if rc == 0 else "failed, see " + os.path.join(logs, "build.log")),
           times[:2])
    if rc != 0:
        for row in rows:
            report(row, "BUILD-ERROR" if rc is not None else "TIMEOUT", "schema build, not a kill")
        return

    controls_passed = True
    for test in sorted({r["test"] for r in rows}):
        with open(select, "w") as fh:
            fh.write("0\n")
        log = os.path.join(logs, "control.%s.log" % test)
        rc, *times = make(copy, test, log, args, args.timeout, variables=variables)
        result = verdict(rc, log)
        passed = result[0] == "SURVIVED"
        controls_passed &= passed
        report(None, "CONTROL", "%s %s %s" % (bench, test, "passed" if passed else result[0] + ": " + result[1]),
               times[:2])
    if not controls_passed:
        for row in rows:
            report(row, "NO-CONTROL", "the copy fails its tests with no fault active, not a kill")
        return

    for row in rows:
        with open(select, "w") as fh:
            fh.write("%d\n" % int(row["id"][1:]))
        log = os.path.join(logs, "%s.log" % row["id"])
        rc, wall, cpu, stopped = make(copy, row["test"], log, args, args.timeout, stop=args.stop,
                                      variables=variables)
        report(row, *verdict(rc, log, stopped), (wall, cpu))
    os.remove(select)


def run_plain(row, args, report):
    # the row applied as text to a copy of its own, with a full build
    copy = os.path.abspath(os.path.join(args.build, "mutants", "plain_" + row["id"]))
    copy_repository(copy)
    if not apply_plain(copy, row):
        report(row, "GONE", "line no longer matches")
        return
    log = os.path.join(copy, "build.log")
    bench = bench_of(row["test"])
    variables = make_variables(copy, bench, [row])
    rc, *times = make(copy, BUILD_TARGETS[bench], log, args, args.build_timeout, variables=variables)
    report(None, "BUILD", "%s %s" % (row["id"], "built" if rc == 0 else "failed"), times[:2])
    if rc != 0:
        report(row, "BUILD-ERROR" if rc is not None else "TIMEOUT", "not a kill")
        return
    log = os.path.join(copy, "test.log")
    rc, wall, cpu, stopped = make(copy, row["test"], log, args, args.timeout, stop=args.stop, variables=variables)
    report(row, *verdict(rc, log, stopped), (wall, cpu))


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
    unknown = sorted({bench_of(r["test"]) for r in rows} - set(BUILD_TARGETS))
    if unknown:
        print("mutants: no build target for testbench %s" % ", ".join(unknown))
        return 1
    os.makedirs(os.path.join(args.build, "mutants"), exist_ok=True)
    verdicts = {}
    cpu_total = [0.0]
    lock = threading.Lock()

    def report(row, result, note, times=None):
        with lock:
            spent = ""
            if times:
                cpu_total[0] += times[1]
                spent = " (cpu %.0f s, wall %.0f s)" % (times[1], times[0])
            if row is None:
                print("    %-11s %s%s" % (result, note, spent))
            else:
                if result == "SURVIVED" and row["id"] in waivers:
                    result, note = "WAIVED", waivers[row["id"]]
                verdicts[row["id"]] = result
                print("%s %-11s %-22s %s:%s %s%s" % (row["id"], result, row["test"], row["file"], row["line"],
                                                      note, spent))
            sys.stdout.flush()

    # the testbench with the longest build starts first
    benches = {}
    for row in rows:
        benches.setdefault(bench_of(row["test"]), []).append(row)
    order = sorted(benches, key=lambda b: (b != "top", -len(benches[b]), b))
    with concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        if args.plain:
            futures = [pool.submit(run_plain, r, args, report) for r in rows]
        else:
            futures = [pool.submit(run_bench, b, benches[b], args, report) for b in order]
        for future in futures:
            future.result()

    counts = {}
    for result in verdicts.values():
        counts[result] = counts.get(result, 0) + 1
    killed = counts.get("KILLED", 0)
    waived = counts.get("WAIVED", 0)
    print("mutants: %s" % ", ".join("%d %s" % (v, k.lower()) for k, v in sorted(counts.items())))
    print("mutants: %d of %d killed, %d waived, %.1f CPU minutes" % (killed, len(rows), waived, cpu_total[0] / 60))
    return 0 if killed + waived == len(rows) and waived <= 2 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", default="purlin-rsp")
    r = sub.add_parser("run")
    r.add_argument("ids", nargs="*")
    r.add_argument("--build", default="build")
    cores = len(os.sched_getaffinity(0))
    r.add_argument("--parallel", type=int, default=cores)
    r.add_argument("--jobs", type=int, default=1)
    r.add_argument("--timeout", type=int, default=1800)
    r.add_argument("--build-timeout", type=int, default=3600)
    r.add_argument("--no-stop", dest="stop", action="store_false",
                   help="run every row to its end instead of stopping at the first failure message")
    # each row applied as text to a copy of its own and built alone, to cross-check the schema
    r.add_argument("--plain", action="store_true")
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
