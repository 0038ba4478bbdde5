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
    "unit": re.compile(r"unit (\S+) (\S+) cells (\d+) area ([\d.]+) flops (\d+) macros (\d+)$"),
    "total": re.compile(r"total cells (\d+) area ([\d.]+)$"),
    "repair": re.compile(r"repair cells (\d+) added (-?\d+)$"),
    "macro": re.compile(r"macro (\w+) count (\d+)$"),
    "path": re.compile(r"path (\S+) (?:none|slack (-?[\d.]+) from (\S+) to (\S+))$"),
    "internal": re.compile(r"internal (\S+) slack (-?[\d.]+) from (\S+) to (\S+)$"),
    "crossing": re.compile(r"crossing (?:none (\S+)|(\S+) (\S+) slack (-?[\d.]+) from (\S+) to (\S+))$"),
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


def coarse_kinds(memories):
    """Multipliers, adders, memories and macros per unit, from the design before mapping.

    The first level below the top names the unit. A $macc_v2 counts its products as multipliers,
    or is one adder when it has none, and every $alu is one adder (comparators included). A
    memory with a write port is mapped to flops, since larger ones are refused, and one without
    is a constant table.
    """
    modules = json.loads(memories.read_text())["modules"]
    tops = [name for name, module in modules.items() if "top" in module.get("attributes", {})]
    if len(tops) != 1:
        fail(f"no single top module in {memories}")
    kinds = {}

    def walk(module_name, unit):
        counts = kinds.setdefault(unit, dict.fromkeys(
            ("mult", "add", "flop_memories", "flop_memory_bits", "tables", "table_bits", "macros"), 0))
        for cell_name, cell in modules[module_name].get("cells", {}).items():
            kind = cell["type"]
            parameters = cell.get("parameters", {})
            if kind in modules:
                walk(kind, cell_name if unit == "top" else unit)
            elif not kind.startswith("$"):
                counts["macros"] += 1
            elif kind == "$mul":
                counts["mult"] += 1
            elif kind == "$macc_v2":
                products = int(parameters["NPRODUCTS"], 2)
                counts["mult" if products else "add"] += products or 1
            elif kind in ("$alu", "$add", "$sub"):
                counts["add"] += 1
            elif kind in ("$macc", "$mem"):
                fail(f"cell {module_name}/{cell_name} of type {kind} is not counted")
            elif kind == "$mem_v2":
                bits = int(parameters["WIDTH"], 2) * int(parameters["SIZE"], 2)
                if int(parameters["WR_PORTS"], 2) > 0:
                    counts["flop_memories"] += 1
                    counts["flop_memory_bits"] += bits
                else:
                    counts["tables"] += 1
                    counts["table_bits"] += bits

    walk(tops[0], "top")
    return kinds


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
           "internal": {}, "crossings": []}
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
            # OpenSTA escapes the brackets of generate names, and the design before mapping does not
            unit = match.group(1).replace("\\", "")
            run["units"][unit] = (match.group(2), int(match.group(3)), float(match.group(4)),
                                  int(match.group(5)), int(match.group(6)))
        elif kind == "total":
            run["total"] = (int(match.group(1)), float(match.group(2)))
        elif kind == "repair":
            run["repair"] = (int(match.group(1)), int(match.group(2)))
        elif kind == "macro":
            run["macros"][match.group(1)] = int(match.group(2))
        elif kind == "crossing":
            if match.group(2) is not None:
                run["crossings"].append((float(match.group(4)), match.group(2), match.group(3),
                                         match.group(5), match.group(6)))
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
        if "crossings" not in run["sections"]:
            fail(f"section crossings missing from {timing}")
        if not run["crossings"]:
            fail("no timed path between units")
        for unit in UNITS:
            if unit not in run["units"]:
                fail(f"unit {unit} was not kept as a hierarchy level")
            if unit not in run["paths"]:
                fail(f"no timed path ends in {unit}")
    if "top" not in run["units"] or run["total"] is None:
        fail(f"no cell count for {design}")
    if not run["paths"]:
        fail(f"no timed path in {design}")

    # the design before mapping and the netlist must agree on the units and macros. Flop memories
    # are counted before mapping, where unused bits are not yet trimmed, so they are not compared
    run["kinds"] = coarse_kinds(memories)
    for unit, (_, _, _, flops, macros) in run["units"].items():
        if unit not in run["kinds"]:
            fail(f"unit {unit} of {design} is missing before mapping")
        kinds = run["kinds"][unit]
        if kinds["macros"] != macros:
            fail(f"unit {unit} of {design} has {macros} macros, {kinds['macros']} before mapping")
    return design, run


