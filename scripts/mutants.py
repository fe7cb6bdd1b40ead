#!/usr/bin/env python3
"""Planted-fault runner for the RTL.

draw: picks RTL lines with shuf, half of them control lines, and a fault for
each from a fixed operator list, and appends the rows to
dv/mutants/mutants.tsv. --since limits the draw to lines changed since a
revision. Rows already in the table are kept, so later draws only add rows.

run: builds the models of an unchanged copy of the tree, where every named test
must pass, then applies every row whose unit is enabled to a copy of its own,
builds the model of the row's suite there and runs the row's one test on it
with the row's seed, ending at the first failing check. The row is killed when
that test fails (a testbench cycle watchdog counts as a failure). A build
error, a missing test or a wall-clock time-out never counts as a kill.

discover: runs each row once against every test of its suite, one test at a
time in the order of the full run, stops at the first that kills it and
writes that test and its seed into the table.
"""
import argparse
import collections
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading

TABLE = "dv/mutants/mutants.tsv"
HEADER = ["id", "file", "line", "class", "old", "new", "suite", "test", "seed", "ci", "note"]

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

# The top-level model of a planted fault has no coverage counters and compiles at -O0, because its
# build is long and its one test short. The unit models keep the options of make test, so that
# the unchanged copy can take their objects from the test models.
SUITE_VARIABLES = {"test-maint": {"COV_FLAGS": "", "MODEL_CXX_FAST": "OPT_FAST=-O0"}}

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


def changed_lines(path, since):
    """Line numbers of path that differ from revision since, or None for every line."""
    if not since:
        return None
    out = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True, text=True,
                         check=True).stdout
    lines = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out, re.M):
        count = 1 if count == "" else int(count)
        lines.update(range(int(start), int(start) + count))
    return lines


def candidates(units, since=""):
    rows = []
    for name in sorted(os.listdir("rtl")):
        path = os.path.join("rtl", name)
        if not name.endswith(".sv") or unit_of(path) is None:
            continue
        if units and not any(name.startswith(unit) for unit in units):
            continue
        changed = changed_lines(path, since)
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                if changed is not None and number not in changed:
                    continue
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
    header = lines[0].split("\t")
    rows = [dict(zip(header, line.split("\t"))) for line in lines[1:]]
    for row in rows:
        # the suite column was called test before each row named its own test
        if "suite" not in header:
            row["suite"] = row.pop("test")
        for key in HEADER:
            row.setdefault(key, "")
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
    pool = [c for c in candidates(units, args.since) if (c[0], str(c[1])) not in taken]
    keys = {kind: ["%s:%d" % (path, number) for path, number, k in pool if k == kind]
            for kind in ("control", "data")}

    # The extra row of an odd count is a control row, and a class with too few lines leaves the
    # rest of its share to the other.
    counts = {"control": args.count - args.count // 2, "data": args.count // 2}
    for kind, other in (("control", "data"), ("data", "control")):
        short = max(0, counts[kind] - len(keys[kind]))
        counts[kind] -= short
        counts[other] += short
    picked = []
    for kind in ("control", "data"):
        if counts[kind] and keys[kind]:
            picked += [(key, kind) for key in shuf(keys[kind], counts[kind], args.seed + kind)]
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
                     "old": code.strip(), "new": new.strip(), "suite": unit_of(path), "test": "", "seed": "",
                     "ci": "no", "note": ""})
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


# a failing check, an assertion, a fatal stop or a cycle watchdog of the testbench
KILL_LINE = re.compile(r"^(FAIL|ERROR)\b|Assertion failed|Verilog \$stop|stopped at the|\$fatal|watchdog|no progress", re.M)
NO_TEST = re.compile(r"no such test")


