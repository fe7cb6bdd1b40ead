#!/usr/bin/env python3
import argparse
import json
import os
import sys

FLOP_BITS_MAX = 4096


def read_allowed(path):
    allowed = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or not fields[1].isdigit():
                sys.exit("%s:%d: expected module.array, bits and a reason" % (path, number))
            allowed[fields[0]] = (int(fields[1]), fields[2])
    return allowed


def memories(path):
    with open(path) as handle:
        design = json.load(handle)
    for module in design["modules"].values():
        for cell in module["cells"].values():
            if not cell["type"].startswith("$mem"):
                continue
            parameters = cell["parameters"]
            rows = int(parameters["SIZE"], 2)
            width = int(parameters["WIDTH"], 2)
            memid = str(parameters.get("MEMID", "?")).lstrip("\\")
            # one module per file, so the source file names the module that owns the array
            source = cell["attributes"].get("src", "?").split(":")[0]
            owner = os.path.splitext(os.path.basename(source))[0]
            yield "%s.%s" % (owner, memid.split(".")[-1]), memid, rows, width


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("memory_json")
    parser.add_argument("allowed")
    parser.add_argument("report")
    args = parser.parse_args()

    allowed = read_allowed(args.allowed)
    lines = []
    failures = 0
    for key, memid, rows, width in sorted(memories(args.memory_json), key=lambda m: -m[2] * m[3]):
        bits = rows * width
        if bits <= FLOP_BITS_MAX:
            continue
        if key not in allowed:
            verdict = "fail, not on the allowed list"
            failures += 1
        elif allowed[key][0] != bits:
            verdict = "fail, allowed for %d bits" % allowed[key][0]
            failures += 1
        else:
            verdict = "allowed, " + allowed[key][1]
        lines.append("%s %d x %d = %d bits: %s" % (memid, rows, width, bits, verdict))

    lines.append("%d inferred memories over %d bits, %d not allowed" % (len(lines), FLOP_BITS_MAX, failures))
    with open(args.report, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    for text in lines:
        print("smie-memory: " + text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
