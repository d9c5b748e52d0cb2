#!/usr/bin/env python3
"""Layout table row from the reports of one make pnr run."""

import argparse
import json
import re
import sys
from pathlib import Path

from unit_area import read_stat, totals

SLACK_LINE = re.compile(r"^pmd_timing: (.+) corner (\S+) worst (setup|hold) slack "
                        r"(?:(-?[0-9.]+) ps at (\S+)|none)")
COUNT_LINE = re.compile(r"^pmd_timing: (routable nets|unrouted nets|clock gates) (\d+)$")
CORNERS = ("WC", "BC")


def fail(message):
    sys.exit(f"pnr_summary: FAIL, {message}")


def read_json(path, key):
    if not path.is_file():
        fail(f"{path} is missing")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        fail(f"{path} has no {key}")
    return metrics[key]


def read_timing(path):
    if not path.is_file():
        fail(f"{path} is missing")
    counts = {}
    slacks = {}
    for line in path.read_text().splitlines():
        if not line.startswith("pmd_timing:"):
            continue
        match = COUNT_LINE.match(line)
        if match:
            counts[match.group(1)] = int(match.group(2))
            continue
        match = SLACK_LINE.match(line)
        if match:
            label, corner, check, value, pin = match.groups()
            slacks[(label, corner, check)] = (float(value), pin) if value else None
            continue
        fail(f"cannot parse '{line}' in {path}")
    return counts, slacks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run", help="build folder of the run, e.g. build/syn/pmd_select_tb")
    args = parser.parse_args()

    run = Path(args.run)
    designs = sorted(path.name for path in (run / "logs" / "asap7").glob("*"))
    if len(designs) != 1:
        fail(f"expected one design under {run}/logs/asap7, found {designs or 'none'}")
    top = designs[0]
    logs = run / "logs" / "asap7" / top / "base"
    reports = run / "reports" / "asap7" / top / "base"
    print(f"pnr_summary: reading {run}, top {top}")

    # Cells and macros of the synthesized netlist
    stat = reports / "synth_stat.txt"
    if not stat.is_file():
        fail(f"{stat} is missing")
    modules, _ = read_stat(stat)
    if top not in modules:
        fail(f"{top} has no section in {stat}")
    synthesized = totals(modules, top, {})
    placed = read_json(logs / "6_report.json", "finish__design__instance__count__stdcell")
    macros = read_json(logs / "6_report.json", "finish__design__instance__count__macros")
    if macros != synthesized["macros"]:
        fail(f"{macros} macros placed against {synthesized['macros']} synthesized")

    # Routing
    drc = read_json(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    counts, slacks = read_timing(run / "pnr_timing.txt")
    for name in ("routable nets", "unrouted nets", "clock gates"):
        if name not in counts:
            fail(f"no '{name}' line in {run / 'pnr_timing.txt'}")
    routed = counts["routable nets"] - counts["unrouted nets"]

    # Worst slack per corner
    def slack(label, corner, check):
        key = (label, corner, check)
        if key not in slacks:
            fail(f"no {check} slack of '{label}' at corner {corner}")
        if slacks[key] is None:
            fail(f"'{label}' has no constrained {check} path at corner {corner}")
        return slacks[key][0]

    worst = {(corner, check): slack("all paths", corner, check)
             for corner in CORNERS for check in ("setup", "hold")}
    gates = {}
    if counts["clock gates"]:
        gates = {(corner, check): slack("clock gate enables", corner, check)
                 for corner in CORNERS for check in ("setup", "hold")}

    print(f"pnr_summary: synthesized cells {synthesized['cells']:,}, "
          f"placed standard cells {placed:,}, macros {macros}")
    print(f"pnr_summary: routed nets {routed:,} of {counts['routable nets']:,}, "
          f"unrouted {counts['unrouted nets']}, router DRC violations {drc}")
    for corner in CORNERS:
        print(f"pnr_summary: corner {corner} worst setup {worst[(corner, 'setup')]:+.1f} ps, "
              f"worst hold {worst[(corner, 'hold')]:+.1f} ps")
    for corner in CORNERS if gates else ():
        print(f"pnr_summary: corner {corner} clock gate enable setup "
              f"{gates[(corner, 'setup')]:+.1f} ps, hold {gates[(corner, 'hold')]:+.1f} ps")

    setup = " / ".join(f"{worst[(corner, 'setup')]:+,.1f}" for corner in CORNERS)
    hold = " / ".join(f"{worst[(corner, 'hold')]:+,.1f}" for corner in CORNERS)
    macro_text = f" and {macros} macros" if macros else ""
    unrouted = "no unrouted net" if counts["unrouted nets"] == 0 else (
        f"{counts['unrouted nets']} unrouted nets")
    print(f"| `{top}` | {synthesized['cells']:,}{macro_text} | {drc}, {unrouted} | "
          f"{setup} ps | {hold} ps |")

    passed = drc == 0 and counts["unrouted nets"] == 0 and min(worst.values()) >= 0
    print(f"pnr_summary: {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