def stop_group(pid):
    try:
        os.killpg(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def make(target, work, variables, timeout, jobs=1):
    """Runs one make target of the copy; returns exit code (None on time-out), log and cpu seconds."""
    suite = target.rsplit("-", 1)[0]
    variables = dict(SUITE_VARIABLES.get(suite, {}), **variables)
    command = ["make", "-s", "-j%d" % jobs, target, "BUILD=" + os.path.join(work, "build")]
    command += ["%s=%s" % item for item in variables.items()]
    process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    timer = threading.Timer(timeout, stop_group, (process.pid,))
    timer.start()
    log = process.stdout.read()
    process.stdout.close()

    # wait4 gives the processor time of the make and everything it ran
    _, status, usage = os.wait4(process.pid, 0)
    timed_out = not timer.is_alive()
    timer.cancel()
    code = None if timed_out else os.waitstatus_to_exitcode(status)
    return code, log, usage.ru_utime + usage.ru_stime


def one_test(row, work, test, seed, timeout):
    """Verdict of one test on the built copy: killed, survived, no test, timed out or no verdict."""
    code, log, seconds = make(row["suite"] + "-one", work, {"ONE_TEST": test, "ONE_SEED": seed}, timeout)
    if code is None:
        verdict = "timed out"
    elif NO_TEST.search(log):
        verdict = "no test"
    elif code == 0:
        verdict = "survived"
    elif KILL_LINE.search(log):
        verdict = "killed"
    else:
        verdict = "no verdict"
    return verdict, log, seconds


def copy_tree(build, name):
    work = os.path.abspath(os.path.join(build, name))
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", "build_*", "build-*", ".git"))
    return work


def prepare(row, build, make_jobs, timeout):
    """Copies the tree, applies the fault and builds the suite's model; returns work, verdict, log, cpu."""
    work = copy_tree(build, row["id"])
    if not apply(row, work):
        return work, "gone", "", 0.0
    test = row["test"] if row["test"] not in ("", "all") else ""
    code, log, seconds = make(row["suite"] + "-build", work, {"ONE_TEST": test}, timeout, make_jobs)
    if code is None:
        return work, "timed out", log, seconds
    if code != 0:
        return work, "no build", log, seconds
    return work, "", log, seconds


def run_one(row, build, make_jobs, timeout):
    if not row["test"]:
        return row, "no test", "the row names no test", 0.0
    work, verdict, log, seconds = prepare(row, build, make_jobs, timeout)
    if not verdict:
        # a row named "all" runs the suite's full run on every seed given
        for seed in row["seed"].split() or [""]:
            verdict, log, run_seconds = one_test(row, work, row["test"], seed, timeout)
            seconds += run_seconds
            if verdict != "survived":
                break
    shutil.rmtree(work, ignore_errors=True)
    return row, verdict, log, seconds


def clean_runs(pairs, args):
    """Runs each (suite, test, seed) on the models of an unchanged copy of the tree.

    A test that fails there cannot show that a fault is caught. The copy is built before any row, so
    that the rows find its objects in ccache. Returns the verdicts and the cpu seconds."""
    seconds = 0.0
    work = copy_tree(args.build, "clean")
    for suite in sorted({suite for suite, _, _ in pairs}):
        tests = " ".join(sorted({test for each, test, _ in pairs if each == suite}))
        code, log, build_seconds = make(suite + "-build", work, {"ONE_TEST": tests}, args.timeout, args.jobs)
        seconds += build_seconds
        if code != 0:
            print(log[-2000:])
            sys.exit("mutants: the unchanged tree does not build %s" % suite)
    verdicts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pair: pool.submit(one_test, {"suite": pair[0]}, work, pair[1], pair[2], args.timeout)
                   for pair in sorted(pairs)}
        for pair, future in futures.items():
            verdicts[pair], _, run_seconds = future.result()
            seconds += run_seconds
    shutil.rmtree(work, ignore_errors=True)
    return verdicts, seconds


def suite_tests(suite):
    out = subprocess.run(["make", "-s", suite + "-list"], capture_output=True, text=True, check=True).stdout
    return [tuple(line.split()) for line in out.splitlines() if line.strip()]


def discover_one(row, build, make_jobs, timeout, usable):
    work, verdict, log, build_seconds = prepare(row, build, make_jobs, timeout)
    found = ("", "")
    tried = 0
    run_seconds = kill_seconds = 0.0
    if not verdict:
        verdict = "survived"
        for test, seed in usable[row["suite"]]:
            tried += 1
            result, log, seconds = one_test(row, work, test, seed, timeout)
            run_seconds += seconds
            if result == "killed":
                verdict, found, kill_seconds = result, (test, seed), seconds
                break
            if result != "survived":
                verdict = "%s (%s)" % (result, test)
                break
    shutil.rmtree(work, ignore_errors=True)
    return row, verdict, found, tried, log, (build_seconds, run_seconds, kill_seconds)


def selected_rows(args):
    rows = [row for row in read_table() if args.all or row["ci"] == "yes"]
    if args.rows:
        wanted = [name for name in args.rows.split(",") if name]
        missing = sorted(set(wanted) - {row["id"] for row in rows})
        if missing:
            sys.exit("mutants: no enabled row %s" % ",".join(missing))
        rows = [row for row in rows if row["id"] in wanted]
    return rows


def start_order(rows):
    # a row that runs a whole suite starts before the rows of one test
    rank = {test: index for index, test in enumerate(TEST_ORDER)}
    return sorted(rows, key=lambda row: (row["test"] != "all", rank.get(row["suite"], -1)))


