#!/usr/bin/env python3
"""Compare sw/smie_regs.h with rtl/smie_regs_pkg.sv.

Every localparam and enum member NAME of the package must appear in the header as
SMIE_NAME with the same value, and the header may define nothing else. Each field's
MASK must equal its WIDTH ones shifted by SHIFT. A line of either file that is not
understood is a failure.
"""

import re
import sys
from pathlib import Path

SV_LITERAL = re.compile(r"^(?:(\d+)'([hdb]))?([0-9a-fA-F_]+)$")
SV_PARAM = re.compile(
    r"^localparam\s+(?:int\s+unsigned|logic(?:\s*\[[^\]]+\])?)\s+(\w+)\s*=\s*([0-9a-zA-Z_']+)\s*;$"
)
SV_ENUM_OPEN = re.compile(r"^typedef\s+enum\s+logic\s*\[[^\]]+\]\s*\{$")
SV_ENUM_MEMBER = re.compile(r"^(\w+)\s*=\s*([0-9a-zA-Z_']+)\s*,?$")
SV_ENUM_CLOSE = re.compile(r"^\}\s*(\w+)\s*;$")
SV_SKIP = re.compile(
    r"^(//.*|/\* verilator lint_(on|off) \w+ \*/|package smie_regs_pkg;|endpackage)$"
)

C_DEFINE = re.compile(r"^#define\s+(SMIE_\w+)\s+(0x[0-9a-fA-F]+|\d+)u$")
C_SKIP = re.compile(r"^(/\*.*\*/|#ifndef SMIE_REGS_H|#define SMIE_REGS_H|#endif)$")


def sv_value(text):
    match = SV_LITERAL.match(text)
    if not match:
        return None
    base = {"h": 16, "d": 10, "b": 2, None: 10}[match.group(2)]
    return int(match.group(3).replace("_", ""), base)


def parse_sv(path, errors):
    names = {}
    in_enum = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        where = f"{path}:{number}"
        if not line or SV_SKIP.match(line):
            continue
        if in_enum:
            member = SV_ENUM_MEMBER.match(line)
            if member:
                name, value = member.group(1), sv_value(member.group(2))
            elif SV_ENUM_CLOSE.match(line):
                in_enum = False
                continue
            else:
                errors.append(f"{where}: not understood: {line}")
                continue
        elif SV_ENUM_OPEN.match(line):
            in_enum = True
            continue
        else:
            param = SV_PARAM.match(line)
            if not param:
                errors.append(f"{where}: not understood: {line}")
                continue
            name, value = param.group(1), sv_value(param.group(2))
        if value is None:
            errors.append(f"{where}: value not understood: {line}")
        elif name in names:
            errors.append(f"{where}: {name} defined twice")
        else:
            names[name] = value
    if in_enum:
        errors.append(f"{path}: enum not closed")
    return names


def parse_c(path, errors):
    names = {}
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        where = f"{path}:{number}"
        if not line or C_SKIP.match(line):
            continue
        define = C_DEFINE.match(line)
        if not define:
            errors.append(f"{where}: not understood: {line}")
            continue
        name, value = define.group(1)[len("SMIE_"):], int(define.group(2), 0)
        if name in names:
            errors.append(f"{where}: SMIE_{name} defined twice")
        else:
            names[name] = value
    return names


def main():
    root = Path(__file__).resolve().parent.parent
    sv_path = Path(sys.argv[1]) if len(sys.argv) > 1 else root / "rtl" / "smie_regs_pkg.sv"
    c_path = Path(sys.argv[2]) if len(sys.argv) > 2 else root / "sw" / "smie_regs.h"
    errors = []
    sv_names = parse_sv(sv_path, errors)
    c_names = parse_c(c_path, errors)
    checks = 0

    for name in sorted(set(sv_names) | set(c_names)):
        checks += 1
        if name not in c_names:
            errors.append(f"SMIE_{name} missing from {c_path.name}")
        elif name not in sv_names:
            errors.append(f"SMIE_{name} is not in {sv_path.name}")
        elif sv_names[name] != c_names[name]:
            errors.append(f"{name}: {sv_names[name]:#x} in {sv_path.name}, "
                          f"{c_names[name]:#x} in {c_path.name}")

    for name, mask in sorted(sv_names.items()):
        if not name.endswith("_MASK"):
            continue
        checks += 1
        field = name[:-len("_MASK")]
        shift, width = sv_names.get(field + "_SHIFT"), sv_names.get(field + "_WIDTH")
        if shift is None or width is None:
            errors.append(f"{name} has no SHIFT or WIDTH")
        elif mask != ((1 << width) - 1) << shift:
            errors.append(f"{name} is {mask:#x}, SHIFT and WIDTH give "
                          f"{((1 << width) - 1) << shift:#x}")

    for error in errors:
        print(f"FAIL {error}")
    failed = len(errors)
    print(f"{max(checks - failed, 0)} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
