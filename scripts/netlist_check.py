#!/usr/bin/env python3
"""Check that the redundant registers of syn/redundant.txt survive in a flat gate netlist."""

import argparse
import gzip
import re
import sys


def open_text(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


def read_liberty(paths):
    """Cell name -> (set of output pins, is_sequential)."""
    cells = {}
    cell_re = re.compile(r"^\s*cell\s*\(\s*\"?([^\")]+)\"?\s*\)")
    pin_re = re.compile(r"^\s*pin\s*\(\s*\"?([^\")]+)\"?\s*\)")
    dir_re = re.compile(r"^\s*direction\s*:\s*\"?(\w+)")
    seq_re = re.compile(r"^\s*(ff|latch)\s*\(")
    for path in paths:
        cell = None
        pin = None
        with open_text(path) as text:
            for line in text:
                match = cell_re.match(line)
                if match:
                    cell = match.group(1)
                    cells[cell] = (set(), False)
                    pin = None
                    continue
                if cell is None:
                    continue
                match = pin_re.match(line)
                if match:
                    pin = match.group(1)
                    continue
                match = dir_re.match(line)
                if match and pin is not None and match.group(1) == "output":
                    cells[cell][0].add(pin)
                    continue
                if seq_re.match(line):
                    cells[cell] = (cells[cell][0], True)
    if not cells:
        sys.exit("ERROR: no cell found in the Liberty files")
    return cells


def read_netlist(path, top):
    """Instances of the top module: name -> (cell, {pin: net})."""
    with open_text(path) as text:
        source = text.read()
    match = re.search(r"\bmodule\s+" + re.escape(top) + r"\b(.*?)\bendmodule\b", source, re.S)
    if not match:
        sys.exit(f"ERROR: module {top} is not in {path}")
    body = match.group(1)
    inst_re = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*?)\);", re.S | re.M)
    conn_re = re.compile(r"\.(\w+)\s*\(\s*(.*?)\s*\)\s*(?:,|$)", re.S)
    keywords = {"input", "output", "wire", "assign", "inout", "reg"}
    instances = {}
    for inst in inst_re.finditer(body):
        cell, name, conns = inst.groups()
        if cell in keywords:
            continue
        name = name.lstrip("\\")
        pins = {pin: " ".join(net.split()) for pin, net in conn_re.findall(conns)}
        instances[name] = (cell, pins)
    if not instances:
        sys.exit(f"ERROR: no instance found in module {top} of {path}")
    assigns = {}
    for lhs, rhs in re.findall(r"^\s*assign\s+(.*?)\s*=\s*(.*?)\s*;", body, re.M):
        assigns[" ".join(lhs.split())] = " ".join(rhs.split())
    return instances, assigns


def fits(name, pattern):
    """Glob match in which only * is special, so that [3] in a name is literal."""
    return re.fullmatch(re.escape(pattern).replace(r"\*", ".*"), name) is not None


def register_name(instance):
    """Source name of a flip-flop instance: the name up to the first '$'."""
    return instance.split("$", 1)[0]


class Netlist:
    def __init__(self, instances, assigns, cells):
        self.instances = instances
        self.assigns = assigns
        self.cells = cells
        self.driver = {}
        self.flops = {}
        for name, (cell, pins) in instances.items():
            if cell not in cells:
                sys.exit(f"ERROR: cell {cell} of instance {name} is not in the Liberty files")
            outputs, sequential = cells[cell]
            for pin, net in pins.items():
                if pin in outputs:
                    self.driver[net] = name
            if sequential:
                self.flops.setdefault(register_name(name), []).append(name)

    def data_cone(self, flop):
        """Flip-flops whose outputs reach the D pin of flop through logic."""
        cell, pins = self.instances[flop]
        todo = [net for pin, net in pins.items() if pin == "D"]
        if not todo:
            sys.exit(f"ERROR: flip-flop {flop} has no D pin")
        seen_nets = set()
        found = set()
        while todo:
            net = todo.pop()
            if net in seen_nets:
                continue
            seen_nets.add(net)
            if net in self.assigns:
                todo.append(self.assigns[net])
            name = self.driver.get(net)
            if name is None:
                continue
            cell, pins = self.instances[name]
            outputs, sequential = self.cells[cell]
            if sequential:
                found.add(register_name(name))
                continue
            todo.extend(net for pin, net in pins.items() if pin not in outputs)
        return found


def bits_of(netlist, prefix, register):
    """Bit indexes (or '' for a one-bit register) kept under prefix.register."""
    head = f"{prefix}.{register}"
    bits = set()
    for name in netlist.flops:
        if name == head:
            bits.add("")
        elif name.startswith(head + "["):
            bits.add(name[len(head):])
    return bits


