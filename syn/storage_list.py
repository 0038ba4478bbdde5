#!/usr/bin/env python3
"""Write doc/storage.rst from the flops, memories and macros that syn/storage.tcl kept."""

import json
import re
import sys
from collections import defaultdict
from pathlib import Path

MIN_BITS = 256
UNITS = ("ingress", "dfe", "rfft", "cube_wr", "dfft", "cfar", "angle", "post", "axi", "seq",
         "safe_regs")


def fail(message):
    print(f"storage: {message}")
    sys.exit(1)


def number(value):
    return int(value, 2) if isinstance(value, str) else int(value)


def unit_of(path):
    first = path.split(".", 1)[0]
    return "prs_" + first[2:] if first[2:] in UNITS and first.startswith("u_") else "prs_top"


def read_design(storage):
    modules = json.loads(storage.read_text())["modules"]
    if "prs_top" not in modules:
        fail(f"no prs_top in {storage}")
    return modules["prs_top"]


def collect(top):
    cells = top.get("cells", {})
    netnames = top.get("netnames", {})
    named = {name for name, net in netnames.items() if "hdlname" in net.get("attributes", {})}

    owners = {}
    for name in named:
        for bit in netnames[name]["bits"]:
            if isinstance(bit, int) and (bit not in owners or len(name) < len(owners[bit])):
                owners[bit] = name

    def bit_owner(bits, target):
        names = {owners.get(bit) for bit in bits if isinstance(bit, int)}
        if len(names) != 1 or None in names:
            fail(f"flop {target} drives no single declared variable")
        return target.split(".", 1)[0] + "." + names.pop()

    totals = defaultdict(lambda: defaultdict(int))
    macros = defaultdict(lambda: defaultdict(lambda: [0, 0, 0]))
    variables = defaultdict(lambda: {"bits": 0, "elements": set()})

    for cell_name, cell in cells.items():
        kind = cell["type"]
        parameters = cell.get("parameters", {})
        if kind == "$mem_v2":
            if number(parameters["WR_PORTS"]) == 0:
                continue
            unit = unit_of(cell_name.lstrip("\\"))
            totals[unit]["memories"] += 1
            totals[unit]["memory_bits"] += number(parameters["SIZE"]) * number(parameters["WIDTH"])
        elif kind.startswith("$") and "dff" in kind:
            if not cell_name.startswith("$driver$"):
                fail(f"flop {cell_name} names no variable")
            target = cell_name[len("$driver$"):]
            # the longest declared variable that the flop's name starts with
            variable = None
            for cut in range(len(target), 0, -1):
                if (cut == len(target) or target[cut] in ".[") and target[:cut] in named:
                    variable = target[:cut]
                    break
            if variable is None:
                # a register on an output port takes the name of the net it drives above
                variable = bit_owner(cell["connections"]["Q"], target)
            width = number(parameters["WIDTH"])
            variables[variable]["bits"] += width
            index = re.match(r"\[(\d+)\]", target[len(variable):])
            if index:
                variables[variable]["elements"].add(int(index.group(1)))
            totals[unit_of(variable)]["flop_bits"] += width
        elif kind.startswith("fake"):
            size = re.search(r"_(\d+)x(\d+)$", kind)
            if not size:
                fail(f"macro {kind} has no size in its name")
            # columns tied to a constant are padding, and so are rows behind constant address bits
            connections = cell["connections"]
            data = connections.get("wd_in", connections.get("wdata_in"))
            address = connections.get("addr_in", connections.get("waddr_in"))
            if data is None or address is None:
                fail(f"macro {cell_name} has no write data or address pins")
            live_data = sum(1 for bit in data if isinstance(bit, int))
            live_address = sum(1 for bit in address if isinstance(bit, int))
            depth, width = int(size.group(1)), int(size.group(2))
            entry = macros[unit_of(cell_name.lstrip("\\"))][kind]
            entry[0] += 1
            entry[1] += depth * width
            entry[2] += min(depth, 2 ** live_address) * live_data
        else:
            fail(f"cell {cell_name} of type {kind} is not counted")

    for variable, entry in variables.items():
        if len(entry["elements"]) > 1 and entry["bits"] >= MIN_BITS:
            totals[unit_of(variable)]["arrays"] += 1
            totals[unit_of(variable)]["array_bits"] += entry["bits"]

    for unit, kinds in macros.items():
        for count, bits, used in kinds.values():
            totals[unit]["macros"] += count
            totals[unit]["macro_bits"] += bits
            totals[unit]["macro_used"] += used
    return totals, macros


def fmt(value):
    return f"{value:,}"


def table(header, rows):
    """A simple table, every column as wide as its widest cell."""
    cells = [[str(cell) for cell in row] for row in [header] + rows]
    widths = [max(len(row[column]) for row in cells) for column in range(len(header))]
    rule = " ".join("=" * width for width in widths)
    lines = [rule, " ".join(cell.ljust(width) for cell, width in zip(cells[0], widths)).rstrip(),
             rule]
    for row in cells[1:]:
        lines.append(" ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    return lines + [rule, ""]


def main():
    if len(sys.argv) != 3:
        fail("usage: storage_list.py STORAGE_JSON OUTPUT")
    storage, output = (Path(argument) for argument in sys.argv[1:])
    totals, macros = collect(read_design(storage))
    units = sorted(totals.keys() | macros.keys())

    keys = ("macros", "macro_bits", "macro_used", "memories", "memory_bits", "arrays",
            "array_bits", "flop_bits")
    block = {key: sum(totals[unit][key] for unit in units) for key in keys}
    unit_rows = [[f"``{unit}``"] + [fmt(totals[unit][key]) for key in keys] for unit in units]
    unit_rows.append(["block"] + [fmt(block[key]) for key in keys])

    macro_rows = []
    for unit in units:
        for kind, (count, bits, used) in sorted(macros.get(unit, {}).items()):
            macro_rows.append([f"``{unit}``", f"``{kind}``", count, fmt(bits), fmt(used)])

    lines = [
        "Storage",
        "=======",
        "",
        "This page is generated by ``make storage`` (``syn/storage.tcl`` and",
        "``syn/storage_list.py``) and is not edited by hand. Yosys reads the RTL of the whole",
        "block with the memory macros as black boxes and keeps the memories, flops and macro",
        "instances, which are counted here by unit.",
        "",
        "A flop memory is an array that Yosys infers as a memory, which synthesis maps to flops.",
        "A register array is a declared array of separate flops and is counted from",
        f"{MIN_BITS} bits. Register bits count every flop of the unit, those of flop memories",
        "excepted. Macro tiles are the fakeram7 instances of the RAM wrappers. Bits include the",
        "check bits that a wrapper adds. The bits in use leave out write-data columns tied to a",
        "constant and rows behind constant address bits, so they are an upper bound.",
        "",
        "Totals",
        "------",
        "",
    ]
    lines += table(["Unit", "Macro tiles", "Macro bits", "In use at most", "Flop memories",
                    "Bits", "Register arrays", "Bits", "Register bits"], unit_rows)
    lines += ["Macros", "------", ""]
    lines += table(["Unit", "Macro", "Tiles", "Bits", "In use at most"], macro_rows)
    output.write_text("\n".join(lines).rstrip() + "\n")
    print(f"storage: block {fmt(block['macros'])} macro tiles, {fmt(block['macro_bits'])} macro "
          f"bits, {fmt(block['memory_bits'])} flop memory bits, {fmt(block['array_bits'])} "
          f"register array bits, {fmt(block['flop_bits'])} register bits")


if __name__ == "__main__":
    main()
