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


CORNERS = ("WC", "BC")
KINDS = ("setup", "hold")

CONSTRAINT_GAPS = re.compile(
    r"There (is|are) [0-9]+ .*(missing set_input_delay|missing set_output_delay|unclocked|loop)"
)
UNANNOTATED = re.compile(r"^unannotated drivers: ([0-9]+)$")
CLOCKS = re.compile(r"^clocks: (.*)$")
CLOCK = re.compile(r"^clock (\w+): period ([0-9.]+), registers ([0-9]+)$")
CLOCK_SLACK = re.compile(r"^(setup|hold) slack (\w+) (WC|BC): (-?[0-9.]+|none)$")
CODE = re.compile(r"^activity code (\w+) to (\w+) (WC|BC): slack (-?[0-9.]+), bound ([0-9.]+), "
                  r"bits ([0-9]+)$")


def read_figures(path):
    figures = {"constraint gaps": [], "clocks": {}, "clock slack": {}, "codes": [],
               "unparsed": []}
    with open(path, encoding="utf-8") as report:
        for line in report:
            line = line.strip()
            if CONSTRAINT_GAPS.search(line):
                figures["constraint gaps"].append(line)
            unannotated = UNANNOTATED.search(line)
            if unannotated:
                figures["unannotated drivers"] = int(unannotated.group(1))
            match = re.match(r"^([a-zA-Z -]+[A-Z]*): (-?[0-9.]+)$", line)
            if match and match.group(1) in FIELDS:
                figures[match.group(1)] = FIELDS[match.group(1)](match.group(2))
                continue
            if CLOCKS.match(line):
                figures["clock names"] = CLOCKS.match(line).group(1).split()
            elif CLOCK.match(line):
                name, period, registers = CLOCK.match(line).groups()
                figures["clocks"][name] = (float(period), int(registers))
            elif CLOCK_SLACK.match(line):
                kind, name, corner, value = CLOCK_SLACK.match(line).groups()
                figures["clock slack"][(kind, name, corner)] = \
                    None if value == "none" else float(value)
            elif CODE.match(line):
                source, sink, corner, slack, bound, bits = CODE.match(line).groups()
                figures["codes"].append((source, sink, corner, float(slack), float(bound),
                                         int(bits)))
            elif re.match(r"^(clock |(setup|hold) slack \w+ |activity code \w)", line):
                figures["unparsed"].append(line)
    return figures


def check_clocks(figures, clocks):
    """Slack of every clock of the constraints at both corners, and of each activity code."""
    failures = []
    lines = []
    listed = figures.get("clock names")
    if listed is None:
        return ["the report names no clocks"], lines
    for name in sorted(set(clocks) - set(listed)):
        failures.append(f"clock {name} of the constraints is missing from the report")
    for name in sorted(set(listed) - set(clocks)):
        failures.append(f"clock {name} of the report is not among the clocks of the constraints")
    for line in figures["unparsed"]:
        failures.append(f"unparsed line '{line}'")

    with_registers = set()
    for name in clocks:
        if name not in figures["clocks"]:
            failures.append(f"clock {name} has no period and register count")
            continue
        period, registers = figures["clocks"][name]
        if registers:
            with_registers.add(name)
        slacks = {}
        for kind in KINDS:
            for corner in CORNERS:
                key = (kind, name, corner)
                if key not in figures["clock slack"]:
                    failures.append(f"{kind} slack of {name} at {corner} is missing")
                    continue
                value = figures["clock slack"][key]
                slacks[key] = value
                if value is None and registers:
                    failures.append(f"{kind} slack of {name} at {corner} has no path, "
                                    f"though {registers} registers run on it")
                elif value is not None and value < 0:
                    failures.append(f"{kind} slack of {name} at {corner} is {value:.1f} ps")
        shown = ", ".join(
            f"{kind} WC {text(slacks.get((kind, name, 'WC')))} "
            f"BC {text(slacks.get((kind, name, 'BC')))}" for kind in KINDS)
        lines.append(f"{name} at {period:.0f} ps, {registers} registers: {shown}")

    # Every clock with registers either has its activity code watched or watches the others.
    # A code is timed at the period of its own clock.
    for corner in CORNERS:
        codes = [code for code in figures["codes"] if code[2] == corner]
        if not codes:
            failures.append(f"no activity code is reported at {corner}")
            continue
        seen = {code[0] for code in codes} | {code[1] for code in codes}
        for name in sorted(with_registers - seen):
            failures.append(f"clock {name} has registers but no activity code at {corner}")
        for name in sorted(seen - with_registers):
            failures.append(f"activity code of clock {name} without registers at {corner}")
        for source, sink, _, slack, bound, bits in codes:
            period = figures["clocks"].get(source, (None, 0))[0]
            if period is None or bound != period:
                failures.append(f"activity code of {source} at {corner} is bounded by "
                                f"{bound:.0f} ps, not by its clock's period")
            if slack < 0:
                failures.append(f"activity code of {source} at {corner} misses its bound by "
                                f"{-slack:.1f} ps")
    for source, sink in sorted({(code[0], code[1]) for code in figures["codes"]}):
        slacks = {code[2]: code for code in figures["codes"] if code[:2] == (source, sink)}
        bound = next(iter(slacks.values()))[4]
        bits = next(iter(slacks.values()))[5]
        lines.append(f"activity code {source} to {sink}, {bits} bits within {bound:.0f} ps: "
                     f"slack WC {text(slacks['WC'][3] if 'WC' in slacks else None)} "
                     f"BC {text(slacks['BC'][3] if 'BC' in slacks else None)}")
    return failures, lines


def text(value):
    return "none" if value is None else f"{value:.1f} ps"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--report", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--clocks", required=True, nargs="+",
                        help="clocks that the constraints create")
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
    clock_failures, clock_lines = check_clocks(figures, args.clocks)
    failures.extend(clock_failures)

    print(
        f"{args.build}: {figures['cells']} cells, {figures['flip-flops']} flip-flops, "
        f"{figures['signal nets'] - figures['unrouted nets']}/{figures['signal nets']} nets routed, "
        f"{figures['router drc violations']} DRC, setup slack WC {figures['setup slack WC']:.1f} ps "
        f"BC {figures['setup slack BC']:.1f} ps, hold slack WC {figures['hold slack WC']:.1f} ps "
        f"BC {figures['hold slack BC']:.1f} ps"
    )
    for line in clock_lines:
        print(f"{args.build}: {line}")
    for failure in failures:
        print(f"FAIL {args.build}: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
