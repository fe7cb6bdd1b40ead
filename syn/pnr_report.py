#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
FIELDS = (
    [f"{kind}_{corner}" for corner in CORNERS for kind in ("setup", "tns", "hold")]
    + ["cells", "macros", "area", "drc", "routed", "unrouted"]
)
STAGES = ("1_synth", "2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_2_route", "6_report")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")


def read_check(path):
    lines = path.read_text().splitlines()
    if not lines:
        raise ValueError(f"{path} is empty")
    words = lines[0].split()
    if len(words) < 2 or words[1] != "final" or len(words) % 2:
        raise ValueError(f"{path}: cannot parse '{lines[0]}'")
    values = {}
    for key, text in zip(words[2::2], words[3::2]):
        try:
            values[key] = float(text)
        except ValueError:
            raise ValueError(f"{path}: cannot parse {key} '{text}'") from None
    missing = [field for field in FIELDS if field not in values]
    if missing:
        raise ValueError(f"{path}: no {', '.join(missing)}")
    failures = []
    for line in lines[1:]:
        if not line.startswith("failed: "):
            raise ValueError(f"{path}: cannot parse '{line}'")
        failures.append(line[len("failed: "):])
    return words[0], values, failures


def read_drc(path):
    text = path.read_text()
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def run_time(log_dir):
    seconds = 0.0
    for log in sorted(log_dir.glob("[1-6]_*.log")):
        if log.name.endswith(".tmp.log"):
            raise ValueError(f"{log} is unfinished")
        found = False
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, secs = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                found = True
        if not found:
            raise ValueError(f"{log} has no elapsed time")
    for stage in STAGES:
        if not (log_dir / f"{stage}.log").exists():
            raise ValueError(f"no {stage}.log in {log_dir}")
    return seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=pathlib.Path, help="flow WORK_HOME")
    parser.add_argument("variants", nargs="+")
    args = parser.parse_args()

    base = args.work
    reports = base / "reports" / "asap7" / "smie"
    logs = base / "logs" / "asap7" / "smie"
    print(
        "| Run | Module | Cells | Macros | Area (µm²) | Routed nets | Unrouted | DRC "
        "| WNS / TNS WC (ps) | WNS / TNS BC (ps) | Hold WC / BC (ps) | Run time (min) | Make target |"
    )
    print("|" + "---|" * 13)
    status = 0
    for variant in args.variants:
        target = f"make pnr SYN_PNR_RUNS={variant}"
        try:
            check = reports / variant / "smie_check_final.txt"
            drc = reports / variant / "5_route_drc.rpt"
            for path in (check, drc):
                if not path.exists():
                    raise ValueError(f"no {path.name} for {variant}")
            module, values, failures = read_check(check)
            if read_drc(drc) != values["drc"]:
                raise ValueError(f"{variant}: the drc count differs from {drc.name}")
            minutes = run_time(logs / variant) / 60
        except (OSError, ValueError) as error:
            print(f"pnr_report: {error}", file=sys.stderr)
            status = 1
            continue
        print(
            f"| {variant} | {module} | {values['cells']:,.0f} | {values['macros']:.0f} "
            f"| {values['area']:,.0f} | {values['routed']:,.0f} | {values['unrouted']:.0f} "
            f"| {values['drc']:.0f} "
            f"| {values['setup_WC']:+.1f} / {values['tns_WC']:.1f} "
            f"| {values['setup_BC']:+.1f} / {values['tns_BC']:.1f} "
            f"| {values['hold_WC']:+.1f} / {values['hold_BC']:+.1f} | {minutes:.0f} | `{target}` |"
        )
        if failures:
            print(f"pnr_report: {variant} failed: {'; '.join(failures)}", file=sys.stderr)
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
