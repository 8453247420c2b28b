#!/usr/bin/env python3
"""Figures of one gatesyn run: registers, constant bits and slack per clock.

Reads the run's log, its list of removed register bits (synthesize -removed) and one
report_checks file per clock. Any missing file, section or unparsed line fails the run.
"""

import argparse
import collections
import re
import sys


def fail(message):
    sys.exit(f"ERROR: {message}")


def read(path):
    try:
        with open(path) as text:
            return text.read()
    except OSError as error:
        fail(f"cannot read {path}: {error}")


def parse_log(path):
    log = read(path)
    result = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                       r"(.*)$", log, re.M)
    if not result:
        fail(f"{path}: no FLOW-040 result line")
    figures = {
        "cells": int(result.group(1)),
        "registers": int(result.group(2)),
        "area": float(result.group(3)),
        "timing": result.group(4).strip(),
    }
    constants = re.search(r"\[FLOW-050\] (\d+) register bits are constants now", log)
    figures["constant_bits_log"] = int(constants.group(1)) if constants else 0
    estimate = re.search(r"the clock of (\d+) ps is (met with|missed by) (\d+) ps to spare|"
                         r"the clock of (\d+) ps is missed by (\d+) ps", figures["timing"])
    if not estimate:
        fail(f"{path}: FLOW-040 gives no slack of a given clock: {figures['timing']}")
    if estimate.group(1):
        figures["estimate_period"] = float(estimate.group(1))
        figures["estimate_slack"] = float(estimate.group(3))
    else:
        figures["estimate_period"] = float(estimate.group(4))
        figures["estimate_slack"] = -float(estimate.group(5))
    errors = re.findall(r"^(?:Error|ERROR).*$", log, re.M)
    if errors:
        fail(f"{path}: {errors[0]}")
    return figures


