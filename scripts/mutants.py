#!/usr/bin/env python3
"""Planted-fault runner for the RTL.

draw: picks RTL lines with shuf and a fault for each from a fixed operator
list, and appends the rows to dv/mutants/mutants.tsv. Rows already in the
table are kept, so later draws only add rows.

run: applies every row whose unit is enabled to a copy of the tree and runs
the row's test there. The row is killed when that test fails (a testbench
cycle watchdog counts as a failure); a build error is reported separately
and never counts as a kill.
"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import tempfile

TABLE = "dv/mutants/mutants.tsv"
HEADER = ["id", "file", "line", "class", "old", "new", "test", "ci", "note"]

# fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![&|])\|(?![|])", "&"),
    (r"\^", "&"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

# unit to the test target that runs its own tests
UNIT_TESTS = {
    "smie_sbox": "test-crypto",
    "smie_aes": "test-crypto",
    "smie_tweak": "test-crypto",
    "smie_mac": "test-crypto",
    "smie_keystore": "test-keystore",
    "smie_regs": "test-keystore",
    "smie_ingress": "test-ingress",
    "smie_dnport": "test-ingress",
    "smie_optable": "test-optarb",
    "smie_arb": "test-optarb",
    "smie_wpath": "test-wrv",
    "smie_rverify": "test-wrv",
    "smie_faultq": "test-wrv",
    "smie_search": "test-search",
    "smie_init": "test-maint",
    "smie_scrub": "test-maint",
    "smie_maint": "test-maint",
}

# rows start in this order of their test targets, the longest first, so that the short rows fill
# the workers at the end
TEST_ORDER = ["test-maint", "test-optarb", "test-search", "test-keystore", "test-crypto", "test-ingress",
              "test-wrv"]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|accept|_en\b|_en_|_we\b|state|count|cnt|credit|ptr|push|pop|fire|hold|wait|head|"
    r"tail|free|live|busy|pick|grant|hit|refill|eligible|charged|deficit|cap_|rst_n|order|last")
SKIP = re.compile(r"^\s*(//|/\*|\*|import|module|endmodule|localparam|parameter|input|output|typedef|`)")


def unit_of(path):
    base = os.path.basename(path)
    for prefix, test in UNIT_TESTS.items():
        if base.startswith(prefix):
            return test
    return None


def candidates(units):
    rows = []
    for name in sorted(os.listdir("rtl")):
        path = os.path.join("rtl", name)
        if not name.endswith(".sv") or unit_of(path) is None:
            continue
        if units and not any(name.startswith(unit) for unit in units):
            continue
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                if SKIP.match(text) or "assert" in text:
                    continue
                code = text.split("//")[0]
                if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    rows.append((path, number, kind))
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(["openssl", "enc", "-aes-128-ctr", "-pass", "pass:" + seed, "-nosalt", "-pbkdf2"],
                            input=b"\0" * 65536, capture_output=True, check=True).stdout
    with tempfile.NamedTemporaryFile() as randfile:
        randfile.write(source)
        randfile.flush()
        out = subprocess.run(["shuf", "-n", str(count), "--random-source=" + randfile.name],
                             input="\n".join(lines) + "\n", capture_output=True, text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith("#")]
    rows = [dict(zip(HEADER, line.split("\t"))) for line in lines[1:]]
    for row in rows:
        row.setdefault("note", "")
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# deliberate test bugs: each row is a one-line fault applied to a copy of the tree, never to the product\n")
        handle.write("\t".join(HEADER) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[key]) for key in HEADER) + "\n")


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    units = [unit for unit in args.units.split(",") if unit]
    pool = [c for c in candidates(units) if (c[0], str(c[1])) not in taken]
    picked = []
    for kind in ("control", "data"):
        keys = ["%s:%d" % (path, number) for path, number, k in pool if k == kind]
        picked += [(key, kind) for key in shuf(keys, args.count // 2, args.seed + kind)]
    next_id = max([int(row["id"][1:]) for row in rows] or [0]) + 1
    for key, kind in picked:
        path, number = key.rsplit(":", 1)
        with open(path) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        code = text.split("//")[0]
        for pattern, replacement in OPERATORS:
            match = re.search(pattern, code)
            if match:
                new = code[:match.start()] + replacement + code[match.end():]
                break
        rows.append({"id": "M%02d" % next_id, "file": path, "line": number, "class": kind,
                     "old": code.strip(), "new": new.strip(), "test": unit_of(path), "ci": "no", "note": ""})
        next_id += 1
    write_table(rows)
    print("table has %d rows" % len(rows))


def apply(row, root):
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    # the drawn text is looked up again, so that edits elsewhere in the file do not move the fault
    matches = [index for index, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda candidate: abs(candidate + 1 - int(row["line"])))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def run_one(row, build, make_jobs):
    work = os.path.abspath(os.path.join(build, row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", "build_*", ".git"))
    if not apply(row, work):
        return row, "gone", "", 0.0
    command = ["make", "-s", row["test"], "BUILD=" + os.path.join(work, "build"), "JOBS=%d" % make_jobs]
    process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    log = process.stdout.read()
    process.stdout.close()

    # wait4 gives the processor time of this row's make and everything it ran
    _, status, usage = os.wait4(process.pid, 0)
    returncode = os.waitstatus_to_exitcode(status)
    seconds = usage.ru_utime + usage.ru_stime
    shutil.rmtree(work, ignore_errors=True)
    ran = re.search(r"[0-9]+ passed, [0-9]+ failed|Assertion failed|\$fatal|^FAIL|ERROR|watchdog", log, re.M)
    if returncode == 0:
        return row, "survived", log, seconds
    if not ran:
        return row, "no build", log, seconds
    return row, "killed", log, seconds


def run(args):
    rows = [row for row in read_table() if args.all or row["ci"] == "yes"]
    if args.rows:
        rows = [row for row in rows if row["id"] in args.rows.split(",")]
    if not rows:
        print("no mutant rows enabled")
        print("0 passed, 1 failed")
        return 1
    # rows proved equivalent are not run; the note names the proof
    proved = [row for row in rows if row["note"].startswith("equivalent")]
    rows = [row for row in rows if not row["note"].startswith("equivalent")]
    for row in proved:
        print("%s %s" % (row["id"], row["note"]))
    os.makedirs(args.build, exist_ok=True)
    counts = {"killed": 0, "survived": 0, "no build": 0, "gone": 0}
    known = fixed = 0
    total_seconds = 0.0
    rank = {test: index for index, test in enumerate(TEST_ORDER)}
    start_order = sorted(rows, key=lambda row: rank.get(row["test"], -1))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, args.build, args.make_jobs) for row in start_order]
        results = {future.result()[0]["id"]: future.result() for future in futures}
    for row, verdict, log, seconds in (results[row["id"]] for row in rows):
        total_seconds += seconds
        listed = row["note"].startswith("known") or row["note"].startswith("waived")
        print("%s %-8s %-13s %5.0f s  %s:%s  %s -> %s" % (row["id"], verdict, row["test"], seconds,
                                                       row["file"], row["line"], row["old"], row["new"]))
        if listed and verdict == "survived":
            print("known issue: %s survives, %s" % (row["id"], row["note"]))
            known += 1
            continue
        if listed and verdict == "killed":
            print("fixed, remove the note of %s: it is killed now" % row["id"])
            fixed += 1
            continue
        counts[verdict] += 1
        if verdict in ("survived", "no build") and args.verbose:
            print(log[-2000:])
    print("mutants: %d killed, %d proved equivalent, %d known survivors, %d survived, %d did not build, "
          "%d lines gone" % (counts["killed"], len(proved), known, counts["survived"], counts["no build"],
                             counts["gone"]))
    failed = counts["survived"] + counts["no build"] + counts["gone"] + fixed
    print("mutants: %.0f processor seconds" % total_seconds)
    print("%d passed, %d failed" % (counts["killed"], failed))
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="stade-mie")
    draw_parser.add_argument("--units", default="", help="comma-separated file prefixes to draw from")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--all", action="store_true")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="rows run at once")
    run_parser.add_argument("--make-jobs", type=int, default=2, help="compile jobs of each row")
    run_parser.add_argument("--verbose", action="store_true")
    run_parser.add_argument("--rows", default="", help="comma-separated row ids")
    args = parser.parse_args()
    return draw(args) if args.cmd == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
