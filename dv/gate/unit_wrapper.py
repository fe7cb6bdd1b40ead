#!/usr/bin/env python3
"""Put the synthesized netlist of one unit in place of its RTL in the top-level testbench.

The netlist module is renamed (by default to <module>_gate) and a wrapper with the RTL module name,
its parameters and the netlist's flat ports instantiates it. A netlist keeps no parameters, so the
wrapper takes the parameter values of the synthesis run. An instance with other values falls back
to the RTL copy named by --rtl, or stops the simulation when there is none.
"""
import argparse
import re
import sys

MODULE_HEAD = re.compile(r"^module\s+(\\\S+|\w+)\s*\(")
PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:(\[\d+:\d+\])\s+)?(\\\S+|\w+)\s*;")


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--module", required=True, help="module name of the unit's RTL")
    parser.add_argument("--gate", help="new name of the netlist module")
    parser.add_argument("--param", action="append", default=[], metavar="NAME=VALUE",
                        help="parameter value of the synthesis run")
    parser.add_argument("--rtl", help="renamed RTL module for instances with other values")
    parser.add_argument("--out-netlist", required=True)
    parser.add_argument("--out-wrapper", required=True)
    return parser.parse_args()


def rename_netlist(path, out_path, module, gate):
    """Copy the netlist with its top module renamed, and return the top module's ports."""
    modules = []
    ports = []
    inside = False
    with open(path) as source, open(out_path, "w") as out:
        for line in source:
            head = MODULE_HEAD.match(line)
            if head:
                name = head.group(1)
                modules.append(name)
                inside = name == module
                if inside:
                    line = line.replace(name, gate, 1)
            elif inside:
                decl = PORT_DECL.match(line)
                if decl:
                    ports.append((decl.group(1), decl.group(2) or "", decl.group(3)))
                elif line.startswith("endmodule"):
                    inside = False
            out.write(line)

    # other modules of the netlist would share names with the RTL
    if modules != [module]:
        sys.exit("unit_wrapper: %s holds modules %s, expected only %s"
                 % (path, " ".join(modules), module))
    if not ports:
        sys.exit("unit_wrapper: no ports found for %s in %s" % (module, path))
    return ports


def write_wrapper(out_path, module, gate, params, rtl, ports):
    lines = []
    if params:
        lines.append("module %s #(" % module)
        lines.append(",\n".join("    parameter %s = %s" % item for item in params))
        lines.append(") (")
    else:
        lines.append("module %s (" % module)
    decls = []
    for direction, width, name in ports:
        decls.append("    %s wire %s%s" % (direction, width + " " if width else "", name))
    lines.append(",\n".join(decls))
    lines.append(");")
    lines.append("")

    connections = ",\n".join("      .%s(%s)" % (name, name) for _, _, name in ports)
    match = " && ".join("(%s == %s)" % item for item in params) or "1"
    lines.append("  if (%s) begin : g_gate" % match)
    lines.append("    %s u_gate (" % gate)
    lines.append(connections)
    lines.append("    );")
    lines.append("  end else begin : g_rtl")
    if rtl:
        overrides = ",\n".join("      .%s(%s)" % (name, name) for name, _ in params)
        lines.append("    %s #(" % rtl)
        lines.append(overrides)
        lines.append("    ) u_rtl (")
        lines.append(connections)
        lines.append("    );")
    else:
        lines.append('    initial $fatal(1, "%s: the netlist was synthesized with other parameters");'
                     % module)
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    with open(out_path, "w") as out:
        out.write("\n".join(lines) + "\n")


def main():
    args = parse_args()
    params = []
    for text in args.param:
        name, _, value = text.partition("=")
        if not value:
            sys.exit("unit_wrapper: expected NAME=VALUE, got %s" % text)
        params.append((name, value))
    if args.rtl and not params:
        sys.exit("unit_wrapper: --rtl needs the parameters that select the netlist")
    gate = args.gate or args.module + "_gate"
    ports = rename_netlist(args.netlist, args.out_netlist, args.module, gate)
    write_wrapper(args.out_wrapper, args.module, gate, params, args.rtl, ports)
    print("%s: %d ports, netlist module %s" % (args.module, len(ports), gate))


if __name__ == "__main__":
    main()
