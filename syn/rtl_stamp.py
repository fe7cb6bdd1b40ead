#!/usr/bin/env python3
"""Record the RTL a netlist was synthesized from, and check that record against the tree.

The files of a unit follow from the module, package and macro names in its source, as every
module and package sits in a file of its own name. Paths are relative to the top of the tree,
which must be the current directory.
"""
import argparse
import hashlib
import os
import re
import sys

RTL_DIR = "rtl"
IDENTIFIER = re.compile(r"`?[A-Za-z_][A-Za-z0-9_$]*")
DECLARATION = re.compile(r"^\s*(?:module|package|interface)\s+(?:automatic\s+|static\s+)?(\w+)", re.M)
MACRO_DEFINITION = re.compile(r"`define\s+(\w+)")
COMMENT_OR_STRING = re.compile(r'//[^\n]*|/\*.*?\*/|"(?:\\.|[^"\\\n])*"', re.S)


class StampError(Exception):
    pass


def words(text):
    return text.split() if text else []


def normal_params(text):
    tokens = words(text)
    if len(tokens) % 2:
        raise StampError(f"parameters must come as name value pairs, got '{text}'")
    pairs = sorted(zip(tokens[0::2], tokens[1::2]))
    return " ".join(f"{name} {value}" for name, value in pairs)


def normal_defines(text):
    tokens = words(text)
    defines = []
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token == "-D":
            if index + 1 == len(tokens):
                raise StampError(f"-D without a name in '{text}'")
            token = "-D" + tokens[index + 1]
            index += 1
        elif not token.startswith("-D"):
            raise StampError(f"defines must be -D options, got '{token}'")
        defines.append(token)
        index += 1
    return " ".join(sorted(set(defines)))


def normal_blackboxes(text):
    return " ".join(sorted(set(words(text))))


def rtl_sources():
    if not os.path.isdir(RTL_DIR):
        raise StampError(f"no {RTL_DIR}/ in {os.getcwd()}, run from the top of the tree")
    sources = {}
    for name in sorted(os.listdir(RTL_DIR)):
        if name.endswith(".sv"):
            sources[name[:-3]] = os.path.join(RTL_DIR, name)
    return sources


def scan(path):
    with open(path, errors="replace") as source:
        text = COMMENT_OR_STRING.sub(" ", source.read())
    declared = DECLARATION.findall(text)
    tokens = set(IDENTIFIER.findall(text))
    macros = {token[1:] for token in tokens if token.startswith("`")}
    return declared, {token for token in tokens if not token.startswith("`")}, macros, \
        set(MACRO_DEFINITION.findall(text))


def needed_files(unit, blackboxes):
    sources = rtl_sources()
    if unit not in sources:
        raise StampError(f"no {RTL_DIR}/{unit}.sv for unit {unit}")
    for name in blackboxes:
        if name not in sources:
            raise StampError(f"no {RTL_DIR}/{name}.sv for black box {name}")
    if unit in blackboxes:
        raise StampError(f"unit {unit} is also a black box")

    scanned = {name: scan(path) for name, path in sources.items()}
    definers = {}
    for name, (_, _, _, defined) in scanned.items():
        for macro in defined:
            definers.setdefault(macro, set()).add(name)

    needed = set()
    pending = [unit]
    while pending:
        name = pending.pop()
        if name in needed:
            continue
        declared, tokens, macros, _ = scanned[name]
        # the file name stands for its contents only when it holds that one design unit
        if declared != [name]:
            found = ", ".join(declared) or "nothing"
            raise StampError(f"{sources[name]} declares {found}, expected {name} alone")
        needed.add(name)

        # a module under a generate condition or `ifdef counts either way
        for other in tokens & sources.keys():
            if other not in needed and other not in blackboxes:
                pending.append(other)
        for macro in macros:
            pending.extend(definers.get(macro, set()) - set(blackboxes))
    return sorted(sources[name] for name in needed)


def file_hash(path):
    with open(path, "rb") as source:
        return hashlib.sha256(source.read()).hexdigest()


def header(unit, params, defines, blackboxes):
    return [f"unit {unit}", f"params {params}".rstrip(), f"defines {defines}".rstrip(),
            f"blackboxes {blackboxes}".rstrip()]


def seal(lines):
    body = "".join(line + "\n" for line in lines)
    return lines + [f"hash {hashlib.sha256(body.encode()).hexdigest()}"]


def unit_stamp(unit, params, defines, blackboxes):
    lines = header(unit, params, defines, blackboxes)
    for path in needed_files(unit, words(blackboxes)):
        lines.append(f"file {file_hash(path)} {path}")
    return seal(lines)


def read_stamp(path):
    try:
        with open(path) as stamp:
            lines = stamp.read().splitlines()
    except FileNotFoundError:
        raise StampError(f"no stamp {path}")
    except (OSError, UnicodeDecodeError) as error:
        raise StampError(f"cannot read stamp {path}: {error}")
    if not lines or lines[-1] != seal(lines[:-1])[-1]:
        raise StampError(f"stamp {path} is damaged, its hash does not match its lines")
    return parse(lines[:-1], path)


