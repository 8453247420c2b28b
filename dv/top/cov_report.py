#!/usr/bin/env python3
"""Line, branch and cover point figures from a merged Verilator coverage.dat."""

import argparse
import collections
import re
import sys

TARGET_PERCENT = 90.0

# Every covergroup declared in the sources of the bench must be in the data. A run that leaves one
# of them out, or a file of the design that has no line at all in the data, fails instead of
# reporting a smaller total.
def declared_groups(sources):
    groups = set()
    for name in sources:
        with open(name, encoding="utf-8", errors="replace") as handle:
            text = re.sub(r"//.*", "", handle.read())
        groups.update(re.findall(r"^\s*covergroup\s+(\w+)", text, re.MULTILINE))
    return sorted(groups)


def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                sys.exit(f"ERROR: {path}:{number}: line not understood: {text[:80]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def statement_lines(fields):
    lines = set()
    for part in fields.get("S", fields.get("l", "")).split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_reasons(path, what):
    """Rows of a table of bins, each a key, a tab and a reason that must not be empty."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            if "\t" not in text:
                sys.exit(f"ERROR: {path}:{number}: no reason after the {what}")
            key, reason = text.split("\t", 1)
            if not reason.strip():
                sys.exit(f"ERROR: {path}:{number}: empty reason")
            rows.append((number, key, reason))
    return rows


def read_exclusions(path):
    return [(re.compile(pattern), pattern, reason)
            for _, pattern, reason in read_reasons(path, "pattern")]


def read_known_missed(path):
    known = {}
    for number, label, reason in read_reasons(path, "bin"):
        if label in known:
            sys.exit(f"ERROR: {path}:{number}: bin listed twice: {label}")
        known[label] = reason
    return known


def procedural_files(file_list):
    """Files of a file list with an always block. The simulator gives a line point to every
    always block but none to a continuous assignment or an instance, so only these files must
    have lines in the data."""
    files = []
    with open(file_list, encoding="utf-8") as handle:
        for text in handle:
            name = text.split("//", 1)[0].strip()
            if not name.endswith(".sv"):
                continue
            with open(name, encoding="utf-8", errors="replace") as source:
                if re.search(r"^\s*always(_ff|_comb|_latch)?\b", source.read(), re.MULTILINE):
                    files.append(name)
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def verdict(hit, total):
    if total == 0:
        return "NOT MEASURED"
    return "met" if percent(hit, total) >= TARGET_PERCENT else "BELOW TARGET"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dat")
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--exclude", default="rtl/chk/", help="files listed but not counted")
    parser.add_argument("--missed", type=int, default=400, help="missed bins to list at most")
    parser.add_argument("--file-list", help="file list whose files with always blocks must appear")
    parser.add_argument("--exclusions", help="unreachable bins with their reasons")
    parser.add_argument("--known-missed", help="reachable bins that no test hits yet, with their reasons")
    parser.add_argument("--sources", nargs="+", required=True,
                        help="bench sources whose covergroups must all be in the data")
    args = parser.parse_args()

    points = read_points(args.dat)
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    for fields, count in points:
        kind = fields.get("t", "")
        name = fields.get("f", "")
        if kind == "covergroup":
            # ignore and illegal bins are not goals
            if fields.get("bin_type", "") in ("ignore", "illegal"):
                continue
            page = fields.get("page", "").split("/", 1)[-1]
            label = fields.get("h", "")
            group = page.replace("__vlAnonCG_", "")
            bins[group + " " + label.split(".", 1)[-1]] += count
            continue
        if not name.startswith(args.prefix):
            continue
        if kind == "line":
            for line in statement_lines(fields):
                line_hits[(name, line)] = max(line_hits[(name, line)], count)
        elif kind == "branch":
            key = (name, fields.get("l"), fields.get("n"), fields.get("o"))
            branch_hits[key] = max(branch_hits[key], count)

    if not line_hits and not branch_hits:
        sys.exit(f"ERROR: no line or branch point of {args.prefix} in {args.dat}")
    if not bins:
        sys.exit(f"ERROR: no cover point in {args.dat}")
    # a wrong exclusion fails the report, but the figures are still printed, with the bin counted
    errors = []
    excluded_bins = {}
    if args.exclusions:
        for matcher, pattern, reason in read_exclusions(args.exclusions):
            matched = [label for label in bins if matcher.fullmatch(label)]
            if not matched:
                errors.append(f"exclusion matches no bin: {pattern}")
            for label in matched:
                if bins[label]:
                    errors.append(f"excluded bin hit {bins[label]} times, so its reason is wrong: {label}")
                else:
                    excluded_bins[label] = reason
        for label in excluded_bins:
            del bins[label]
    required = declared_groups(args.sources)
    if not required:
        sys.exit(f"ERROR: no covergroup declared in {' '.join(args.sources)}")
    present = {label.split(" ", 1)[0] for label in bins} | \
        {label.split(" ", 1)[0] for label in excluded_bins}
    absent = [group for group in required if group not in present]
    if absent:
        sys.exit(f"ERROR: covergroups missing from {args.dat}: {' '.join(absent)}")
    if args.file_list:
        seen = {key[0] for key in line_hits} | {key[0] for key in branch_hits}
        unseen = [name for name in procedural_files(args.file_list) if name not in seen]
        if unseen:
            sys.exit(f"ERROR: design files without coverage data: {' '.join(unseen)}")

    files = sorted({key[0] for key in line_hits} | {key[0] for key in branch_hits})
    excluded = [name for name in files if args.exclude and name.startswith(args.exclude)]
    for table in (line_hits, branch_hits):
        for key in [key for key in table if key[0] in excluded]:
            del table[key]
    print(f"{'file':40s} {'lines':>15s} {'branches':>15s}")
    below = 0
    for name in [name for name in files if name not in excluded]:
        lines = [count for key, count in line_hits.items() if key[0] == name]
        branches = [count for key, count in branch_hits.items() if key[0] == name]
        line_hit = sum(1 for count in lines if count)
        branch_hit = sum(1 for count in branches if count)
        low = (lines and percent(line_hit, len(lines)) < TARGET_PERCENT) or \
            (branches and percent(branch_hit, len(branches)) < TARGET_PERCENT)
        below += 1 if low else 0
        print(f"{name:40s} {line_hit:5d}/{len(lines):5d} {percent(line_hit, len(lines)):5.1f}%"
              f" {branch_hit:5d}/{len(branches):5d} {percent(branch_hit, len(branches)):5.1f}%"
              f"{'  below target' if low else ''}")

    line_hit = sum(1 for count in line_hits.values() if count)
    branch_hit = sum(1 for count in branch_hits.values() if count)
    bin_hit = sum(1 for count in bins.values() if count)
    print()
    if excluded:
        print(f"not counted: {len(excluded)} files under {args.exclude}")
    print(f"FILES    {below} of {len(files) - len(excluded)} files below {TARGET_PERCENT:.0f}% of lines or branches")
    print(f"LINE     {args.prefix} {line_hit}/{len(line_hits)} = {percent(line_hit, len(line_hits)):.1f}%"
          f", target {TARGET_PERCENT:.0f}%: {verdict(line_hit, len(line_hits))}")
    print(f"BRANCH   {args.prefix} {branch_hit}/{len(branch_hits)} = "
          f"{percent(branch_hit, len(branch_hits)):.1f}%, target {TARGET_PERCENT:.0f}%: "
          f"{verdict(branch_hit, len(branch_hits))}")
    print(f"COVER    {bin_hit}/{len(bins)} bins hit = {percent(bin_hit, len(bins)):.1f}%")

    groups = collections.defaultdict(lambda: [0, 0])
    for label, count in bins.items():
        group = label.split(" ", 1)[0]
        groups[group][1] += 1
        groups[group][0] += 1 if count else 0
    for group, (hit, total) in sorted(groups.items()):
        print(f"  {group:24s} {hit:4d}/{total:4d}")

    if excluded_bins:
        print(f"EXCLUDED {len(excluded_bins)} bins, not counted")
        for reason in sorted(set(excluded_bins.values())):
            labels = sorted(label for label, text in excluded_bins.items() if text == reason)
            print(f"  {len(labels)} bins: {reason}")
            for label in labels:
                print(f"    {label}")

    # A missed bin fails the report unless the known-missed table lists it, and a row of that
    # table whose bin was hit or does not exist fails it too, so the table stays exact.
    known = read_known_missed(args.known_missed) if args.known_missed else {}
    missed = sorted(label for label, count in bins.items() if not count)
    unknown = [label for label in missed if label not in known]
    print(f"MISSED   {len(missed)} bins, {len(missed) - len(unknown)} of them in the known-missed table")
    for label in missed[:args.missed]:
        print(f"  {label}{'' if label in known else '  not in the known-missed table'}")
    if len(missed) > args.missed:
        print(f"  ... {len(missed) - args.missed} more")
    for label in unknown:
        errors.append(f"missed bin not in the known-missed table: {label}")
    for label in known:
        if label not in bins:
            errors.append(f"known-missed row names no bin of the report: {label}")
        elif bins[label]:
            errors.append(f"known-missed bin hit {bins[label]} times, so its row must go: {label}")

    for error in errors:
        print(f"ERROR: {error}")
    met = percent(line_hit, len(line_hits)) >= TARGET_PERCENT and \
        percent(branch_hit, len(branch_hits)) >= TARGET_PERCENT
    return 0 if met and not errors else 1


if __name__ == "__main__":
    sys.exit(main())
