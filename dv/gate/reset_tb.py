#!/usr/bin/env python3
# Writes the reset testbench of one synthesized unit (smie_gate_reset_tb), from the ports of its
# netlist. Generated output, not committed: mk/gate.mk runs this for every netlist.
#
# A port named <prefix>_valid[_<suffix>] qualifies every other port of the same direction that
# is named <prefix>[_<suffix>] or starts with <prefix>_ and ends with _<suffix>. Qualified inputs are driven X, as a neighbour's data
# bus may be, inputs with ready in their name are held high and every other input low. After
# reset an output must be known in every cycle, except a qualified one, which only needs to be
# known while one of its valid bits is high.

import argparse
import re
import sys

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
HEADER = re.compile(r"^\s*module\s+(\\?\S+?)\s*\(")

X_CYCLES = 4
RESET_CYCLES = 16
RUN_CYCLES = 400


def read_ports(path, module):
    ports = []
    inside = False
    found = False
    with open(path, errors="replace") as netlist:
        for line in netlist:
            header = HEADER.match(line)
            if header:
                inside = header.group(1) == module
                found = found or inside
                continue
            if not inside:
                continue
            if line.startswith("endmodule"):
                break
            match = PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, name, width))
    if not found:
        raise ValueError(f"{path}: no module {module}")
    if not ports:
        raise ValueError(f"{path}: module {module} has no ports")
    if any(direction == "inout" for direction, _, _ in ports):
        raise ValueError(f"{path}: module {module} has an inout port")
    return ports


def qualifiers(ports, direction):
    """Maps each qualified port of one direction to the valid ports that qualify it."""
    names = [name for kind, name, _ in ports if kind == direction]
    valids = []
    for name in names:
        words = name.split("_")
        if "valid" in words[1:]:
            split = words.index("valid", 1)
            valids.append((name, "_".join(words[:split]), "_".join(words[split + 1:])))
    result = {}
    for name in names:
        if "valid" in name.split("_"):
            continue
        best = None
        for valid, prefix, suffix in valids:
            bare = prefix + ("_" + suffix if suffix else "")
            if name != bare:
                if not name.startswith(prefix + "_"):
                    continue
                if suffix and not name.endswith("_" + suffix):
                    continue
            if best is None or len(prefix) + len(suffix) > len(best[1]) + len(best[2]):
                best = (valid, prefix, suffix)
        if best is not None:
            result[name] = best[0]
    return result


def input_value(name, width, qualified):
    if name in qualified:
        return f"{{{width}{{1'bx}}}}"
    if "ready" in name.split("_"):
        return f"{{{width}{{1'b1}}}}"
    return f"{{{width}{{1'b0}}}}"


