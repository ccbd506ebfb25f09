#!/usr/bin/env python3
"""Merge the coverage data of a regression and report lines, branches and cover points."""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from run_tests import leave_out, read_known, read_lists  # noqa: E402

POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
CODE_TYPES = ("line", "branch")
COVER_TYPES = ("user", "covergroup")


class Point:
    def __init__(self, fields, count):
        self.fields = fields
        self.count = count
        self.kind = fields.get("t", "")
        self.file = os.path.normpath(fields.get("f", ""))
        self.line = int(fields.get("l", "0") or 0)
        self.column = fields.get("n", "")
        self.comment = fields.get("o", "")
        self.name = fields.get("h", "")
        # An implicit else has no lines of its own, so only its branch counts
        self.lines = parse_lines(fields.get("S", ""))
        if not self.lines and self.kind == "line":
            self.lines = [self.line]

    def identity(self):
        return (self.kind, self.file, self.line, self.column, self.comment)


def parse_lines(text):
    lines = []
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise ValueError(f"bad line list '{text}'")
        lines += range(int(first), int(last or first) + 1)
    return lines


def read_data(path, problems):
    """Read one coverage data file; every line is a comment or a point."""
    points = []
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT_RE.match(text)
            if not match:
                problems.append(f"{path}:{number}: unparsed line '{text[:80]}'")
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, separator, value = item.partition("\x02")
                if not separator:
                    problems.append(f"{path}:{number}: unparsed field '{item[:40]}'")
                    continue
                fields[key] = value
            try:
                points.append(Point(fields, int(match.group(2))))
            except ValueError as error:
                problems.append(f"{path}:{number}: {error}")
    return points


def shipped_unit(path):
    """Unit of a shipped RTL file, or None for testbenches, checkers and macro models."""
    parts = path.split(os.sep)
    if "rtl" not in parts:
        return None
    parts = parts[parts.index("rtl"):]
    if len(parts) < 3 or "chk" in parts or parts[1:3] == ["lib", "macros"]:
        return None
    return parts[1]


def relative(path):
    parts = path.split(os.sep)
    return os.sep.join(parts[parts.index("rtl"):]) if "rtl" in parts else path


def read_exclusions(path, problems):
    """Entries of FILE LINE[-LAST] REASON; every entry needs a reason."""
    entries = []
    if not os.path.exists(path):
        problems.append(f"missing exclusion file {path}")
        return entries
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            span = fields[1] if len(fields) > 1 else ""
            first, _, last = span.partition("-")
            if len(fields) < 3 or not first.isdigit() or (last and not last.isdigit()):
                problems.append(f"{path}:{number}: expected FILE LINE[-LAST] REASON")
                continue
            entries.append({"file": os.path.normpath(fields[0]), "first": int(first),
                            "last": int(last or first), "reason": fields[2],
                            "origin": f"{path}:{number}", "lines": 0, "branches": 0})
    return entries


def read_cover_points(path, problems):
    points = []
    if not os.path.exists(path):
        problems.append(f"missing cover point list {path}")
        return points
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            name, _, description = text.partition(" ")
            if not description.strip():
                problems.append(f"{path}:{number}: expected NAME DESCRIPTION")
                continue
            points.append((name, description.strip()))
    return points


def check_tests(args, problems):
    """Every list line must have run, passed or be known failing, and left its data file.

    The runner decides whether a failure is the miss that its known-failing entry lists.
    """
    tests, errors = read_lists(sorted(glob.glob(args.lists)))
    problems += [f"list: {error}" for error in errors]
    known, known_errors = read_known(args.known)
    problems += [f"known-failing list: {error}" for error in known_errors]
    if args.skip:
        tests, skip_errors, skipped = leave_out(tests, args.skip)
        problems += skip_errors
        print(f"coverage: {skipped} tests left out by {args.skip}")
    rows = {}
    if not os.path.exists(args.results):
        problems.append(f"missing test results {args.results}")
    else:
        with open(args.results) as handle:
            for text in handle:
                fields = text.rstrip("\n").split("\t")
                if len(fields) < 7:
                    problems.append(f"{args.results}: unparsed line '{text.strip()[:80]}'")
                    continue
                rows[(fields[0], fields[1])] = fields
    data_files = []
    counts = collections.Counter()
    for test in tests:
        row = rows.get((test.name, str(test.seed)))
        if row is None:
            problems.append(f"test {test.name} seed {test.seed} did not run")
            counts["missing"] += 1
            continue
        status, workdir, reason = row[2], row[4], row[6]
        counts[status] += 1
        data = os.path.join(workdir, "coverage.dat")
        if status == "fail":
            problems.append(f"test {test.name} failed: {reason}")
        elif status == "known" and test.name not in known:
            problems.append(f"test {test.name} is reported as known failing but no list holds it")
        elif status == "known":
            print(f"coverage: known failing test {test.name}: {known[test.name].reason}")
        elif status != "pass":
            problems.append(f"test {test.name} has the unknown status '{status}'")
        if os.path.exists(data):
            data_files.append(data)
        elif status == "pass":
            problems.append(f"test {test.name} left no data file {data}")
        else:
            print(f"coverage: no data file from {test.name}")
    print(f"coverage: {len(tests)} tests listed, {counts['pass']} passed, {counts['fail']} failed, "
          f"{counts['known']} known failing, {counts['missing']} did not run")
    return data_files


