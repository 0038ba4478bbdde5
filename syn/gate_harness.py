#!/usr/bin/env python3
"""Write the harness that places a gate-level netlist in the X-reset testbench.

The harness is generated, because its ports follow the netlist. Every input other than the
clocks and resets is tied, to X where its name matches --x-inputs and to 0 otherwise. The
outputs whose names match --control are checked by name in every call of check().
"""

import argparse
import re
import sys

HEADER = re.compile(r"\s*module\s+(\\\S+|\w+)")
DECLARATION = re.compile(r"\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\\\S+|\w+)\s*;")
CLOCKS_AND_RESETS = ("core_clk", "core_rst_n", "ing_clk", "ing_rst_n")

# data-side inputs of the block, which may carry anything while their valid or select is low
X_INPUTS = (r"^(s_axis_t(data|user)|m_axi_(bid|bresp|rid|rdata|rresp|rlast)"
            r"|apb_p(write|addr|wdata|strb|prot))$")
# valids, readies and requests, interrupts and the error pair; PREADY and TREADY end in ready
CONTROL = r"(valid|ready|_req)$|^irq_|^err_(minor|major)$|^apb_pslverr$"


def read_ports(netlist, top):
    ports = []
    found = False
    with open(netlist, encoding="utf-8", errors="replace") as source:
        for line in source:
            if not found:
                match = HEADER.match(line)
                found = bool(match) and match[1] == top
                continue
            if line.lstrip().startswith("endmodule"):
                return ports
            match = DECLARATION.match(line)
            if match:
                width = abs(int(match[2]) - int(match[3])) + 1 if match[2] else 1
                ports.append((match[1], width, match[4]))
    return ports if found else None


def reference(name):
    return name + " " if name.startswith("\\") else name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("output")
    parser.add_argument("--x-inputs", default=X_INPUTS)
    parser.add_argument("--control", default=CONTROL)
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.top)
    if ports is None:
        sys.exit(f"gate_harness: no module {args.top} in {args.netlist}")
    names = {name for _, _, name in ports}
    for required in ("core_clk", "core_rst_n"):
        if required not in names:
            sys.exit(f"gate_harness: {args.top} has no port {required}")
    if ("ing_clk" in names) != ("ing_rst_n" in names):
        sys.exit(f"gate_harness: {args.top} has only one of ing_clk and ing_rst_n")
    inouts = [name for kind, _, name in ports if kind == "inout"]
    if inouts:
        sys.exit(f"gate_harness: inout ports are not handled: {', '.join(inouts)}")

    x_inputs = re.compile(args.x_inputs)
    control_form = re.compile(args.control)
    control = [(width, name) for kind, width, name in ports
               if kind == "output" and control_form.search(name)]
    if not control:
        sys.exit(f"gate_harness: no output of {args.top} matches {args.control!r}")

    lines = ["module prs_gate_harness (",
             "    input  ing_clk,",
             "    input  ing_rst_n,",
             "    input  core_clk,",
             "    input  core_rst_n,",
             "    output ing_present",
             ");",
             "",
             f"  assign ing_present = 1'b{int('ing_clk' in names)};",
             ""]
    for kind, width, name in ports:
        if kind == "output":
            lines.append(f"  wire [{width - 1}:0] {reference(name)};")
    lines.append("")

    connections = []
    tied = {"x": [], "0": []}
    for kind, width, name in ports:
        if name in CLOCKS_AND_RESETS:
            value = name
        elif kind == "output":
            value = reference(name)
        elif x_inputs.search(name):
            value = f"{{{width}{{1'bx}}}}"
            tied["x"].append(name)
        else:
            value = f"{{{width}{{1'b0}}}}"
            tied["0"].append(name)
        connections.append(f"      .{reference(name)}({value})")
    lines.append(f"  {reference(args.top)} dut (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")

    lines.append(f"  reg [{len(control) - 1}:0] reported;")
    lines.append("")
    lines.append("  task automatic new_phase;")
    lines.append("    reported = 0;")
    lines.append("  endtask")
    lines.append("")
    lines.append("  // unknown control outputs, each named once per phase")
    lines.append("  task automatic check(input reg [8*24-1:0] phase, inout integer unknown,")
    lines.append("                       inout integer samples);")
    for index, (width, name) in enumerate(control):
        lines.append(f"    if ($isunknown({reference(name)})) begin")
        lines.append("      unknown = unknown + 1;")
        lines.append(f"      if (!reported[{index}])")
        lines.append(f'        $display("xreset: %0t ps, %0s: {name} = %b", $time, phase, '
                     f"{reference(name)});")
        lines.append(f"      reported[{index}] = 1'b1;")
        lines.append("    end")
    lines.append(f"    samples = samples + {len(control)};")
    lines.append("  endtask")
    lines.append("")
    lines.append("  task automatic show(input reg [8*24-1:0] phase);")
    formats = " ".join(f"{name}=%b" for _, name in control)
    values = ", ".join(reference(name) for _, name in control)
    lines.append(f'    $display("xreset: end of %0s: {formats}", phase, {values});')
    lines.append("  endtask")
    lines.append("")
    lines.append("  initial begin")
    lines.append(f'    $display("xreset: {args.top}, {len(control)} control outputs checked: '
                 f'{" ".join(name for _, name in control)}");')
    lines.append(f'    $display("xreset: inputs held at X: {" ".join(tied["x"]) or "none"}");')
    lines.append(f'    $display("xreset: inputs held at 0: {" ".join(tied["0"]) or "none"}");')
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")

    with open(args.output, "w", encoding="utf-8") as out:
        out.write("// generated by syn/gate_harness.py\n")
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