def read_stitched(timing):
    """The whole-block timing on the units' own netlists: clocks, paths and crossings."""
    if not timing.is_file():
        fail(f"missing report {timing}")
    run = {"sections": [], "clocks": {}, "paths": {}, "crossings": []}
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
        elif kind == "crossing" and match.group(2) is not None:
            run["crossings"].append((float(match.group(4)), match.group(2), match.group(3),
                                     match.group(5), match.group(6)))
        elif kind == "path" and match.group(2) is not None:
            run["paths"].setdefault(match.group(1), []).append(float(match.group(2)))
    for section in ("units", "clocks", "paths", "crossings", "end"):
        if section not in run["sections"]:
            fail(f"section {section} missing from {timing}")
    for clock in CLOCKS:
        if clock not in run["clocks"]:
            fail(f"no slack for {clock} in the whole block")
    for unit in UNITS:
        if unit not in run["paths"]:
            fail(f"no timed path ends in {unit} of the whole block")
    if not run["crossings"]:
        fail("no timed path between units")
    return run


def main():
    arguments = sys.argv[1:]
    stitched = None
    if "--stitched" in arguments:
        place = arguments.index("--stitched")
        if place + 1 >= len(arguments):
            fail("--stitched needs a timing report")
        stitched = read_stitched(Path(arguments[place + 1]))
        del arguments[place:place + 2]
    if len(arguments) < 2 or len(arguments) % 2:
        fail("usage: synth_summary.py REPORTS RESULTS [REPORTS RESULTS ...] [--stitched TIMING]")
    runs = [read_run(Path(reports), Path(results))
            for reports, results in zip(arguments[0::2], arguments[1::2])]
    clocks = [(design, run["clocks"]) for design, run in runs]
    if stitched:
        clocks.append(("whole block", stitched["clocks"]))

    print("design         clock       WNS ps      TNS ps  failing  reg2reg WNS ps (slow corner)")
    for design, design_clocks in clocks:
        for clock, (wns, tns, failing, internal) in sorted(design_clocks.items()):
            print(f"{design:<14} {clock:<10} {wns:8.1f} {tns:11.1f}  {failing:7d}  {internal:8.1f}")
    print()
    print("design         level                 module                  cells      area um2  "
          "mult    add    flops  flop mems  mem bits  tables  table bits  macros")
    for design, run in runs:
        for unit, (module, cells, area, flops, macros) in run["units"].items():
            kinds = run["kinds"][unit]
            print(f"{design:<14} {unit:<21} {module:<21} {cells:7d} {area:13.1f}  {kinds['mult']:4d} "
                  f"{kinds['add']:6d} {flops:8d} {kinds['flop_memories']:10d} "
                  f"{kinds['flop_memory_bits']:9d} {kinds['tables']:7d} {kinds['table_bits']:11d} "
                  f"{macros:7d}")
        print(f"{design:<14} {'total':<43} {run['total'][0]:7d} {run['total'][1]:13.1f}")
        if "repair" in run:
            print(f"{design:<14} {'after repair_design':<43} {run['repair'][0]:7d} "
                  f"({run['repair'][1]:+d} cells, timed with these)")
    print("mult, add, flop memories and constant tables are counted before mapping (products, those")
    print("by a constant included, $alu and product-free $macc cells, memories with and without a")
    print("write port); flops (memory flops included) and macros are counted in the netlist")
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
    crossings = [(design, path) for design, run in runs for path in run["crossings"]]
    if stitched:
        crossings += [("whole block", path) for path in stitched["crossings"]]
    if crossings:
        print("worst paths between units, by the unit they enter (ps)")
        for design, (slack, source, unit, start, end) in sorted(crossings, key=lambda item: item[1][0]):
            print(f"{design:<14} {slack:8.1f}  {source} -> {unit}  {start} -> {end}")
        print()
    print("full paths: synth_paths.rpt beside each timing report")

    failing = [f"{design} {clock} {wns:.1f} ps" for design, design_clocks in clocks
               for clock, (wns, _, _, _) in sorted(design_clocks.items()) if wns < 0]
    if failing:
        fail("negative slack: " + ", ".join(failing))


if __name__ == "__main__":
    main()
