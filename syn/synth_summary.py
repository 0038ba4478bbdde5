#!/usr/bin/env python3
"""Print the synthesis summary and fail on a missing report, section or line."""

import json
import re
import sys
from pathlib import Path

UNITS = ["u_ingress", "u_dfe", "u_rfft", "u_cube_wr", "u_dfft", "u_cfar", "u_angle", "u_post",
         "u_axi", "u_seq", "u_safe_regs"]
CLOCKS = ["core_clk", "ing_clk"]
FLOP_LIMIT_BITS = 4096
PATHS_SHOWN = 6

LINE_FORMS = {
    "section": re.compile(r"section (\w+)(?: (\w+))?$"),
    "clock": re.compile(r"clock (\w+) wns (-?[\d.]+) tns (-?[\d.]+) failing (\d+) reg2reg (-?[\d.]+)$"),
    "unit": re.compile(r"unit (\S+) (\S+) cells (\d+) area ([\d.]+)$"),
    "total": re.compile(r"total cells (\d+) area ([\d.]+)$"),
    "macro": re.compile(r"macro (\w+) count (\d+)$"),
    "path": re.compile(r"path (\S+) (?:none|slack (-?[\d.]+) from (\S+) to (\S+))$"),
    "internal": re.compile(r"internal (\S+) slack (-?[\d.]+) from (\S+) to (\S+)$"),
}


def fail(message):
    print(f"synth: {message}")
    sys.exit(1)


def writable_memories(memories):
    """Inferred memories with a write port and more bits than a flop array may hold."""
    found = []
    for module_name, module in json.loads(memories.read_text())["modules"].items():
        for cell_name, cell in module.get("cells", {}).items():
            if cell["type"] != "$mem_v2":
                continue
            parameters = cell["parameters"]
            bits = int(parameters["WIDTH"], 2) * int(parameters["SIZE"], 2)
            if int(parameters["WR_PORTS"], 2) > 0 and bits > FLOP_LIMIT_BITS:
                found.append(f"{module_name}/{cell_name} ({bits} bits)")
    return found


def read_run(reports, results):
    """One design's timing report, checked for every section and line it must hold."""
    design = reports.parent.name
    timing = reports / "synth_timing.rpt"
    memories = results / "mem.json"
    for needed in (reports / "synth_stat.txt", timing, reports / "synth_paths.rpt", memories):
        if not needed.is_file():
            fail(f"missing report {needed}")
    unmapped = writable_memories(memories)
    if unmapped:
        fail("writable memories over 4,096 bits outside the RAM wrappers: " + ", ".join(unmapped))

    run = {"sections": [], "clocks": {}, "units": {}, "total": None, "macros": {}, "paths": {},
           "internal": {}}
    for line in timing.read_text().splitlines():
        kind = line.split(" ", 1)[0]
        match = LINE_FORMS.get(kind, re.compile("$^")).match(line)
        if not match:
            fail(f"unparsed line in {timing}: {line!r}")
        if kind == "section":
            run["sections"].append(match.group(1))
        elif kind == "clock":
            run["clocks"][match.group(1)] = (float(match.group(2)), float(match.group(3)),
                                             int(match.group(4)), float(match.group(5)))
        elif kind == "unit":
            run["units"][match.group(1)] = (match.group(2), int(match.group(3)),
                                            float(match.group(4)))
        elif kind == "total":
            run["total"] = (int(match.group(1)), float(match.group(2)))
        elif kind == "macro":
            run["macros"][match.group(1)] = int(match.group(2))
        elif kind == "internal":
            run["internal"].setdefault(match.group(1), []).append(
                (float(match.group(2)), match.group(3), match.group(4)))
        elif match.group(2) is not None:
            run["paths"].setdefault(match.group(1), []).append(
                (float(match.group(2)), match.group(3), match.group(4)))

    for section in ("units", "macros", "clocks", "paths", "end"):
        if section not in run["sections"]:
            fail(f"section {section} missing from {timing}")
    for clock in CLOCKS if design in ("prs_top", "prs_ingress") else CLOCKS[:1]:
        if clock not in run["clocks"]:
            fail(f"no slack for {clock} in {design}")
    if design == "prs_top":
        for unit in UNITS:
            if unit not in run["units"]:
                fail(f"unit {unit} was not kept as a hierarchy level")
            if unit not in run["paths"]:
                fail(f"no timed path ends in {unit}")
    if "top" not in run["units"] or run["total"] is None:
        fail(f"no cell count for {design}")
    if not run["paths"]:
        fail(f"no timed path in {design}")
    return design, run


def main():
    if len(sys.argv) < 3 or len(sys.argv) % 2 != 1:
        fail("usage: synth_summary.py REPORTS RESULTS [REPORTS RESULTS ...]")
    runs = [read_run(Path(reports), Path(results))
            for reports, results in zip(sys.argv[1::2], sys.argv[2::2])]

    print("design         clock       WNS ps      TNS ps  failing  reg2reg WNS ps (slow corner)")
    for design, run in runs:
        for clock, (wns, tns, failing, internal) in sorted(run["clocks"].items()):
            print(f"{design:<14} {clock:<10} {wns:8.1f} {tns:11.1f}  {failing:7d}  {internal:8.1f}")
    print()
    print("design         level                 module                  cells      area um2")
    for design, run in runs:
        for unit, (module, cells, area) in run["units"].items():
            print(f"{design:<14} {unit:<21} {module:<21} {cells:7d} {area:13.1f}")
        print(f"{design:<14} {'total':<43} {run['total'][0]:7d} {run['total'][1]:13.1f}")
    print()
    print("design         macro                count")
    for design, run in runs:
        for macro, count in run["macros"].items():
            print(f"{design:<14} {macro:<20} {count:5d}")
    print()
    for title, key in (("worst paths (ps)", "paths"), ("worst register to register paths (ps)", "internal")):
        print(title)
        for design, run in runs:
            ranked = sorted((path for paths in run[key].values() for path in paths))
            for slack, start, end in ranked[:PATHS_SHOWN]:
                print(f"{design:<14} {slack:8.1f}  {start} -> {end}")
        print()
    print("full paths: synth_paths.rpt beside each timing report")


if __name__ == "__main__":
    main()
