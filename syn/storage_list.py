#!/usr/bin/env python3
"""Write doc/storage.rst from the flops, memories and macros that syn/storage.tcl kept."""

import gzip
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

MIN_BITS = 256
PLAIN_FLOP = "DFFHQNx1_ASAP7_75t_R"
RESET_FLOP = "DFFASRHQNx1_ASAP7_75t_R"
ONE_PORT_CORE = "prs_ram_core_flop.sv"
TWO_PORT_CORE = "prs_ram_core_flop_1r1w.sv"
CFAR = "prs_cfar"


def fail(message):
    print(f"storage: {message}")
    sys.exit(1)


def number(value):
    return int(value, 2) if isinstance(value, str) else int(value)


def macro_table(wrapper):
    """Depths, widths and areas (0.001 um2, halo included) of the fakeram7 macros."""
    text = wrapper.read_text()
    lists = {}
    for name in ("MACRO_DEPTHS", "MACRO_WIDTHS", "MACRO_AREAS"):
        match = re.search(name + r"\[MACRO_COUNT\]\s*=\s*'\{([^}]*)\}", text)
        if not match:
            fail(f"{name} not found in {wrapper}")
        lists[name] = [int(item) for item in match.group(1).replace("\n", " ").split(",")]
    rows = list(zip(lists["MACRO_DEPTHS"], lists["MACRO_WIDTHS"], lists["MACRO_AREAS"]))
    if not rows or any(len(lists[name]) != len(rows) for name in lists):
        fail(f"macro lists of {wrapper} differ in length")
    return rows


def cell_area(liberty, cell):
    opener = gzip.open if liberty.suffix == ".gz" else open
    with opener(liberty, "rt") as handle:
        text = handle.read()
    match = re.search(r"cell \(\"?" + re.escape(cell) + r"\"?\)\s*\{\s*area\s*:\s*([\d.]+)", text)
    if not match:
        fail(f"no area for {cell} in {liberty}")
    return float(match.group(1))


