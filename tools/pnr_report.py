#!/usr/bin/env python3
"""Sign-off summary of a laypnr run of the stock flow, and its pass or fail."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"(-?\d+(?:\.\d+)?)"


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def parse_line(text, pattern, what):
    found = re.findall(pattern, text, re.M)
    if len(found) != 1:
        raise Missing(f"{what}: expected one line matching {pattern!r}, found {len(found)}")
    return found[0]


def signoff_figures(reports):
    # Written by the layout's final-report hook, one line per corner and two more
    text = read(reports / "6_signoff.rpt")
    for line in text.splitlines():
        if not re.fullmatch(r"(corner \w+ setup_worst \S+ setup_tns \S+ hold_worst \S+ hold_tns \S+"
                            r"|nets \d+ unrouted \d+"
                            r"|cells \d+ macros \d+ area \S+ core \S+ utilization \S+)", line):
            raise Missing(f"6_signoff.rpt: line not understood: {line!r}")
    corners = {}
    for corner in CORNERS:
        values = parse_line(text, rf"^corner {corner} setup_worst {NUMBER} setup_tns {NUMBER} "
                                  rf"hold_worst {NUMBER} hold_tns {NUMBER}$", f"corner {corner}")
        corners[corner] = [float(value) for value in values]
    nets, unrouted = parse_line(text, r"^nets (\d+) unrouted (\d+)$", "routed nets")
    cells, macros, area, core, utilization = parse_line(
        text, rf"^cells (\d+) macros (\d+) area {NUMBER} core {NUMBER} utilization {NUMBER}$",
        "cells and area")
    return {
        "corners": corners,
        "nets": int(nets),
        "unrouted": int(unrouted),
        "cells": int(cells),
        "macros": int(macros),
        "area": float(area),
        "core": float(core),
        "utilization": float(utilization),
    }


def route_violations(reports, logs):
    # The router's own count at the end of detailed route, and its list of them
    metrics = json.loads(read(logs / "5_2_route.json"))
    if "detailedroute__route__drc_errors" not in metrics:
        raise Missing("5_2_route.json has no detailedroute__route__drc_errors")
    count = int(metrics["detailedroute__route__drc_errors"])
    listed = len(re.findall(r"^violation type:", read(reports / "5_route_drc.rpt"), re.M))
    if count == 0 and listed != 0:
        raise Missing(f"5_route_drc.rpt lists {listed} violations where the router counts none")
    return count


def synthesis_figures(synthesis, top):
    cells = parse_line(read(synthesis / "cells.txt"), rf"^\s*(\d+)\s+{NUMBER}\s+cells$",
                       "synthesized cells")[0]
    netlist = read(synthesis / f"{top}.v")
    macros = len(re.findall(r"^\s*fakeregfile_\w+\s", netlist, re.M))
    return int(cells), macros


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="utm_top")
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--synthesis", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    try:
        figures = signoff_figures(args.reports)
        drc = route_violations(args.reports, args.logs)
        synthesized_cells, synthesized_macros = synthesis_figures(args.synthesis, args.top)
    except (Missing, ValueError, json.JSONDecodeError) as error:
        print(f"pnr: {error}")
        return 1

    lines = [
        f"synthesized cells   {synthesized_cells}, of them {synthesized_macros} macros",
        f"layout cells        {figures['cells']}, of them {figures['macros']} macros",
        f"area                {figures['area']:.1f} um^2 of a core of {figures['core']:.1f} um^2",
        f"utilization         {figures['utilization']:.1f} %",
        f"routed nets         {figures['nets'] - figures['unrouted']} of {figures['nets']}",
        f"unrouted nets       {figures['unrouted']}",
        f"router DRC          {drc}",
        "",
        "corner  setup WNS (ps)  setup TNS (ps)  hold WNS (ps)  hold TNS (ps)",
    ]
    failures = []
    for corner, (setup, setup_tns, hold, hold_tns) in figures["corners"].items():
        lines.append(f"{corner:6}  {setup:14.1f}  {setup_tns:14.1f}  {hold:13.1f}  {hold_tns:13.1f}")
        if setup < 0 or setup_tns < 0:
            failures.append(f"setup missed at {corner}")
        if hold < 0 or hold_tns < 0:
            failures.append(f"hold missed at {corner}")
    lines.append("WNS is the worst slack, shown positive where it is met.")
    if figures["unrouted"]:
        failures.append(f"{figures['unrouted']} nets unrouted")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if figures["macros"] != synthesized_macros or synthesized_macros == 0:
        failures.append(f"{figures['macros']} macros laid out of {synthesized_macros} synthesized")
    lines.append("")
    lines.append("result              " + ("pass" if not failures else "FAIL: " + "; ".join(failures)))

    args.out.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
