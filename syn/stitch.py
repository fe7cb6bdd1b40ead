#!/usr/bin/env python3
"""Join the top-level glue netlist and the unit netlists into one hierarchical netlist.

The glue netlist holds smie_top with every unit left as a black box. Each black-box instance is
retyped to the module of its own unit netlist and loses its parameter list, because a gate
netlist has no parameters. A unit synthesized more than once with different parameters (the
four ingress ports) is renamed per variant, so that every module name is unique.
"""
import argparse
import re
import sys

INSTANCE_START = re.compile(r"^(\s*)(smie_\w+)\s+(#\(|(\\\S+|\w+)\s*\()\s*$")
PARAMETER_END = re.compile(r"^(\s*)\)\s+(\\\S+|\w+)\s*\(\s*$")
MODULE_HEAD = re.compile(r"^module\s+(\\\S+|\w+)\s*\(")


def parse_bindings(texts):
    bindings = {}
    for text in texts:
        instance, _, module = text.partition("=")
        if not module:
            sys.exit("stitch: expected instance=module, got %s" % text)
        bindings[instance] = module
    return bindings


def retype_glue(lines, bindings, units):
    output = []
    seen = set()
    index = 0
    while index < len(lines):
        line = lines[index]
        match = INSTANCE_START.match(line)
        if not match:
            output.append(line)
            index += 1
            continue

        indent, module = match.group(1), match.group(2)
        if match.group(3) == "#(":
            # skip the parameter list up to the instance name
            end = index + 1
            while end < len(lines) and not PARAMETER_END.match(lines[end]):
                end += 1
            if end == len(lines):
                sys.exit("stitch: parameter list of a %s instance has no end" % module)
            name = PARAMETER_END.match(lines[end]).group(2)
            index = end + 1
        else:
            name = match.group(4)
            index += 1

        plain = name.lstrip("\\")
        target = bindings.get(plain, module)
        if target not in units:
            sys.exit("stitch: no unit netlist for instance %s of %s" % (plain, module))
        seen.add(plain)
        output.append("%s%s %s (\n" % (indent, target, name))

    missing = set(bindings) - seen
    if missing:
        sys.exit("stitch: bound instances not found in the glue netlist: %s" % ", ".join(sorted(missing)))
    return output


def read_unit(path, rename):
    with open(path) as handle:
        lines = handle.readlines()
    modules = [MODULE_HEAD.match(line).group(1) for line in lines if MODULE_HEAD.match(line)]
    if len(modules) != 1:
        sys.exit("stitch: %s holds %d modules, expected one" % (path, len(modules)))
    name = modules[0]
    if rename:
        lines = [re.sub(r"^module\s+%s\s*\(" % re.escape(name), "module %s(" % rename, line, count=1)
                 if MODULE_HEAD.match(line) else line for line in lines]
        name = rename
    return name, lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--glue", required=True, help="netlist of smie_top with black-box units")
    parser.add_argument("--unit", action="append", default=[],
                        help="netlist path, or path=new_module_name to rename its module")
    parser.add_argument("--bind", action="append", default=[],
                        help="instance=module for instances of a renamed unit")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    units = {}
    for text in args.unit:
        path, _, rename = text.partition("=")
        name, lines = read_unit(path, rename)
        if name in units:
            sys.exit("stitch: module %s comes from two unit netlists" % name)
        units[name] = lines

    with open(args.glue) as handle:
        glue = handle.readlines()
    glue_modules = [MODULE_HEAD.match(line).group(1) for line in glue if MODULE_HEAD.match(line)]
    if glue_modules != ["smie_top"]:
        sys.exit("stitch: glue netlist holds %s, expected smie_top alone" % ", ".join(glue_modules))

    top = retype_glue(glue, parse_bindings(args.bind), units)
    with open(args.out, "w") as handle:
        handle.writelines(top)
        for name in sorted(units):
            handle.write("\n")
            handle.writelines(units[name])
    print("stitch: smie_top with %d unit netlists written to %s" % (len(units), args.out))


if __name__ == "__main__":
    main()
