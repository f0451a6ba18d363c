#!/usr/bin/env python3
# Layout report reader

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURE = re.compile(r"^(design|drc_report) (\S+)$|^(cells|macros|nets|unrouted) (\d+)$|^(area) (\d+\.\d+)$"
                    r"|^(setup|hold) (WC|BC) (-?\d+\.\d+)$")
DRC_LINE = re.compile(r"^violation type: |^\s*(srcs|bbox|layer|cells|comment)( =|:) |^\s*$")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = FIGURE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        words = [word for word in match.groups() if word is not None]
        key = " ".join(words[:-1])
        figures[key] = words[-1]
    needed = ["design", "drc_report", "cells", "macros", "nets", "unrouted", "area"]
    needed += [f"{check} {corner}" for check in ("setup", "hold") for corner in CORNERS]
    for key in needed:
        if key not in figures:
            raise ReportError(f"{path}: no '{key}' line")
    return figures


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        if line.startswith("violation type: "):
            count += 1
    return count


def read_run(run):
    reports = sorted(Path(run).glob("reports/*/*/*/akg_signoff.rpt"))
    if len(reports) != 1:
        raise ReportError(f"{run}: expected one akg_signoff.rpt, found {len(reports)}")
    figures = read_signoff(reports[0])
    figures["drc"] = count_drc(reports[0].parent / figures["drc_report"])
    return figures


def misses(figures):
    found = []
    if int(figures["unrouted"]) != 0:
        found.append(f"{figures['unrouted']} unrouted nets")
    if figures["drc"] != 0:
        found.append(f"{figures['drc']} DRC violations")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            slack = float(figures[f"{check} {corner}"])
            if slack < 0:
                found.append(f"{check} slack {slack:.2f} ps at {corner}")
    return found


def main(runs):
    if not runs:
        print("pnr-check: no runs given")
        return 2
    header = f"{'run':<12} {'cells':>7} {'macros':>6} {'area um2':>10} {'setup WC':>9} {'hold WC':>8} " \
             f"{'setup BC':>9} {'hold BC':>8} {'DRC':>5} {'unrouted':>8}  result"
    print(header)
    failed = 0
    broken = 0
    for run in runs:
        name = Path(run).name
        try:
            figures = read_run(run)
        except (ReportError, OSError, ValueError) as error:
            print(f"{name:<12} FAIL: {error}")
            broken += 1
            continue
        found = misses(figures)
        print(f"{figures['design']:<12} {figures['cells']:>7} {figures['macros']:>6} {float(figures['area']):>10.1f} "
              f"{figures['setup WC']:>9} {figures['hold WC']:>8} {figures['setup BC']:>9} {figures['hold BC']:>8} "
              f"{figures['drc']:>5} {figures['unrouted']:>8}  {'MISSED: ' + ', '.join(found) if found else 'met'}")
        failed += bool(found)
    print(f"pnr-check: {len(runs) - failed - broken} met, {failed} missed, {broken} without reports")
    return 2 if broken else 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
