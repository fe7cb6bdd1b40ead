#!/usr/bin/env python3
# A port named <prefix>_valid[_<suffix>] qualifies every other port of the same direction that is
# named <prefix>[_<suffix>] or starts with <prefix>_ and ends with _<suffix>. Qualified inputs are
# driven X, as a neighbour's data bus may be, inputs with ready in their name are held high and
# every other input low. After reset an output must be known in every cycle, except a qualified
# one, which only needs to be known while one of its valid bits is high. An AXI channel's valid
# (s_axi_arvalid) qualifies the other fields of its channel in the same way. Read data that
# answers an input read enable of the cycle before is not checked, as the enable is held low.

import argparse
import re
import sys

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
AXI_VALID = re.compile(r"^(\w+_axi_(?:aw|w|b|ar|r))valid$")
READ_ENABLE = re.compile(r"^(\w+_rd_)en$")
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
    names = [name for kind, name, _ in ports if kind == direction]
    valids = []
    for name in names:
        words = name.split("_")
        if "valid" in words[1:]:
            split = words.index("valid", 1)
            valids.append((name, "_".join(words[:split]), "_".join(words[split + 1:])))
    # an AXI channel valid (m_axi_arvalid) qualifies the fields of its channel (m_axi_araddr), and
    # a RAM read enable (mac_keystore_rd_en) its address (mac_keystore_rd_slot)
    channels = []
    for name in names:
        match = AXI_VALID.match(name) or READ_ENABLE.match(name)
        if match:
            channels.append((name, match.group(1)))
    result = {}
    for name in names:
        if "valid" in name.split("_") or AXI_VALID.match(name) or READ_ENABLE.match(name):
            continue
        for valid, prefix in channels:
            if name.startswith(prefix):
                result[name] = valid
        if name in result:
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


def read_data(ports):
    # an output keystore_mac_rd_key answers the input read enable mac_keystore_rd_en of the cycle
    # before, which the testbench holds low
    inputs = {name for kind, name, _ in ports if kind == "input"}
    result = {}
    for kind, name, _ in ports:
        words = name.split("_")
        if kind == "output" and len(words) > 3 and words[2] == "rd":
            enable = f"{words[1]}_{words[0]}_rd_en"
            if enable in inputs:
                result[name] = enable
    return result


def input_value(name, width, qualified):
    if name in qualified:
        return f"{{{width}{{1'bx}}}}"
    if "ready" in name.split("_"):
        return f"{{{width}{{1'b1}}}}"
    return f"{{{width}{{1'b0}}}}"


def read_blackboxes(path, prefix):
    # ports of the black-box modules of a Yosys RTLIL file whose names start with prefix
    modules = {}
    blackbox = False
    current = None
    with open(path, errors="replace") as rtlil:
        for line in rtlil:
            words = line.split()
            if not words:
                continue
            if words[0] == "attribute" and words[1:] == ["\\blackbox", "1"]:
                blackbox = True
            elif words[0] == "module":
                name = words[1].lstrip("\\")
                current = name if blackbox and name.startswith(prefix) else None
                if current:
                    modules[current] = []
                blackbox = False
            elif words[0] == "end":
                current = None
            elif current and words[0] == "wire":
                width = int(words[words.index("width") + 1]) if "width" in words else 1
                for kind in ("input", "output", "inout"):
                    if kind in words:
                        index = int(words[words.index(kind) + 1])
                        modules[current].append((index, kind, words[-1].lstrip("\\"), width))
    return {name: [port[1:] for port in sorted(ports)] for name, ports in modules.items()}


def instance_parameters(path, module):
    # parameter names that the glue netlist passes to a black box
    names = []
    inside = False
    with open(path, errors="replace") as netlist:
        for line in netlist:
            if not inside and re.match(rf"^\s*{module}\s+#\(", line):
                inside = True
                continue
            if inside:
                match = re.match(r"^\s*\.(\w+)\(", line)
                if match:
                    if match.group(1) not in names:
                        names.append(match.group(1))
                elif line.strip().startswith(")"):
                    inside = False
    return names


def stub(module, ports, parameters):
    # a black-box unit of the glue netlist: unknown before reset, then control outputs low (or
    # high for a ready) and qualified outputs unknown
    qualified = qualifiers(ports, "output")
    lines = [f"module {module} ("]
    lines.append(",\n".join(
        f"    {kind} wire {f'[{width - 1}:0] ' if width > 1 else ''}{name}" for kind, name, width in ports))
    lines.append(");")
    lines.append("")
    for name in parameters:
        lines.append(f"  parameter {name} = 0;")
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

    lines = ["// generated by dv/gate/reset_tb.py", "`timescale 1ns / 1ps", ""]
    lines += ["module smie_gate_reset_tb;", ""]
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
    answers = read_data(ports)
    for index, (name, width) in enumerate(outputs):
        if name in answers:
            continue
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
    checked = len(outputs) - len(answers)
    lines.append("    if (unknown_count == 0)")
    lines.append(f"      $display(\"PASS gate_reset {module}: {checked} outputs "
                 f"({len(out_qualified)} qualified, {len(answers)} read data not checked) known "
                 f"for {RUN_CYCLES} cycles after reset\");")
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
    parser.add_argument("--stubs", metavar="RTLIL",
                        help="the glue synthesis RTLIL, whose smie_ black boxes are written as stubs")
    parser.add_argument("--out", required=True)
    parser.add_argument("--stub-out")
    parser.add_argument("--list", action="store_true", help="print the qualified outputs")
    args = parser.parse_args()

    try:
        ports = read_ports(args.netlist, args.module)
        text = testbench(args.module, ports)
        stubs = []
        if args.stubs:
            blackboxes = read_blackboxes(args.stubs, "smie_")
            if not blackboxes:
                raise ValueError(f"{args.stubs}: no black boxes")
            for module, ports in sorted(blackboxes.items()):
                parameters = instance_parameters(args.netlist, module)
                stubs.append(stub(module, ports, parameters))
    except (OSError, ValueError) as error:
        print(f"reset_tb: {error}", file=sys.stderr)
        return 1
    if stubs and not args.stub_out:
        print("reset_tb: --stubs needs --stub-out", file=sys.stderr)
        return 1

    with open(args.out, "w") as out:
        out.write(text)
    if args.stub_out:
        with open(args.stub_out, "w") as out:
            out.write("// generated by dv/gate/reset_tb.py\n`timescale 1ns / 1ps\n\n" + "\n".join(stubs))
    if args.list:
        for name, enable in sorted(read_data(ports).items()):
            print(f"{name} not checked, it answers {enable}, which is held low")
        for name, valid in sorted(qualifiers(ports, "output").items()):
            print(f"{name} qualified by {valid}")
        for name, valid in sorted(qualifiers(ports, "input").items()):
            print(f"input {name} driven X, qualified by {valid}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
