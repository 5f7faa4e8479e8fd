"""Judges a finished layout from the flow's own reports and prints its figures."""

import argparse
import json
import re
import sys
import xml.etree.ElementTree as ElementTree
from collections import Counter

# Global and windowed density rules. A unit is not the whole chip, and its
# density is set by the chip's own fill, so these are listed but not judged.
DENSITY_RULES = {
    "AFil.g/g1", "AFil.g2/g3", "GFil.g",
    "M1.j/k", "M2.j/k", "M3.j/k", "M4.j/k", "M5.j/k",
    "M1Fil.h/k", "M2Fil.h/k", "M3Fil.h/k", "M4Fil.h/k", "M5Fil.h/k",
    "TM1.c/d", "TM2.c/d",
}

# Worst slack over every corner of the flow, so both corners are judged
SLACK_KEYS = ("finish__timing__setup__ws", "finish__timing__hold__ws")
SIZE_KEYS = ("finish__design__instance__count__stdcell", "finish__design__instance__area__stdcell")
ROUTE_KEY = "detailedroute__route__drc_errors"


def read_json(path):
    with open(path) as handle:
        return json.load(handle)


def check_route(args):
    problems = []
    try:
        route = read_json(f"{args.logs}/5_2_route.json")
        finish = read_json(f"{args.logs}/6_report.json")
        with open(args.drc) as handle:
            drc_listed = sum(1 for line in handle if re.match(r"\s*violation type", line))
    except (OSError, ValueError) as error:
        return [f"cannot read the layout results ({error})"]

    # The route stage stops on an unrouted net, so its log must show none
    try:
        with open(f"{args.logs}/5_2_route.log") as handle:
            if "unrouted nets" in handle.read():
                problems.append("unrouted nets in the route log")
    except OSError as error:
        problems.append(f"cannot read the route log ({error})")

    missing = [key for key in (ROUTE_KEY,) if key not in route]
    missing += [key for key in SLACK_KEYS + SIZE_KEYS if key not in finish]
    if missing:
        return [f"{key} missing from the metrics" for key in missing]

    setup = float(finish["finish__timing__setup__ws"])
    hold = float(finish["finish__timing__hold__ws"])
    drc = max(int(route[ROUTE_KEY]), drc_listed)
    if setup < 0:
        problems.append(f"setup slack {setup:.3f} ns")
    if hold < 0:
        problems.append(f"hold slack {hold:.3f} ns")
    if drc != 0:
        problems.append(f"{drc} router DRC violations")

    print(f"{args.unit}: cells {int(finish[SIZE_KEYS[0]])}, area {float(finish[SIZE_KEYS[1]]):.0f} um2, "
          f"worst setup slack {setup:.3f} ns, worst hold slack {hold:.3f} ns, router DRC {drc}")
    if args.corners:
        problems += check_corners(args.corners)
    return problems


def check_corners(path):
    """Reads the slack of each corner that syn/corner_slack.tcl printed on the final layout."""
    slacks = {}
    label = None
    try:
        with open(path) as handle:
            for line in handle:
                heading = re.match(r"corner (\w+) (max|min)\s*$", line)
                if heading:
                    label = (heading.group(1), "setup" if heading.group(2) == "max" else "hold")
                    continue
                value = re.match(r"\s*i_clk\s+(-?[0-9.]+)\s*$", line)
                if value and label:
                    slacks[label] = float(value.group(1))
                    label = None
    except OSError as error:
        return [f"cannot read the corner report ({error})"]
    expected = [(corner, check) for corner in ("slow", "fast") for check in ("setup", "hold")]
    missing = [f"{check} slack at the {corner} corner missing from {path}" for corner, check in expected
               if (corner, check) not in slacks]
    if missing:
        return missing
    print("  by corner: " + ", ".join(f"{check} {corner} {slacks[(corner, check)]:.3f}" for corner, check in expected))
    return [f"{check} slack {slacks[(corner, check)]:.3f} ns at the {corner} corner" for corner, check in expected
            if slacks[(corner, check)] < 0]


def check_drc(args):
    try:
        root = ElementTree.parse(args.lyrdb).getroot()
    except (OSError, ElementTree.ParseError) as error:
        return [f"cannot read {args.lyrdb} ({error})"]
    counts = Counter(item.findtext("category", "").strip("'") for item in root.iter("item"))
    judged = {rule: n for rule, n in counts.items() if rule not in DENSITY_RULES}
    density = {rule: n for rule, n in counts.items() if rule in DENSITY_RULES}
    for rule, n in sorted(judged.items()):
        print(f"  {rule}: {n}")
    if density:
        print("  density, not judged in a unit: " + ", ".join(f"{rule} {n}" for rule, n in sorted(density.items())))
    print(f"{args.unit}: {sum(judged.values())} DRC results, {sum(density.values())} of density")
    return [f"{sum(judged.values())} DRC results"] if judged else []


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=("route", "drc"))
    parser.add_argument("--unit", required=True)
    parser.add_argument("--logs", help="the flow's log folder (route)")
    parser.add_argument("--drc", help="the router's DRC report (route)")
    parser.add_argument("--corners", help="the slack of each corner, from syn/corner_slack.tcl (route)")
    parser.add_argument("--lyrdb", help="the KLayout DRC results (drc)")
    parser.add_argument("--check")
    args = parser.parse_args()
    needed = ("logs", "drc") if args.step == "route" else ("lyrdb",)
    for name in needed:
        if getattr(args, name) is None:
            parser.error(f"{args.step} needs --{name}")

    problems = check_route(args) if args.step == "route" else check_drc(args)
    verdict = "fail" if problems else "pass"
    for problem in problems:
        print(f"  {problem}")
    label = "pnr" if args.step == "route" else "drc"
    print(f"{label} {args.unit}: {verdict}")
    if args.check:
        with open(args.check, "w") as handle:
            handle.write(verdict + "\n")
    return 0 if verdict == "pass" else 1


if __name__ == "__main__":
    sys.exit(main())