def merge(data_files, merged, problems):
    if not data_files:
        problems.append("no coverage data to merge")
        return False
    os.makedirs(os.path.dirname(os.path.abspath(merged)), exist_ok=True)
    command = ["verilator_coverage", "--write", merged] + data_files
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        problems.append(f"verilator_coverage failed ({result.returncode}): {result.stderr.strip()[:400]}")
        return False
    print(f"coverage: merged {len(data_files)} data files into {merged}")
    return True


def excluded(entries, path, line):
    for entry in entries:
        if entry["file"] == path and entry["first"] <= line <= entry["last"]:
            return entry
    return None


def code_coverage(points, entries):
    """Return per-file line and branch states after the exclusions."""
    blocks = collections.defaultdict(int)
    spans = {}
    branches = collections.defaultdict(int)
    for point in points:
        if point.kind not in CODE_TYPES or shipped_unit(point.file) is None:
            continue
        key = (relative(point.file), point.line, point.column, point.comment, point.kind)
        blocks[key] += point.count
        spans.setdefault(key, point.lines)
        if point.kind == "branch":
            branches[key] += point.count

    # Line and branch points both list the lines they execute. A line is covered
    # when any point that lists it was hit.
    lines = collections.defaultdict(dict)
    excluded_lines = set()
    for key, count in blocks.items():
        for number in spans[key]:
            entry = excluded(entries, key[0], number)
            if entry:
                if (key[0], number) not in excluded_lines:
                    excluded_lines.add((key[0], number))
                    entry["lines"] += 1
                continue
            lines[key[0]][number] = lines[key[0]].get(number, False) or count > 0

    files = collections.defaultdict(lambda: {"lines": {}, "branches": []})
    for path, states in lines.items():
        files[path]["lines"] = states
    for key, count in branches.items():
        entry = excluded(entries, key[0], key[1])
        if entry:
            entry["branches"] += 1
            continue
        files[key[0]]["branches"].append((key[1], key[3], count > 0))
    return files


def percent(covered, total):
    return 100.0 * covered / total if total else 0.0


def hole_groups(files):
    """Uncovered lines and branches, grouped into ranges with no covered line between them."""
    groups = []
    for path, state in files.items():
        covered = sorted(number for number, hit in state["lines"].items() if hit)
        holes = [(number, "line") for number, hit in state["lines"].items() if not hit]
        holes += [(number, f"branch {comment}") for number, comment, hit in state["branches"] if not hit]
        holes.sort()
        current = None
        for number, what in holes:
            between = current and any(current["last"] < line < number for line in covered)
            if current is None or between:
                current = {"file": path, "first": number, "last": number, "lines": 0, "branches": 0}
                groups.append(current)
            current["last"] = max(current["last"], number)
            current["lines" if what == "line" else "branches"] += 1
    groups.sort(key=lambda group: (-(group["lines"] + group["branches"]), group["file"], group["first"]))
    return groups


