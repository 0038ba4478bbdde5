#!/usr/bin/env python3
"""Copy a routed netlist, renaming every cell instance that shares its name with a port or net of
its module. The flow's hierarchical netlist writer can give an instance the name of a port it
created, which Verilog forbids and which Icarus and Yosys refuse."""
import re
import sys


def main():
    source, target = sys.argv[1], sys.argv[2]
    declared = set()
    renamed = 0
    with open(source) as netlist, open(target, "w") as out:
        for line in netlist:
            if re.match(r"\s*module\s", line):
                declared = set()
            else:
                declaration = re.match(r"\s*(input|output|inout|wire)\s+(\[[^\]]*\]\s*)?(\S+?)\s*;", line)
                if declaration:
                    declared.add(declaration.group(3))
                else:
                    cell = re.match(r"(\s*\S+\s+)(\S+)(\s*\(.*)", line, re.S)
                    if cell and cell.group(2) in declared:
                        line = f"{cell.group(1)}{cell.group(2)}_cell{cell.group(3)}"
                        renamed += 1
            out.write(line)
    print(f"netlist_names: {renamed} instances renamed")


if __name__ == "__main__":
    main()
