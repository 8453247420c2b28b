#!/usr/bin/env python3
"""Pass or fail a layout on the figures that pnr/report.tcl printed."""

import argparse
import re
import sys

FIELDS = {
    "cells": int,
    "flip-flops": int,
    "signal nets": int,
    "unrouted nets": int,
    "router drc violations": int,
    "setup slack WC": float,
    "hold slack WC": float,
    "setup slack BC": float,
    "hold slack BC": float,
}


CONSTRAINT_GAPS = re.compile(
    r"There (is|are) [0-9]+ .*(missing set_input_delay|missing set_output_delay|unclocked|loop)"
)
UNANNOTATED = re.compile(r"^unannotated drivers: ([0-9]+)$")


def read_figures(path):
    figures = {"constraint gaps": []}
    with open(path, encoding="utf-8") as report:
        for line in report:
            if CONSTRAINT_GAPS.search(line):
                figures["constraint gaps"].append(line.strip())
            unannotated = UNANNOTATED.search(line.strip())
            if unannotated:
                figures["unannotated drivers"] = int(unannotated.group(1))
            match = re.match(r"^([a-zA-Z -]+[A-Z]*): (-?[0-9.]+)$", line.strip())
            if match and match.group(1) in FIELDS:
                figures[match.group(1)] = FIELDS[match.group(1)](match.group(2))
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--report", required=True)
    parser.add_argument("--build", required=True)
    args = parser.parse_args()

    try:
        figures = read_figures(args.report)
    except OSError as error:
        print(f"ERROR: {error}", file=sys.stderr)
        return 1
    missing = [name for name in [*FIELDS, "unannotated drivers"] if name not in figures]
    if missing:
        print(f"ERROR: {args.report} lacks {', '.join(missing)}", file=sys.stderr)
        return 1

    failures = []
    if figures["signal nets"] == 0:
        failures.append("no signal net was found")
    failures.extend(figures["constraint gaps"])
    if figures["unannotated drivers"]:
        failures.append(f"{figures['unannotated drivers']} drivers with loads have no parasitics")
    if figures["unrouted nets"]:
        failures.append(f"{figures['unrouted nets']} nets are not routed")
    if figures["router drc violations"]:
        failures.append(f"{figures['router drc violations']} router DRC violations")
    for name in ("setup slack WC", "hold slack WC", "setup slack BC", "hold slack BC"):
        if figures[name] < 0:
            failures.append(f"{name} is {figures[name]:.1f} ps")

    print(
        f"{args.build}: {figures['cells']} cells, {figures['flip-flops']} flip-flops, "
        f"{figures['signal nets'] - figures['unrouted nets']}/{figures['signal nets']} nets routed, "
        f"{figures['router drc violations']} DRC, setup slack WC {figures['setup slack WC']:.1f} ps "
        f"BC {figures['setup slack BC']:.1f} ps, hold slack WC {figures['hold slack WC']:.1f} ps "
        f"BC {figures['hold slack BC']:.1f} ps"
    )
    for failure in failures:
        print(f"FAIL {args.build}: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
