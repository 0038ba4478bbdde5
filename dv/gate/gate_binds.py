#!/usr/bin/env python3
"""Copy the bind files of the checkers, leaving out the binds that cannot reach a gate model.

A bind is left out when it targets a submodule of a unit that is a gate model, or when it
connects anything but ports of such a unit, or names a signal inside the instance of one
(u_seq.u_frames.start_fire in a bind to prs_top, for example). Each bind left out is printed.
"""

import argparse
import os
import re
import sys

BIND = re.compile(r"^bind\s+(\w+)\s+(\w+)\b")
CONNECTION = re.compile(r"\s*\.\w+\s*\((.*)\)\s*,?\s*$")
IDENTIFIER = re.compile(r"(?<![\w'.$])([A-Za-z_]\w*)")
PORT = re.compile(r"^\s*(input|output|inout)\b.*?(\w+)\s*,?\s*(//.*)?$")


def unit_modules(file_list):
    with open(file_list, encoding="utf-8") as text:
        return [os.path.splitext(os.path.basename(line.strip()))[0] for line in text if line.strip().endswith(".sv")]


def unit_ports(source, module):
    with open(source, encoding="utf-8") as text:
        lines = text.read().splitlines()
    start = next(k for k, line in enumerate(lines) if re.match(rf"module\s+{module}\b", line))
    ports = set()
    for line in lines[start:]:
        if line.startswith(");"):
            break
        match = PORT.match(line.split("//")[0])
        if match:
            ports.add(match[2])
    return ports


def statements(lines):
    """Bind statements as line ranges, other lines one by one."""
    k = 0
    while k < len(lines):
        if BIND.match(lines[k]):
            end = k
            while not lines[end].rstrip().endswith(");"):
                end += 1
            yield True, lines[k:end + 1]
            k = end + 1
        else:
            yield False, [lines[k]]
            k += 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output_dir")
    parser.add_argument("--unit", action="append", default=[], help="unit that is a gate model, prs_seq for example")
    parser.add_argument("binds", nargs="+")
    args = parser.parse_args()

    submodules = {}
    ports = {}
    for unit in args.unit:
        folder = f"rtl/units/{unit[len('prs_'):]}"
        for module in unit_modules(f"{folder}/{unit}.f"):
            submodules[module] = unit
        ports[unit] = unit_ports(f"{folder}/{unit}.sv", unit)
    instances = {f"u_{unit[len('prs_'):]}": unit for unit in args.unit}

    os.makedirs(args.output_dir, exist_ok=True)
    for path in args.binds:
        with open(path, encoding="utf-8") as text:
            lines = text.read().splitlines()
        kept = []
        for is_bind, block in statements(lines):
            if not is_bind:
                kept += block
                continue
            target, checker = BIND.match(block[0]).groups()
            names = set()
            for line in block[1:]:
                match = CONNECTION.match(line.split("//")[0])
                if match:
                    names.update(IDENTIFIER.findall(match[1]))
            reason = None
            if target in ports:
                inner = sorted(names - ports[target])
                if inner:
                    reason = f"internal signals of {target} ({', '.join(inner[:4])})"
            elif target in submodules:
                reason = f"submodule of {submodules[target]}"
            else:
                reached = sorted(instance for instance in instances
                                 if any(re.search(rf"\b{instance}\.", line) for line in block))
                if reached:
                    reason = "signals inside " + ", ".join(f"{instances[name]} ({name})" for name in reached)
            if reason:
                print(f"gate: left out {checker} bound to {target} ({os.path.basename(path)}), {reason}")
            else:
                kept += block
        with open(os.path.join(args.output_dir, os.path.basename(path)), "w", encoding="utf-8") as output:
            output.write("\n".join(kept) + "\n")


if __name__ == "__main__":
    sys.exit(main())