def best_tiling(depth, width, macros):
    """The macro whose tiles take the least area, first on a tie, as prs_ram_1p picks it."""
    best = None
    for macro_depth, macro_width, area in macros:
        rows = -(-depth // macro_depth)
        columns = -(-width // macro_width)
        total = rows * columns * area / 1000.0
        if best is None or total < best[3]:
            best = (f"fakeram7_{macro_depth}x{macro_width}", rows, columns, total)
    return best


UNITS = ("ingress", "dfe", "rfft", "cube_wr", "dfft", "cfar", "angle", "post", "axi", "seq",
         "safe_regs")


def unit_of(path):
    first = path.split(".", 1)[0]
    return "prs_" + first[2:] if first[2:] in UNITS and first.startswith("u_") else "prs_top"


def pattern_of(path):
    """Instance path below the unit, generate indices folded."""
    below = path.split(".", 1)[1] if "." in path else path
    return re.sub(r"\[\d+\]", "[*]", below)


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

    memories = []
    macros = defaultdict(lambda: defaultdict(int))
    macro_use = defaultdict(lambda: defaultdict(int))
    variables = defaultdict(lambda: {"bits": 0, "reset_bits": 0, "elements": set(), "src": None})
    unit_flop_bits = defaultdict(int)

    for cell_name, cell in cells.items():
        kind = cell["type"]
        parameters = cell.get("parameters", {})
        if kind == "$mem_v2":
            if number(parameters["WR_PORTS"]) == 0:
                continue
            path = cell_name.lstrip("\\")
            memories.append({
                "unit": unit_of(path), "pattern": pattern_of(path),
                "depth": number(parameters["SIZE"]), "width": number(parameters["WIDTH"]),
                "reads": number(parameters["RD_PORTS"]), "writes": number(parameters["WR_PORTS"]),
                "src": cell.get("attributes", {}).get("src", "")})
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
            entry = variables[variable]
            entry["bits"] += width
            if kind in ("$adff", "$aldff", "$adffe", "$aldffe", "$dffsr", "$dffsre"):
                entry["reset_bits"] += width
            index = re.match(r"\[(\d+)\]", target[len(variable):])
            if index:
                entry["elements"].add(int(index.group(1)))
            entry["src"] = entry["src"] or cell.get("attributes", {}).get("src", "")
            unit_flop_bits[unit_of(variable)] += width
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
            unit = unit_of(cell_name.lstrip("\\"))
            macros[unit][kind] += 1
            macro_use[unit][kind] += min(int(size.group(1)), 2 ** live_address) * live_data
        else:
            fail(f"cell {cell_name} of type {kind} is not counted")

    arrays = []
    for variable, entry in variables.items():
        depth = max(len(entry["elements"]), 1)
        if entry["bits"] < MIN_BITS:
            continue
        arrays.append({
            "unit": unit_of(variable), "pattern": pattern_of(variable), "depth": depth,
            "width": entry["bits"] // depth, "ragged": entry["bits"] % depth != 0,
            "bits": entry["bits"], "reset": entry["reset_bits"] * 2 > entry["bits"],
            "src": entry["src"]})
    return memories, arrays, macros, macro_use, unit_flop_bits


def group(items, key):
    grouped = defaultdict(list)
    for item in items:
        grouped[key(item)].append(item)
    return grouped


def src_short(src):
    match = re.match(r"(?:.*/)?([^/:]+):(\d+)", src)
    return f"{match.group(1)}:{match.group(2)}" if match else "unknown"


def fmt(value):
    return f"{value:,}"


def table(header, rows, widths=None):
    lines = [".. list-table::", "   :header-rows: 1"]
    if widths:
        lines.append("   :widths: " + " ".join(str(width) for width in widths))
    lines.append("")
    for row in [header] + rows:
        lines.append("   * - " + str(row[0]))
        for cell in row[1:]:
            lines.append("     - " + str(cell))
    lines.append("")
    return lines


def ports_note(memory):
    source = memory["src"]
    if ONE_PORT_CORE in source and TWO_PORT_CORE not in source:
        return "1 port", "yes, one port as the macro"
    ports = f"{memory['reads']}R {memory['writes']}W"
    if memory["reads"] > 1 or memory["writes"] > 1:
        return ports, "no, more ports than the macro"
    return ports, "only if read and write never meet in one cycle"


def main():
    if len(sys.argv) != 5:
        fail("usage: storage_list.py STORAGE_JSON RAM_WRAPPER SEQ_LIBERTY OUTPUT")
    storage, wrapper, liberty, output = (Path(argument) for argument in sys.argv[1:])
    macros_known = macro_table(wrapper)
    plain_area = cell_area(liberty, PLAIN_FLOP)
    reset_area = cell_area(liberty, RESET_FLOP)
    memories, arrays, macros, macro_use, unit_flop_bits = collect(read_design(storage))

    units = sorted(set(unit_flop_bits) | set(macros) | {m["unit"] for m in memories})
    totals = {unit: defaultdict(int) for unit in units}

    memory_rows = []
    for (unit, pattern, depth, width), found in sorted(group(
            memories, lambda m: (m["unit"], m["pattern"], m["depth"], m["width"])).items()):
        count = len(found)
        ports, fit = ports_note(found[0])
        macro, rows, columns, macro_area = best_tiling(depth, width, macros_known)
        flop_area = depth * width * plain_area
        totals[unit]["memories"] += count
        totals[unit]["memory_bits"] += count * depth * width
        memory_rows.append([
            f"``{unit}``", f"``{pattern}``", f"{depth} x {width}", fmt(depth * width), count,
            fmt(count * depth * width), ports, f"{rows} x {columns} ``{macro}``",
            f"{macro_area:,.0f}", f"{flop_area:,.0f}",
            "macro" if macro_area < flop_area else "flops", fit])

    array_rows = []
    word_rows = []
    for (unit, pattern, depth, width), found in sorted(group(
            arrays, lambda a: (a["unit"], a["pattern"], a["depth"], a["width"])).items()):
        count = len(found)
        bits = found[0]["bits"]
        flop_area = bits * (reset_area if found[0]["reset"] else plain_area)
        reset = "yes" if found[0]["reset"] else "no"
        if depth == 1:
            totals[unit]["words"] += count
            totals[unit]["word_bits"] += count * bits
            word_rows.append([f"``{unit}``", f"``{pattern}``", fmt(bits), count,
                              fmt(count * bits), reset, src_short(found[0]["src"])])
            continue
        macro, rows, columns, macro_area = best_tiling(depth, width, macros_known)
        totals[unit]["arrays"] += count
        totals[unit]["array_bits"] += count * bits
        shape = f"{depth} x {width}" + (" (ragged)" if found[0]["ragged"] else "")
        array_rows.append([
            f"``{unit}``", f"``{pattern}``", shape, fmt(bits), count, fmt(count * bits), reset,
            f"{rows} x {columns} ``{macro}``", f"{macro_area:,.0f}", f"{flop_area:,.0f}",
            "macro" if macro_area < flop_area else "flops"])

    macro_rows = []
    for unit in units:
        for kind, count in sorted(macros.get(unit, {}).items()):
            depth, width = (int(part) for part in re.search(r"_(\d+)x(\d+)$", kind).groups())
            totals[unit]["macros"] += count
            used = macro_use[unit][kind]
            totals[unit]["macro_bits"] += count * depth * width
            totals[unit]["macro_used"] += used
            macro_rows.append([f"``{unit}``", f"``{kind}``", count, fmt(count * depth * width),
                               fmt(used)])
        totals[unit]["flop_bits"] = unit_flop_bits.get(unit, 0)

    unit_rows = []
    block = defaultdict(int)
    for unit in units:
        entry = totals[unit]
        for key, value in entry.items():
            block[key] += value
        unit_rows.append([f"``{unit}``", entry["macros"], fmt(entry["macro_bits"]),
                          fmt(entry["macro_used"]),
                          entry["memories"], fmt(entry["memory_bits"]), entry["arrays"],
                          fmt(entry["array_bits"]), entry["words"], fmt(entry["word_bits"]),
                          fmt(entry["flop_bits"])])
    unit_rows.append(["block", block["macros"], fmt(block["macro_bits"]), fmt(block["macro_used"]),
                      block["memories"],
                      fmt(block["memory_bits"]), block["arrays"], fmt(block["array_bits"]),
                      block["words"], fmt(block["word_bits"]), fmt(block["flop_bits"])])

    cfar = totals.get(CFAR)
    if cfar is None:
        fail(f"no storage found in {CFAR}")
    cfar_bits = cfar["macro_bits"] + cfar["memory_bits"] + cfar["array_bits"]
    cfar_used = cfar["macro_used"] + cfar["memory_bits"] + cfar["array_bits"]

    lines = [
        "Storage",
        "=======",
        "",
        "This page is generated by ``make storage`` and is not edited by hand.",
        "",
        "Yosys reads the RTL of the whole block (``rtl/prs_top.f``) with the memory macros as",
        "black boxes, runs ``proc``, ``memory_dff`` and ``memory_collect``, and keeps the",
        "memories, flops and macro instances (``syn/storage.tcl``). ``syn/storage_list.py``",
        "groups them by unit. A flop memory is an array that Yosys inferred as a memory, which",
        "synthesis maps to flops. A register array is a declared array whose elements are",
        "separate flops, because of a reset, a parallel read or several writes in one cycle,",
        f"and it is listed from {MIN_BITS} bits. A wide register is a single word of",
        f"{MIN_BITS} bits or more. Macros are the RAM wrappers' tiles. Bits are stored bits,",
        "check bits included where a RAM wrapper adds them. The bits in use of a macro leave",
        "out columns whose write data is tied to a constant and rows behind constant address",
        "bits, but not rows that the address never reaches, so they are an upper bound.",
        "",
        "Each flop memory and register array is set against the fakeram7 tiling that",
        "``prs_ram_1p`` would choose for its depth and width, with the macro areas of that",
        "wrapper (2 um halo included). The flop area counts the storage cells alone,",
        f"{plain_area} um2 a bit (``{PLAIN_FLOP}``) or {reset_area} um2 with a reset",
        f"(``{RESET_FLOP}``), and leaves out the read multiplexers and write enables, so the",
        "real flop area is larger. The fakeram7 macros have one port with no write mask,",
        "so a two-port memory fits one only if its read and write never fall in one cycle,",
        "which this list does not check. A register array needs an RTL change before any",
        "macro can hold it.",
        "",
        "Totals",
        "------",
        "",
    ]
    lines += table(["Unit", "Macros", "Macro bits", "Macro bits in use at most", "Flop memories",
                    "Bits", "Register arrays", "Bits", "Wide registers", "Bits", "Register bits"],
                   unit_rows)
    lines += [
        f"The CFAR unit holds {fmt(cfar_used)} bits ({cfar_used / 1e6:.2f} Mbit) at most in",
        f"macros, flop memories and register arrays, or {fmt(cfar_bits)} bits",
        f"({cfar_bits / 1e6:.2f} Mbit) counting every macro bit, against the architecture's",
        "estimate of 0.3 Mbit for its line buffers and integrators.",
        "",
        "Flop memories",
        "-------------",
        "",
    ]
    lines += table(["Unit", "Instance", "Depth x width", "Bits", "Instances", "Total bits",
                    "Ports", "Best macro tiling", "Macro area (um2)", "Flop area (um2)",
                    "Smaller", "Fits a macro"], memory_rows)
    lines += ["Register arrays", "---------------", ""]
    lines += table(["Unit", "Variable", "Depth x width", "Bits", "Instances", "Total bits",
                    "Reset", "Best macro tiling", "Macro area (um2)", "Flop area (um2)",
                    "Smaller"], array_rows)
    lines += ["Wide registers", "--------------", ""]
    lines += table(["Unit", "Variable", "Bits", "Instances", "Total bits", "Reset", "Source"],
                   word_rows)
    lines += ["Macros", "------", ""]
    lines += table(["Unit", "Macro", "Instances", "Bits", "Bits in use at most"], macro_rows)
    output.write_text("\n".join(lines).rstrip() + "\n")
    print(f"storage: block {fmt(block['macro_bits'])} macro bits, {fmt(block['memory_bits'])} "
          f"flop memory bits, {fmt(block['array_bits'])} register array bits, "
          f"{fmt(block['flop_bits'])} flop bits; {CFAR} {fmt(cfar_bits)} bits")


if __name__ == "__main__":
    main()
