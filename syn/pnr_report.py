#!/usr/bin/env python3
"""Per-unit layout results from the OpenROAD flow's reports."""

import argparse
import pathlib
import re
import sys

SIGNOFF_LINES = {
    "cells": re.compile(r"^cells (\d+)$"),
    "macros": re.compile(r"^macros (\d+)$"),
    "clock": re.compile(r"^clock (\S+) period (\d+\.\d+)$"),
    "corner": re.compile(r"^corner (\w+) setup (-?\d+\.\d+) hold (-?\d+\.\d+)$"),
    "unrouted": re.compile(r"^unrouted (\d+)$"),
    "ports": re.compile(r"^ports (\d+) without_delay (\d+)$"),
    "without_delay": re.compile(r"^without_delay (\S+) (\S+)$"),
    "end": re.compile(r"^end$"),
}
CORNERS = ("WC", "BC")


def read_signoff(path):
    figures = {"corners": {}, "clocks": {}, "without_delay": []}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if "end" in figures:
            raise ValueError(f"{path}:{number}: line after the end: {line!r}")
        for key, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line)
            if not match:
                continue
            if key == "corner":
                figures["corners"][match[1]] = (float(match[2]), float(match[3]))
            elif key == "clock":
                figures["clocks"][match[1]] = float(match[2])
            elif key == "ports":
                figures["ports"] = int(match[1])
                figures["missing_delay"] = int(match[2])
            elif key == "without_delay":
                figures["without_delay"].append(f"{match[1]} ({match[2]})")
            elif key == "end":
                figures["end"] = True
            else:
                figures[key] = int(match[1])
            break
        else:
            raise ValueError(f"{path}:{number}: unparsed line: {line!r}")
    for key in ("cells", "macros", "unrouted", "ports", "end"):
        if key not in figures:
            raise ValueError(f"{path}: no {key} line")
    for corner in CORNERS:
        if corner not in figures["corners"]:
            raise ValueError(f"{path}: no line for corner {corner}")
    if not figures["clocks"]:
        raise ValueError(f"{path}: no clock line")
    return figures


def count_drc(path):
    # The router writes one "violation type" line per violation and an empty
    # file when there is none
    count = 0
    for line in path.read_text().splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line.startswith((" ", "\t", "srcs:", "bbox")):
            raise ValueError(f"{path}: unparsed line: {line!r}")
    return count


def read_worst_paths(path):
    # The flow's final report holds the worst setup (max) and hold (min) path
    # over both corners
    paths = {}
    kind = None
    for line in path.read_text().splitlines():
        heading = re.match(r"^finish report_checks -path_delay (max|min)$", line)
        if heading:
            kind = heading[1]
            paths[kind] = {}
            continue
        if line.startswith("finish "):
            kind = None
            continue
        if kind is None:
            continue
        field = re.match(r"^(Startpoint|Endpoint|Corner): (\S+)", line)
        if field:
            paths[kind].setdefault(field[1].lower(), field[2])
            continue
        slack = re.match(r"^\s+(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$", line)
        if slack:
            paths[kind]["slack"] = float(slack[1])
    for kind in ("max", "min"):
        if set(paths.get(kind, {})) != {"startpoint", "endpoint", "corner", "slack"}:
            raise ValueError(f"{path}: no complete worst {kind} path")
    return paths


def unit_state(work, unit, signoff_script):
    # Why a unit has no figures to read, or None when it has them
    done = work / f"{unit}.done"
    signoff = work / unit / "signoff.rpt"
    if not done.exists():
        if (work / f"{unit}.failed").exists():
            return "flow stopped"
        if (work / unit / "flow.log").exists():
            return "running or stopped"
        return "not run"
    if not signoff.exists():
        return "no sign-off report"
    if signoff.stat().st_mtime < done.stat().st_mtime:
        return "sign-off older than the layout"
    if signoff_script and signoff.stat().st_mtime < signoff_script.stat().st_mtime:
        return "sign-off older than its script"
    return None


def gate_result(log):
    if not log.exists():
        return "FAIL (no log)"
    lines = log.read_text(errors="replace").splitlines()
    if "PASS gate_unicast" not in lines:
        return "FAIL (no PASS line)"
    return "pass"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=pathlib.Path)
    parser.add_argument("--period", required=True, type=float, help="clock period in ps")
    parser.add_argument("--signoff-script", type=pathlib.Path)
    parser.add_argument("--gate-log", type=pathlib.Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ("unit", "cells", "macros", "WC setup", "WC hold", "BC setup", "BC hold", "DRC",
              "unrouted", "no delay", "result")
    row = "{:<20} {:>8} {:>6} {:>9} {:>8} {:>9} {:>8} {:>5} {:>8} {:>8}  {}"
    print(row.format(*header))
    failures = []
    worst = []
    for unit in args.units:
        reports = args.work / unit / "reports" / "asap7" / unit / "base"
        state = unit_state(args.work, unit, args.signoff_script)
        if state:
            print(row.format(unit, *["-"] * 9, f"FAIL ({state})"))
            failures.append(f"{unit}: {state}")
            continue
        try:
            figures = read_signoff(args.work / unit / "signoff.rpt")
            drc = count_drc(reports / "5_route_drc.rpt")
            paths = read_worst_paths(reports / "6_finish.rpt")
        except (OSError, ValueError) as error:
            print(row.format(unit, *["-"] * 9, "FAIL (report)"))
            failures.append(f"{unit}: {error}")
            continue
        slacks = [slack for corner in CORNERS for slack in figures["corners"][corner]]
        problems = []
        if set(figures["clocks"]) != {"clk"} or figures["clocks"]["clk"] != args.period:
            clocks = ", ".join(f"{name} {period:g} ps" for name, period in figures["clocks"].items())
            problems.append(f"clocks {clocks}, not clk at {args.period:g} ps")
        if min(slacks) < 0:
            problems.append("negative slack")
        if drc:
            problems.append("DRC")
        if figures["unrouted"]:
            problems.append("unrouted nets")
        if figures["missing_delay"]:
            problems.append(f"{figures['missing_delay']} ports without a min and max delay")
        print(row.format(unit, figures["cells"], figures["macros"],
                         *[f"{slack:.1f}" for slack in slacks], drc, figures["unrouted"],
                         figures["missing_delay"], "FAIL" if problems else "pass"))
        if problems:
            failures.append(f"{unit}: " + ", ".join(problems))
        for port in figures["without_delay"]:
            failures.append(f"{unit}: no delay on {port}")
        for kind, name in (("max", "setup"), ("min", "hold")):
            path = paths[kind]
            worst.append(f"{unit} worst {name} {path['slack']:.2f} ({path['corner']}): "
                         f"{path['startpoint']} -> {path['endpoint']}")
    if args.gate_log:
        result = gate_result(args.gate_log)
        print(f"\ngate-sim {result}")
        if result != "pass":
            failures.append(f"gate-sim: {result[6:-1]} in {args.gate_log}")
    if worst:
        print()
        print("\n".join(worst))
    if failures:
        print()
        for failure in failures:
            print(f"FAIL pnr: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
