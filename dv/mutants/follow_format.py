#!/usr/bin/env python3
"""Move the mutant rows onto the formatted text of their lines after a reformatting.

Run it after the formatter has rewritten the sources and before the commit. For each row the
line is found again by its old text near where the line now lies, and the line number, old
text and new text are rewritten to the formatted line, with the same fault applied to it.
Rows are never dropped, added or renumbered, and any row that cannot be followed stops the
update with the table unchanged.
"""

import argparse
import difflib
import re
import subprocess
import sys

from rows import locate, read_table, write_table


def bare(text):
    return re.sub(r"\s+", "", text)


def before_text(revision, path):
    result = subprocess.run(["git", "show", f"{revision}:{path}"], capture_output=True, text=True)
    if result.returncode != 0:
        raise LookupError(f"{path} is not in {revision}")
    return result.stdout.split("\n")


def moved_line(before, after, line):
    """Map a 1-based line of the old file to the new file through a diff of the bare lines."""
    matcher = difflib.SequenceMatcher(None, [bare(text) for text in before],
                                      [bare(text) for text in after], autojunk=False)
    index = int(line) - 1
    for old_start, new_start, size in matcher.get_matching_blocks():
        if old_start <= index < old_start + size:
            return str(new_start + index - old_start + 1)
    # A line the diff does not pair keeps its offset from the nearest block above it
    offset = 0
    for old_start, new_start, size in matcher.get_matching_blocks():
        if old_start + size <= index:
            offset = new_start - old_start
    return str(index + offset + 1)


def refault(old, new, formatted):
    """Apply the change from old to new to the formatted form of old."""
    start = 0
    while start < min(len(old), len(new)) and old[start] == new[start]:
        start += 1
    end = 0
    while (end < min(len(old), len(new)) - start
           and old[len(old) - 1 - end] == new[len(new) - 1 - end]):
        end += 1
    removed = old[start:len(old) - end]
    added = new[start:len(new) - end]

    # Find the same characters in the formatted line by counting non-blank characters
    skip = len(bare(old[:start]))
    span = len(bare(removed))
    marks = [number for number, char in enumerate(formatted) if not char.isspace()]
    if span:
        first = marks[skip]
        last = marks[skip + span - 1] + 1
    else:
        first = last = marks[skip - 1] + 1 if skip else 0
    result = formatted[:first] + added.strip() if span else formatted[:first] + added
    result += formatted[last:]
    if bare(result) != bare(new):
        raise ValueError(f"the fault does not carry over to the formatted line: {result!r}")
    return result


def check(table):
    rows = read_table(table)
    wrong = 0
    for number, _, path, line, old, new, _ in rows:
        with open(path) as handle:
            lines = handle.read().split("\n")
        index = int(line) - 1
        if not 0 <= index < len(lines) or lines[index] != old or old == new:
            print(f"ERROR row {number} {path}:{line}: old text is not at its line", flush=True)
            wrong += 1
    print(f"follow: {len(rows) - wrong} of {len(rows)} rows have their old text at their line",
          flush=True)
    return 1 if wrong else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--before", default="HEAD",
                        help="git revision that holds the sources before formatting")
    parser.add_argument("--check", action="store_true",
                        help="change nothing and fail on any row whose old text is not at its line")
    args = parser.parse_args()
    if args.check:
        return check(args.table)

    with open(args.table) as handle:
        header = "".join(line for line in handle if line.startswith("#"))
    rows = read_table(args.table)
    print(f"follow: {len(rows)} rows in {args.table}, sources before formatting from {args.before}",
          flush=True)

    updated, failures, moved = [], 0, 0
    for row in rows:
        number, unit, path, line, old, new, test = row
        try:
            before = before_text(args.before, path)
            with open(path) as handle:
                after = handle.read().split("\n")
            anchor = moved_line(before, after, line)
            index = locate(after, anchor, old, loose=True)
            formatted = after[index]
            mutated = refault(old, new, formatted)
        except (LookupError, ValueError, IndexError, OSError) as error:
            print(f"ERROR row {number} {path}:{line}: {error}", flush=True)
            failures += 1
            updated.append(row)
            continue
        if str(index + 1) != line or formatted != old:
            moved += 1
            print(f"row {number} {path}: line {line} -> {index + 1}"
                  f"{', text reformatted' if formatted != old else ''}", flush=True)
        updated.append([number, unit, path, str(index + 1), formatted, mutated, test])

    if failures:
        print(f"follow: FAIL, {failures} rows could not be followed, table left unchanged",
              flush=True)
        return 1
    write_table(args.table, header, updated)
    print(f"follow: {len(updated)} rows kept, {moved} moved or reformatted", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