def discover(args):
    table = read_table()
    rows = [row for row in selected_rows(args) if not row["note"].startswith("equivalent")
            and (args.redo or not row["test"])]
    os.makedirs(args.build, exist_ok=True)

    # only tests that pass alone on the unchanged tree can name a row
    tests = {suite: suite_tests(suite) for suite in {row["suite"] for row in rows}}
    verdicts, _ = clean_runs({(suite, test, seed) for suite in tests for test, seed in tests[suite]}, args)
    usable = {}
    for suite in tests:
        usable[suite] = [(test, seed) for test, seed in tests[suite] if verdicts[(suite, test, seed)] == "survived"]
        for test, seed in tests[suite]:
            if verdicts[(suite, test, seed)] != "survived":
                print("%s %s %s fails alone on the unchanged tree (%s), not used" % (
                    suite, test, seed, verdicts[(suite, test, seed)]), flush=True)
    lock = threading.Lock()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(discover_one, row, args.build, args.make_jobs or 1, args.timeout, usable)
                   for row in start_order(rows)]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, (test, seed), tried, log, (build_seconds, run_seconds, kill_seconds) = future.result()
            with lock:
                for entry in table:
                    if entry["id"] == row["id"] and verdict == "killed":
                        entry["test"], entry["seed"] = test, seed
                write_table(table)
            print("%s %-10s %-13s %-24s %-4s after %2d tests, build %4.0f s, tests %5.0f s, killing test %4.0f s"
                  % (row["id"], verdict, row["suite"], test, seed, tried, build_seconds, run_seconds,
                     kill_seconds), flush=True)
            if verdict != "killed" and args.verbose:
                print(log[-2000:])
    return 0


def run(args):
    rows = selected_rows(args)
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
    counts = collections.Counter()
    known = fixed = 0

    # A named test must pass on the unchanged copy, or its failure would not show that the fault is
    # caught. Rows of a test that fails there count as failed.
    pairs = {(row["suite"], row["test"], seed) for row in rows if row["test"] not in ("", "all")
             for seed in row["seed"].split()}
    clean, total_seconds = clean_runs(pairs, args)
    print("mutants: %d named tests on the unchanged copy, %.0f processor seconds with its builds" % (
        len(pairs), total_seconds))
    broken = {pair for pair, verdict in clean.items() if verdict != "survived"}

    # Rows start longest first. Each row's build takes one compile job while more rows wait than
    # there are workers, and a share of the workers towards the end.
    order = start_order(rows)
    started = [0]
    lock = threading.Lock()

    def start(row):
        with lock:
            waiting = len(order) - started[0]
            started[0] += 1
        make_jobs = args.make_jobs or max(1, args.jobs // max(1, waiting))
        return run_one(row, args.build, make_jobs, args.timeout)

    def bad(row):
        return any((row["suite"], row["test"], seed) in broken for seed in row["seed"].split())

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(start, row) for row in order if not bad(row)]
        results = {future.result()[0]["id"]: future.result() for future in futures}
    for row in order:
        if bad(row):
            results[row["id"]] = (row, "bad test", "%s fails on the unchanged copy" % row["test"], 0.0)
    for row, verdict, log, seconds in (results[row["id"]] for row in rows):
        total_seconds += seconds
        listed = row["note"].startswith("known") or row["note"].startswith("waived")
        print("%s %-10s %-13s %-24s %-4s %5.0f s  %s:%s  %s -> %s" % (
            row["id"], verdict, row["suite"], row["test"], row["seed"], seconds, row["file"], row["line"],
            row["old"], row["new"]))
        if listed and verdict == "survived":
            print("known issue: %s survives, %s" % (row["id"], row["note"]))
            known += 1
            continue
        if listed and verdict == "killed":
            print("fixed, remove the note of %s: it is killed now" % row["id"])
            fixed += 1
            continue
        counts[verdict] += 1
        if verdict != "killed" and args.verbose:
            print(log[-2000:])
    print("mutants: %d killed, %d proved equivalent, %d known survivors, %d survived, %d did not build, "
          "%d lines gone, %d without a test, %d with a test that fails unchanged, %d timed out, "
          "%d without a verdict" % (
              counts["killed"], len(proved), known, counts["survived"], counts["no build"], counts["gone"],
              counts["no test"], counts["bad test"], counts["timed out"], counts["no verdict"]))
    failed = sum(counts.values()) - counts["killed"] + fixed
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
    draw_parser.add_argument("--since", default="", help="draw only lines changed since this revision")
    for name in ("run", "discover"):
        run_parser = sub.add_parser(name)
        run_parser.add_argument("--build", default="build/mutants")
        run_parser.add_argument("--all", action="store_true")
        run_parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                                help="rows run at once")
        run_parser.add_argument("--make-jobs", type=int, default=0,
                                help="compile jobs of each row, by default shared out by the rows waiting")
        run_parser.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds per build or test")
        run_parser.add_argument("--verbose", action="store_true")
        run_parser.add_argument("--rows", default="", help="comma-separated row ids")
        if name == "discover":
            run_parser.add_argument("--redo", action="store_true", help="also rows that name a test")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "discover": discover}[args.cmd](args)


if __name__ == "__main__":
    sys.exit(main())