def parse_removed(path):
    """Register bits of the source by class, and the bits that have no flip-flop."""
    lines = read(path).splitlines()
    if not any(line.startswith("# source") for line in lines):
        fail(f"{path}: no head line")
    classes = collections.Counter()
    gone = []
    for number, line in enumerate(lines, 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or fields[1] not in ("kept", "plain", "spare", "fixed", "dead"):
            fail(f"{path}:{number}: unparsed line '{line}'")
        classes[fields[1]] += 1
        if fields[1] != "kept":
            gone.append(fields)
    if not classes:
        fail(f"{path}: no register bit listed")
    return classes, gone


def parse_slack(path, clock):
    text = read(path)
    match = re.search(r"^Endpoint (\S+), slack (-?[\d.]+)", text, re.M)
    if not match:
        fail(f"{path}: no endpoint with a slack for clock {clock}")
    start = re.search(r"^Startpoint (\S+)", text, re.M)
    return float(match.group(2)), (start.group(1) if start else "?"), match.group(1)


def clock_periods(path):
    """Periods and setup uncertainties of the clocks, with plain Tcl variables resolved."""
    values = {}
    periods = {}
    margins = {}
    for line in read(path).splitlines():
        line = line.split("#", 1)[0].strip()
        match = re.match(r"set\s+(\w+)\s+(-?[\d.]+)$", line)
        if match:
            values[match.group(1)] = float(match.group(2))
            continue
        match = re.match(r"create_clock\s.*-name\s+(\w+)\s.*-period\s+(\$?)(\w[\w.]*)", line)
        if match:
            name, dollar, value = match.groups()
            if dollar and value not in values:
                fail(f"{path}: clock {name} has a period that is not a plain variable")
            periods[name] = values[value] if dollar else float(value)
            continue
        match = re.match(r"set_clock_uncertainty\s+-setup\s+(\$?)([\w.]+)\s+"
                         r"\[get_clocks\s+(\w+)\]$", line)
        if match:
            dollar, value, name = match.groups()
            if dollar and value not in values:
                fail(f"{path}: clock {name} has an uncertainty that is not a plain variable")
            margins[name] = values[value] if dollar else float(value)
        elif line.startswith("set_clock_uncertainty"):
            fail(f"{path}: unparsed line '{line}'")
    return periods, margins


def group_by_register(gone):
    """Bits that went, grouped by register name without bit indexes."""
    groups = collections.OrderedDict()
    for name, kind, why in gone:
        register = re.sub(r"\[\d+\]$", "", name)
        key = (register, kind, why)
        groups[key] = groups.get(key, 0) + 1
    return groups


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--clocks", required=True, nargs="+")
    parser.add_argument("--sdc", required=True, help="constraints that create the clocks")
    parser.add_argument("--min-slack", type=float, default=0.0,
                        help="least slack of every clock, as a share of its period")
    parser.add_argument("--redundant", required=True,
                        help="patterns of register bits that must be kept")
    args = parser.parse_args()
    periods, margins = clock_periods(args.sdc)
    for clock in args.clocks:
        if clock not in periods:
            fail(f"{args.sdc}: no period found for clock {clock}")

    figures = parse_log(f"{args.dir}/log.txt")
    classes, gone = parse_removed(f"{args.dir}/removed.txt")
    reasons = collections.Counter(f"{kind} {why}" for _, kind, why in gone)

    # Redundant registers that the source holds must all be kept
    patterns = []
    with open(args.redundant) as text:
        for line in text:
            words = line.split("#", 1)[0].split()
            if len(words) == 3 and words[0] == "cpl" and \
                    (words[1] == "all" or args.build in words[1].split(",")):
                patterns.append(re.compile(re.escape(words[2]).replace(r"\*", ".*") +
                                           r"\.(value_q|cpl_q|mismatch_q)(\[\d+\])?$"))
    if not patterns:
        fail(f"{args.redundant}: no cpl pattern for build {args.build}")
    lost = [name for name, kind, why in gone if any(p.match(name) for p in patterns)]

    lines = [f"build {args.build}",
             f"cells {figures['cells']}",
             f"registers {figures['registers']}",
             f"area {figures['area']}",
             f"register bits of the source {sum(classes.values())}",
             f"register bits kept {classes['kept']}",
             f"register bits turned into constants {figures['constant_bits_log']} (FLOW-050)",
             "register bits without a flip-flop: " +
             ", ".join(f"{count} {reason}" for reason, count in reasons.most_common()),
             f"estimate {figures['timing']}"]
    # The estimate (layout wires, clock tree, port buffers) names the latest clock only; the
    # timing of the netlist with ideal clocks and fan-out wires is given for every clock.
    latest = [clock for clock in args.clocks if periods[clock] == figures["estimate_period"]]
    if len(latest) != 1:
        fail(f"the estimate's period of {figures['estimate_period']:.0f} ps fits no single clock")
    # The uncertainty of the constraints is held back from every path, so it counts as spare.
    period = figures["estimate_period"]
    margin = margins.get(latest[0], 0.0)
    spare = figures["estimate_slack"] + margin
    short = []
    if spare < args.min_slack * period:
        short.append(f"SLACK {latest[0]}: the estimate leaves {spare:.0f} ps, below "
                     f"{100 * args.min_slack:.0f}% of {period:.0f} ps")
    lines.append(f"estimate {latest[0]}: slack {figures['estimate_slack']:.0f} ps beside an "
                 f"uncertainty of {margin:.0f} ps, {spare:.0f} ps of {period:.0f} ps spare "
                 f"({100 * spare / period:.1f}%)")
    for clock in args.clocks:
        period = periods[clock]
        slack, start, end = parse_slack(f"{args.dir}/slack_{clock}.txt", clock)
        margin = margins.get(clock, 0.0)
        lines.append(f"ideal clocks {clock}: slack {slack:.0f} ps beside an uncertainty of "
                     f"{margin:.0f} ps, {slack + margin:.0f} ps of {period:.0f} ps spare "
                     f"({100 * (slack + margin) / period:.1f}%), {start} to {end}")
    # The estimate gives the latest path of each kind; one from a port to a port has no pin
    estimate = read(f"{args.dir}/estimate.txt")
    kinds = re.findall(r"^Path from (\S+) to (\S+?):", estimate, re.M)
    if not kinds:
        fail(f"{args.dir}/estimate.txt: no path listed")
    through = [f"{start} to {end}" for start, end in kinds if "/" not in start and "/" not in end]
    lines.append(f"paths from an input port to an output port {len(through)}")
    for path in through[:4]:
        short.append(f"PORT TO PORT: {path}")
    lines.append(f"redundant register bits lost {len(lost)}")
    with open(f"{args.dir}/summary.txt", "w") as summary:
        summary.write("\n".join(lines) + "\n")
    with open(f"{args.dir}/removed_by_register.txt", "w") as listing:
        for (register, kind, why), count in group_by_register(gone).items():
            listing.write(f"{count:6}  {kind:6} {register}  ({why})\n")
    print("\n".join(lines))
    for name in lost[:20]:
        print(f"LOST {name}")
    for line in short:
        print(line)
    return 1 if lost or short else 0


if __name__ == "__main__":
    sys.exit(main())