def write_holes(path, units, total, groups, count, cover_results):
    with open(path, "w") as handle:
        handle.write("# Coverage holes\n\n")
        handle.write("Written by dv/coverage/report.py from the merged data of `make coverage`.\n\n")
        handle.write("| Unit | Lines | Line % | Branches | Branch % |\n|---|---|---|---|---|\n")
        for name, figures in sorted(units.items()) + [("total", total)]:
            handle.write(f"| {name} | {figures[0]}/{figures[1]} | {percent(figures[0], figures[1]):.1f} "
                         f"| {figures[2]}/{figures[3]} | {percent(figures[2], figures[3]):.1f} |\n")
        handle.write(f"\n## The {min(count, len(groups))} largest groups of uncovered lines and branches\n\n")
        handle.write("| File | Lines | Uncovered lines | Uncovered branches |\n|---|---|---|---|\n")
        for group in groups[:count]:
            span = f"{group['first']}-{group['last']}" if group["last"] != group["first"] else str(group["first"])
            handle.write(f"| {group['file']} | {span} | {group['lines']} | {group['branches']} |\n")
        handle.write("\n## Cover points not met\n\n| Name | Hits | Statements matched |\n|---|---|---|\n")
        for name, hits, matched in cover_results:
            if hits == 0 or matched != 1:
                handle.write(f"| {name} | {hits} | {matched} |\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--results", required=True, help="test results written by run_tests.py")
    parser.add_argument("--lists", default="dv/tests/regress/*.list")
    parser.add_argument("--known", default="dv/known_failing.list")
    parser.add_argument("--skip", default="", help="list of tests left out of the coverage run")
    parser.add_argument("--points", default="dv/coverage/cover_points.txt")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--merged", required=True, help="merged coverage data to write")
    parser.add_argument("--holes", default="", help="write the largest holes to this Markdown file")
    parser.add_argument("--hole-groups", type=int, default=40)
    parser.add_argument("--minimum", type=float, default=90.0, help="lowest line and branch percentage")
    args = parser.parse_args()

    problems = []

    # Check the tests and merge their data
    data_files = check_tests(args, problems)
    points = read_data(args.merged, problems) if merge(data_files, args.merged, problems) else []
    entries = read_exclusions(args.exclusions, problems)
    cover_points = read_cover_points(args.points, problems)

    # Count lines and branches per unit
    files = code_coverage(points, entries)
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path, state in files.items():
        figures = units[shipped_unit(path)]
        figures[0] += sum(1 for hit in state["lines"].values() if hit)
        figures[1] += len(state["lines"])
        figures[2] += sum(1 for _, _, hit in state["branches"] if hit)
        figures[3] += len(state["branches"])
    total = [sum(figures[index] for figures in units.values()) for index in range(4)]

    print(f"\n{'unit':<10} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for name, figures in sorted(units.items()) + [("total", total)]:
        print(f"{name:<10} {figures[0]:>6}/{figures[1]:<6} {percent(figures[0], figures[1]):>6.1f} "
              f"{figures[2]:>6}/{figures[3]:<6} {percent(figures[2], figures[3]):>6.1f}")

    # Report the exclusions
    excluded_lines = sum(entry["lines"] for entry in entries)
    excluded_branches = sum(entry["branches"] for entry in entries)
    print(f"\ncoverage: {len(entries)} exclusions took out {excluded_lines} lines and "
          f"{excluded_branches} branches")
    for entry in entries:
        if points and entry["lines"] + entry["branches"] == 0:
            problems.append(f"{entry['origin']}: exclusion matches no line or branch")

    # Report each cover point with its hits
    print(f"\ncoverage: {len(cover_points)} cover points")
    cover_results = []
    for name, description in cover_points:
        matches = [point for point in points if point.kind in COVER_TYPES and name in point.name]
        hits = sum(point.count for point in matches)
        print(f"  {name:<40} {hits:>9}  {description}")

        # One statement bound in several testbenches writes one entry per testbench
        statements = {(point.kind, point.file, point.line, point.comment, point.fields.get("bin", ""))
                      for point in matches}
        cover_results.append((name, hits, len(statements)))
        if not matches:
            problems.append(f"cover point {name} is absent from the data")
        elif len(statements) > 1:
            shown = ", ".join(point.name for point in matches[:4])
            problems.append(f"cover point {name} names {len(statements)} statements: {shown}")
        elif hits == 0:
            problems.append(f"cover point {name} was never hit")

    # Check the totals
    for label, covered, count in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
        if count == 0:
            problems.append(f"no {label} in the data")
        elif percent(covered, count) < args.minimum:
            problems.append(f"{label} {percent(covered, count):.1f}% is below {args.minimum:.0f}%")

    if args.holes:
        write_holes(args.holes, units, total, hole_groups(files), args.hole_groups, cover_results)
        print(f"coverage: holes written to {args.holes}")

    for problem in problems:
        print(f"FAIL coverage: {problem}")
    print("coverage: " + ("FAILED" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
