#!/usr/bin/env python3
"""Coverage summary of the merged simulator coverage file."""

import argparse
import fnmatch
import pathlib
import re
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
SCOPE = "rtl/"
BRANCH_ARMS = {"if", "elsif", "else", "case"}
KEY_LINES = "coverage-lines"
KEY_BRANCHES = "coverage-branches"
KEY_BINS = "coverage-bins"


class CoverageError(Exception):
    pass


def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line: {text[:80]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                if "\x02" not in item:
                    raise CoverageError(f"{path}:{number}: unparsed field: {item[:80]}")
                name, value = item.split("\x02", 1)
                fields[name] = value
            for name in ("t", "f", "l"):
                if name not in fields:
                    raise CoverageError(f"{path}:{number}: point without '{name}'")
            points.append((fields, int(match.group(2))))
    if not points:
        raise CoverageError(f"{path}: no coverage points")
    return points


def expand_lines(spans):
    lines = set()
    for span in filter(None, spans.split(",")):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    files, lines, bins = [], [], []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            parts = text.rstrip("\n").split("\t")
            if len(parts) != 3 or not parts[2].strip():
                raise CoverageError(f"{path}:{number}: want kind, pattern and reason, tab separated")
            kind, pattern, reason = parts
            if kind == "file":
                files.append(pattern)
            elif kind == "lines":
                match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?", pattern)
                if not match:
                    raise CoverageError(f"{path}:{number}: want FILE:FIRST[-LAST], got {pattern}")
                first = int(match.group(2))
                lines.append((match.group(1), first, int(match.group(3) or first)))
            elif kind == "bin":
                bins.append(pattern)
            else:
                raise CoverageError(f"{path}:{number}: unknown kind {kind}")
    return files, lines, bins


def read_known(path):
    """Known failures by key, each with its failure line and reason."""
    known = {}
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            parts = text.split("\t")
            if len(parts) != 3 or not all(parts):
                raise CoverageError(f"{path}:{number}: expected a key, a failure line and a reason")
            known[parts[0]] = (parts[1], parts[2])
    return known


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def bin_excluded(name, patterns):
    for pattern in patterns:
        if pattern == name or (pattern.endswith("*") and name.startswith(pattern[:-1])):
            return True
    return False


def declared_covergroups(roots):
    declared = {}
    for root in roots:
        for source in sorted(pathlib.Path(root).rglob("*.sv*")):
            text = source.read_text(encoding="utf-8")
            for match in re.finditer(r"^\s*covergroup\s+(\w+)", text, re.MULTILINE):
                declared[match.group(1)] = str(source)
    return declared


def percent(hit, total):
    return 100.0 * hit / total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known-failing", required=True)
    parser.add_argument("--covergroups", nargs="+", required=True)
    parser.add_argument("--uncovered", required=True)
    args = parser.parse_args()

    points = read_points(args.data)
    file_patterns, line_ranges, bin_patterns = read_exclusions(args.exclusions)
    known = read_known(args.known_failing)

    def file_excluded(path):
        return any(fnmatch.fnmatch(path, pattern) for pattern in file_patterns)

    def line_excluded(path, line):
        return any(path == name and first <= line <= last for name, first, last in line_ranges)

    # Sort the points into lines, branch arms and bins
    lines = {}
    arms = {}
    bins = {}
    covers = {}
    illegal = []
    for fields, count in points:
        kind, path, line = fields["t"], fields["f"], int(fields["l"])
        if kind == "covergroup":
            if not path.startswith("dv/"):
                continue
            name = fields.get("h", "").replace("__vlAnonCG_", "")
            if not name:
                raise CoverageError(f"covergroup point without a name at {path}:{line}")
            if fields.get("bin_type") == "illegal":
                if count:
                    illegal.append(name)
                continue
            if fields.get("bin_type") == "ignore" or bin_excluded(name, bin_patterns):
                continue
            bins[name] = bins.get(name, 0) + count
            continue
        if kind == "user":
            name = f"{path}:{line} {fields.get('o', '')}"
            covers[name] = covers.get(name, 0) + count
            continue
        if kind not in ("line", "branch"):
            raise CoverageError(f"unknown point type {kind} at {path}:{line}")
        if not path.startswith(SCOPE) or file_excluded(path):
            continue
        for number in expand_lines(fields.get("S", "")):
            if not line_excluded(path, number):
                lines[(path, number)] = lines.get((path, number), 0) + count
        arm = fields.get("o", "")
        if (kind == "branch" or arm in BRANCH_ARMS) and not line_excluded(path, line):
            key = (path, line, int(fields.get("n", "0")), arm)
            arms[key] = arms.get(key, 0) + count

    # Count each figure per unit
    units = {}
    for (path, _), count in lines.items():
        entry = units.setdefault(unit_of(path), [0, 0, 0, 0])
        entry[0] += count > 0
        entry[1] += 1
    for (path, *_), count in arms.items():
        entry = units.setdefault(unit_of(path), [0, 0, 0, 0])
        entry[2] += count > 0
        entry[3] += 1

    print(f"coverage: {'unit':<10} {'lines':>17} {'branches':>17}")
    for unit in sorted(units):
        line_hit, line_total, arm_hit, arm_total = units[unit]
        line_text = f"{line_hit}/{line_total}" + (f" {percent(line_hit, line_total):5.1f}%" if line_total else "   n/a")
        arm_text = f"{arm_hit}/{arm_total}" + (f" {percent(arm_hit, arm_total):5.1f}%" if arm_total else "   n/a")
        print(f"coverage: {unit:<10} {line_text:>17} {arm_text:>17}")

    # List what no test reached, file by file
    with open(args.uncovered, "w", encoding="utf-8") as report:
        for path in sorted({key[0] for key in lines} | {key[0] for key in arms}):
            missed_lines = sorted(number for (name, number), count in lines.items() if name == path and not count)
            missed_arms = sorted((line, arm) for (name, line, _, arm), count in arms.items() if name == path and not count)
            if missed_lines or missed_arms:
                report.write(f"{path}\n")
                if missed_lines:
                    report.write("  lines: " + " ".join(map(str, missed_lines)) + "\n")
                if missed_arms:
                    report.write("  branches: " + " ".join(f"{line}:{arm}" for line, arm in missed_arms) + "\n")
        missed_covers = sorted(name for name, count in covers.items() if not count)
        if missed_covers:
            report.write("cover properties\n")
            report.writelines(f"  {name}\n" for name in missed_covers)
    print(f"coverage: lines and branches that no test reached are listed in {args.uncovered}")

    # Report the cover properties of the checkers, which set no target
    hit_covers = sum(count > 0 for count in covers.values())
    print(f"coverage: cover properties {hit_covers} of {len(covers)} hit, not a target, misses listed with the lines")

    failures = []

    # A miss is known only when its key is listed with the miss's own line
    def miss(key, label, line):
        print(line)
        if key in known and known[key][0] == line:
            print(f"coverage: {label}: a known issue: {known[key][1]}")
        else:
            if key in known:
                print(f"coverage: {key} is listed in {args.known_failing} for '{known[key][0]}'")
            failures.append(label)

    def judge(key, label, hit, total, target):
        if total == 0:
            print(f"coverage: {label}: no points found, cannot be computed")
            failures.append(label)
            return
        value = percent(hit, total)
        print(f"coverage: {label} {value:.1f}% ({hit} of {total}), target {target:.0f}%")
        if value >= target:
            if key in known:
                print(f"coverage: {label} meet the target but {key} is listed in {args.known_failing}")
        else:
            miss(key, label, f"coverage: {label} below the {target:.0f}% target")

    judge(KEY_LINES, "lines", sum(count > 0 for count in lines.values()), len(lines), LINE_TARGET)
    judge(KEY_BRANCHES, "branches", sum(count > 0 for count in arms.values()), len(arms), BRANCH_TARGET)

    # Every declared covergroup must appear, and every bin must be hit
    recorded = {name.split(".")[0] for name in bins}
    for group, source in sorted(declared_covergroups(args.covergroups).items()):
        if group not in recorded:
            print(f"coverage: covergroup {group} of {source} recorded no bins, so no run constructed it")
            failures.append(f"covergroup {group}")
    for name in illegal:
        print(f"coverage: illegal bin hit: {name}")
        failures.append(f"illegal bin {name}")
    missed = sorted(name for name, count in bins.items() if not count)
    for name in missed:
        print(f"coverage: bin not hit: {name}")
    print(f"coverage: bins {len(bins) - len(missed)} of {len(bins)} hit")
    if not bins:
        print("coverage: bins: no covergroup bins found")
        failures.append("bins")
    elif missed:
        miss(KEY_BINS, "bins", "coverage: bins not hit")
    elif KEY_BINS in known:
        print(f"coverage: every bin hit but {KEY_BINS} is listed in {args.known_failing}")

    if failures:
        print("coverage: FAILED: " + ", ".join(failures))
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"coverage: {error}")
        sys.exit(1)
