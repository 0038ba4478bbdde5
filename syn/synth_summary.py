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

LINE_FORMS = {
    "section": re.compile(r"section (\w+)(?: (\w+))?$"),
    "clock": re.compile(r"clock (\w+) wns (-?[\d.]+) tns (-?[\d.]+) failing (\d+)$"),
    "unit": re.compile(r"unit (\w+) (\w+) cells (\d+) area ([\d.]+)$"),
    "total": re.compile(r"total cells (\d+) area ([\d.]+)$"),
    "macro": re.compile(r"macro (\w+) count (\d+)$"),
    "path": re.compile(r"path (\w+) (?:none|slack (-?[\d.]+) from (\S+) to (\S+))$"),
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


def main():
    reports = Path(sys.argv[1])
    results = Path(sys.argv[2])
    timing = reports / "synth_timing.rpt"
    memories = results / "mem.json"
    for needed in (reports / "synth_stat.txt", timing, reports / "synth_paths.rpt", memories):
        if not needed.is_file():
            fail(f"missing report {needed}")
    unmapped = writable_memories(memories)
    if unmapped:
        fail("writable memories over 4,096 bits outside the RAM wrappers: " + ", ".join(unmapped))

    sections = []
    clocks = {}
    units = {}
    total = None
    macros = {}
    paths = {}
    for line in timing.read_text().splitlines():
        kind = line.split(" ", 1)[0]
        match = LINE_FORMS.get(kind, re.compile("$^")).match(line)
        if not match:
            fail(f"unparsed line in {timing.name}: {line!r}")
        if kind == "section":
            sections.append(match.group(1))
        elif kind == "clock":
            clocks[match.group(1)] = (float(match.group(2)), float(match.group(3)), int(match.group(4)))
        elif kind == "unit":
            units[match.group(1)] = (match.group(2), int(match.group(3)), float(match.group(4)))
        elif kind == "total":
            total = (int(match.group(1)), float(match.group(2)))
        elif kind == "macro":
            macros[match.group(1)] = int(match.group(2))
        elif match.group(2) is not None:
            paths.setdefault(match.group(1), []).append(
                (float(match.group(2)), match.group(3), match.group(4)))

    for section in ("clocks", "units", "macros", "paths", "end"):
        if section not in sections:
            fail(f"section {section} missing from {timing.name}")
    for clock in CLOCKS:
        if clock not in clocks:
            fail(f"no slack for {clock}")
    for unit in UNITS:
        if unit not in units:
            fail(f"unit {unit} was not kept as a hierarchy level")
        if unit not in paths:
            fail(f"no timed path ends in {unit}")
    if total is None:
        fail("no design total")

    print("clock       WNS ps     TNS ps  failing endpoints (slow corner)")
    for clock in CLOCKS:
        wns, tns, failing = clocks[clock]
        print(f"{clock:<10} {wns:8.1f} {tns:11.1f}  {failing}")
    print()
    print("unit          module         cells      area um2")
    for unit, (module, cells, area) in units.items():
        print(f"{unit:<13} {module:<13} {cells:7d} {area:12.1f}")
    print(f"{'total':<27} {total[0]:7d} {total[1]:12.1f}")
    print()
    print("macro                count")
    for macro, count in macros.items():
        print(f"{macro:<20} {count:5d}")
    print()
    print("worst paths per unit (ps)")
    for unit, unit_paths in paths.items():
        for slack, start, end in unit_paths:
            print(f"{unit:<13} {slack:8.1f}  {start} -> {end}")
    print(f"\nfull paths: {reports / 'synth_paths.rpt'}")


if __name__ == "__main__":
    main()