def stub(module, ports):
    """A unit left as a black box in the glue netlist, driving its outputs as the unit check
    allows: unknown before reset, then every unqualified output low (or high for a ready), and
    every qualified output unknown."""
    qualified = qualifiers(ports, "output")
    lines = [f"module {module} ("]
    lines.append(",\n".join(
        f"    {kind} wire {f'[{width - 1}:0] ' if width > 1 else ''}{name}" for kind, name, width in ports))
    lines.append(");")
    lines.append("")
    lines.append("  wire reset_known = (rst_n === 1'b0) || (rst_n === 1'b1);")
    lines.append("")
    for kind, name, width in ports:
        if kind == "output":
            value = input_value(name, width, qualified)
            lines.append(f"  assign {name} = reset_known ? {value} : {{{width}{{1'bx}}}};")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def testbench(module, ports):
    names = [name for _, name, _ in ports]
    if "clk" not in names or "rst_n" not in names:
        raise ValueError(f"{module} has no clk or rst_n port")
    in_qualified = qualifiers(ports, "input")
    out_qualified = qualifiers(ports, "output")
    outputs = [(name, width) for kind, name, width in ports if kind == "output"]
    if not outputs:
        raise ValueError(f"{module} has no outputs")

    lines = ["`timescale 1ns / 1ps", "", "module smie_gate_reset_tb;", ""]
    lines.append("  reg clk;")
    lines.append("  reg rst_n;")
    lines.append("  integer cycle;")
    lines.append("  integer unknown_count;")
    lines.append(f"  reg [{len(outputs) - 1}:0] unknown_seen;")
    lines.append("")
    for name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    lines.append("")

    connections = []
    for kind, name, width in ports:
        if name in ("clk", "rst_n"):
            connections.append((name, name))
        elif kind == "input":
            connections.append((name, input_value(name, width, in_qualified)))
        else:
            connections.append((name, name))
    lines.append(f"  {module} u_dut (")
    lines.append(",\n".join(f"      .{name}({value})" for name, value in connections))
    lines.append("  );")
    lines.append("")

    lines.append("  initial clk = 1'b0;")
    lines.append("  always #5 clk = ~clk;")
    lines.append("")
    lines.append("  initial begin")
    lines.append("    rst_n         = 1'bx;")
    lines.append("    cycle         = 0;")
    lines.append("    unknown_count = 0;")
    lines.append("    unknown_seen  = 0;")
    lines.append(f"    repeat ({X_CYCLES}) @(posedge clk);")
    lines.append("    #1 rst_n = 1'b0;")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge clk);")
    lines.append("    #1 rst_n = 1'b1;")
    lines.append("")
    lines.append(f"    repeat ({RUN_CYCLES}) begin")
    lines.append("      @(negedge clk);")
    for index, (name, width) in enumerate(outputs):
        if name in out_qualified:
            condition = f"(|{out_qualified[name]} !== 1'b0) && (^{name} === 1'bx)"
            what = f"{name} while {out_qualified[name]} is high"
        else:
            condition = f"^{name} === 1'bx"
            what = name
        lines.append(f"      if (({condition}) && !unknown_seen[{index}]) begin")
        lines.append(f"        unknown_seen[{index}] = 1'b1;")
        lines.append("        unknown_count = unknown_count + 1;")
        lines.append(f"        $display(\"unknown {what} = %b, %0d cycles after reset\", {name}, cycle);")
        lines.append("      end")
    lines.append("      cycle = cycle + 1;")
    lines.append("    end")
    lines.append("")
    checked = len(outputs)
    lines.append("    if (unknown_count == 0)")
    lines.append(f"      $display(\"PASS gate_reset {module}: {checked} outputs "
                 f"({len(out_qualified)} qualified) known for {RUN_CYCLES} cycles after reset\");")
    lines.append(f"    else $display(\"FAIL gate_reset {module}: %0d outputs unknown after reset\", "
                 "unknown_count);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--module", required=True)
    parser.add_argument("--stub", action="append", default=[], metavar="NETLIST=MODULE",
                        help="a unit netlist whose top module is written as a black-box stub")
    parser.add_argument("--out", required=True)
    parser.add_argument("--stub-out")
    parser.add_argument("--list", action="store_true", help="print the qualified outputs")
    args = parser.parse_args()

    try:
        ports = read_ports(args.netlist, args.module)
        text = testbench(args.module, ports)
        stubs = []
        for entry in args.stub:
            netlist, module = entry.rsplit("=", 1)
            stubs.append(stub(module, read_ports(netlist, module)))
    except (OSError, ValueError) as error:
        print(f"reset_tb: {error}", file=sys.stderr)
        return 1
    if stubs and not args.stub_out:
        print("reset_tb: --stub needs --stub-out", file=sys.stderr)
        return 1

    with open(args.out, "w") as out:
        out.write(text)
    if args.stub_out:
        with open(args.stub_out, "w") as out:
            out.write("`timescale 1ns / 1ps\n\n" + "\n".join(stubs))
    if args.list:
        for name, valid in sorted(qualifiers(ports, "output").items()):
            print(f"{name} qualified by {valid}")
        for name, valid in sorted(qualifiers(ports, "input").items()):
            print(f"input {name} driven X, qualified by {valid}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