def parse(lines, path):
    # a stamp: four header lines, then file lines or part blocks (each part's lines indented)
    if len(lines) < 4:
        raise StampError(f"stamp {path} is too short")
    record = {"files": {}, "parts": []}
    for line, key in zip(lines[:4], ("unit", "params", "defines", "blackboxes")):
        word, _, value = line.partition(" ")
        if word != key:
            raise StampError(f"stamp {path}: expected {key}, got '{line}'")
        record[key] = value
    index = 4
    while index < len(lines):
        line = lines[index]
        fields = line.split()
        if len(fields) == 3 and fields[0] == "file":
            record["files"][fields[2]] = fields[1]
            index += 1
        elif len(fields) == 2 and fields[0] == "part":
            end = index + 1
            while end < len(lines) and lines[end].startswith("  "):
                end += 1
            block = [part_line[2:] for part_line in lines[index + 1:end]]
            if not block or block[-1] != seal(block[:-1])[-1]:
                raise StampError(f"stamp {path}: part {fields[1]} is damaged")
            record["parts"].append((fields[1], parse(block[:-1], path)))
            index = end
        else:
            raise StampError(f"stamp {path}: cannot read '{line}'")
    return record


def differences(record):
    # what differs between a unit's stamp and the tree, as short phrases
    if record["parts"]:
        found = []
        for name, part in record["parts"]:
            changed = differences(part)
            if changed:
                found.append(f"part {name} ({', '.join(changed)})")
        return found
    blackboxes = words(record["blackboxes"])
    now = {path: file_hash(path) for path in needed_files(record["unit"], blackboxes)}
    found = []
    for path in sorted(now.keys() | record["files"].keys()):
        if path not in record["files"]:
            found.append(f"{path} added")
        elif path not in now:
            found.append(f"{path} no longer needed or gone")
        elif now[path] != record["files"][path]:
            found.append(f"{path} changed")
    return found


def check(args):
    record = read_stamp(args.stamp)
    given = {"unit": args.unit, "params": normal_params(args.params),
             "defines": normal_defines(args.defines)}
    if args.blackboxes is not None:
        given["blackboxes"] = normal_blackboxes(args.blackboxes)
    found = []
    for key, value in given.items():
        if record[key] != value:
            found.append(f"{key} '{record[key]}' in the stamp, '{value}' given")
    if not found:
        found = differences(record)
    if found:
        raise StampError(f"{args.unit} differs from its stamp {args.stamp}: {'; '.join(found)}")


def write(lines, path):
    temporary = path + ".tmp"
    with open(temporary, "w") as out:
        out.write("".join(line + "\n" for line in lines))
    os.replace(temporary, path)


class Parser(argparse.ArgumentParser):
    def error(self, message):
        self.print_usage(sys.stderr)
        print(f"rtl_stamp: {message}", file=sys.stderr)
        sys.exit(1)


def joined(argv):
    # a value that starts with a dash ("-DSMIE_ASAP7_MACROS") would read as an option
    result = []
    index = 0
    while index < len(argv):
        if argv[index] in ("--params", "--defines", "--blackboxes") and index + 1 < len(argv):
            result.append(f"{argv[index]}={argv[index + 1]}")
            index += 2
        else:
            result.append(argv[index])
            index += 1
    return result


def main():
    parser = Parser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True, parser_class=Parser)
    for name in ("write", "stitch", "check"):
        command = commands.add_parser(name)
        command.add_argument("--unit", required=True, help="top module of the netlist")
        command.add_argument("--params", default="", help="'name value ...' as the flow gets them")
        command.add_argument("--defines", default="", help="'-D NAME ...' as the flow gets them")
        command.add_argument("--blackboxes", default=None if name == "check" else "",
                             help="modules left as black boxes (check: the stamp's own if left out)")
        if name == "stitch":
            command.add_argument("--part", action="append", required=True, metavar="STAMP",
                                 help="stamp of a part, named by its folder")
        if name == "check":
            command.add_argument("--stamp", required=True)
        else:
            command.add_argument("--out", required=True)
    args = parser.parse_args(joined(sys.argv[1:]))

    try:
        params = normal_params(args.params)
        defines = normal_defines(args.defines)
        if args.command == "write":
            write(unit_stamp(args.unit, params, defines, normal_blackboxes(args.blackboxes)), args.out)
        elif args.command == "stitch":
            lines = header(args.unit, params, defines, normal_blackboxes(args.blackboxes))
            for path in args.part:
                read_stamp(path)
                with open(path) as stamp:
                    part = stamp.read().splitlines()
                lines.append(f"part {os.path.basename(os.path.dirname(os.path.abspath(path)))}")
                lines.extend("  " + line for line in part)
            write(seal(lines), args.out)
        else:
            check(args)
    except (StampError, OSError) as error:
        print(f"rtl_stamp: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