def check_cpl(netlist, pattern):
    """Every wtb_cpl_reg instance that fits pattern keeps both copies and the compare."""
    errors = []
    prefixes = {name.rsplit(".", 1)[0] for name in netlist.flops
                if fits(name.rsplit(".", 1)[0], pattern)}
    prefixes |= {name.rsplit(".", 1)[0] for name in netlist.flops
                 if name.endswith(".mismatch_q") and fits(name[:-11], pattern)}
    if not prefixes:
        return 0, [f"cpl {pattern}: no register of such an instance in the netlist"]
    for prefix in sorted(prefixes):
        value = bits_of(netlist, prefix, "value_q")
        cpl = bits_of(netlist, prefix, "cpl_q")
        compare = f"{prefix}.mismatch_q"
        if not value:
            errors.append(f"cpl {prefix}: no value_q bit")
        if value != cpl:
            missing = sorted(value ^ cpl)[:4]
            errors.append(f"cpl {prefix}: value_q and cpl_q differ in bits {' '.join(missing)}")
        if compare not in netlist.flops:
            errors.append(f"cpl {prefix}: compare register mismatch_q missing")
            continue
        cone = set()
        for flop in netlist.flops[compare]:
            cone |= netlist.data_cone(flop)
        if not any(name.startswith(prefix + ".value_q") for name in cone):
            errors.append(f"cpl {prefix}: the compare reads no value_q bit")
        if not any(name.startswith(prefix + ".cpl_q") for name in cone):
            errors.append(f"cpl {prefix}: the compare reads no cpl_q bit")
    return len(prefixes), errors


def check_reg(netlist, pattern, least=1):
    names = [name for name in netlist.flops if fits(name, pattern)]
    if len(names) < least:
        return len(names), [f"reg {pattern}: {len(names)} flip-flops of that name, "
                            f"{least} expected at least"]
    return len(names), []


def check_none(netlist, pattern):
    names = [name for name in netlist.flops if fits(name, pattern)]
    if names:
        return len(names), [f"none {pattern}: {len(names)} flip-flops such as {names[0]}"]
    return 0, []


def check_reads(netlist, register, source):
    """The data input of register is reached by a flip-flop whose name fits source."""
    if register not in netlist.flops:
        return 0, [f"reads {register}: no such flip-flop in the netlist"]
    cone = set()
    for flop in netlist.flops[register]:
        cone |= netlist.data_cone(flop)
    found = [name for name in cone if fits(name, source)]
    if not found:
        return 0, [f"reads {register}: no register {source} reaches it"]
    return len(found), []


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--rules", required=True, help="rule file, such as syn/redundant.txt")
    parser.add_argument("--build", required=True, help="build name, for rules of one build")
    parser.add_argument("--lib", action="append", required=True)
    args = parser.parse_args()

    cells = read_liberty(args.lib)
    instances, assigns = read_netlist(args.netlist, args.top)
    netlist = Netlist(instances, assigns, cells)

    errors = []
    rules = 0
    with open(args.rules) as text:
        for number, line in enumerate(text, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if not ((len(words) == 3 and words[0] in ("cpl", "reg", "none")) or
                    (len(words) == 4 and words[0] == "reg" and words[3].isdigit()) or
                    (len(words) == 4 and words[0] == "reads")):
                sys.exit(f"ERROR: {args.rules}:{number}: expected 'cpl|reg|none BUILDS PATTERN', "
                         "'reg BUILDS PATTERN COUNT' or 'reads BUILDS REGISTER PATTERN'")
            kind, builds, pattern = words[:3]
            if builds != "all" and args.build not in builds.split(","):
                continue
            rules += 1
            if kind == "reads":
                count, found = check_reads(netlist, pattern, words[3])
                pattern = f"{pattern} <- {words[3]}"
            elif kind == "reg":
                least = int(words[3]) if len(words) == 4 else 1
                count, found = check_reg(netlist, pattern, least)
            elif kind == "none":
                count, found = check_none(netlist, pattern)
            else:
                count, found = check_cpl(netlist, pattern)
            errors.extend(found)
            print(f"{kind:5} {pattern:72} {count:5} found")
    if rules == 0:
        sys.exit(f"ERROR: no rule of {args.rules} applies to build {args.build}")
    for error in errors:
        print(f"MISSING {error}")
    print(f"{rules} rules, {len(netlist.flops)} register bits, {len(errors)} missing")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
