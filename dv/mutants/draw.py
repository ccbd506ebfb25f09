#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table.

Run by hand. Without --files the lines are drawn across the units' file lists. With --files
they are drawn over the files named there, one a line, each optionally followed by its unit
(needed for a file outside rtl/<unit>/) and the test that should catch its rows. Rows already
in the table are kept as they are, new rows take the numbers after the highest one, and a line
that is already in the table is never drawn again.
"""

import argparse
import os
import random
import re
import subprocess
import sys

UNITS = ["csr", "phc", "txdma", "txbuf", "txsched", "secy_tx", "gcm", "txmac", "rxmac",
         "secy_rx", "rxdma"]

# Fixed operator list: pattern, replacement, description
OPERATORS = [
    (r"==", "!=", "equal to not equal"),
    (r"!=", "==", "not equal to equal"),
    (r"&&", "||", "and to or"),
    (r"\|\|", "&&", "or to and"),
    (r"(?<![<>=!])>=", ">", "at least to above"),
    (r"(?<![<>=-])>(?![>=])", ">=", "above to at least"),
    (r"(?<![<>=])<(?![<=])", "<=", "below to at most"),
    (r"(?<=[\w\)\]] )\+ ", "- ", "plus to minus"),
    (r"(?<=[\w\)\]] )- ", "+ ", "minus to plus"),
    (r"1'b1", "1'b0", "one to zero"),
    (r"1'b0", "1'b1", "zero to one"),
    (r"!(?=[\w\(])", "", "drop negation"),
    (r"~(?=[\w\(])", "", "drop inversion"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|last|busy|full|empty|enable|en|start|done|grant|stall)\b"
    r"|_valid|_ready|_state|_en\b|_last|_busy|_full|_empty|_done|_grant")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|localparam|parameter|typedef|input|"
                  r"output|logic|bit|int|genvar|end|begin|else\s*begin\s*$|\)|\(|package|"
                  r"endpackage|function|endfunction|return|assert|a_\w+\s*:)")


def unit_sources(unit):
    """RTL files of a unit from its file list, without checkers or packages."""
    listing = os.path.join("rtl", unit, f"{unit}.f")
    files = []
    if not os.path.exists(listing):
        return files
    with open(listing) as handle:
        for word in handle.read().split():
            if word.endswith(".sv") and "/chk/" not in word and not word.endswith("_pkg.sv"):
                files.append(word)
    return files


def read_file_list(path):
    """Read the --files list as (file, unit, test) entries; unit and test may be None."""
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) > 3:
                raise SystemExit(f"{path}:{number}: expected a file, a unit and a test at most")
            source = words[0]
            unit = words[1] if len(words) > 1 else None
            if unit is None:
                parts = source.split("/")
                if len(parts) > 2 and parts[0] == "rtl" and parts[1] in UNITS:
                    unit = parts[1]
                else:
                    raise SystemExit(f"{path}:{number}: give the unit of {source}")
            if unit not in UNITS:
                raise SystemExit(f"{path}:{number}: {unit} is not a unit")
            if not os.path.exists(source):
                raise SystemExit(f"{path}:{number}: {source} does not exist")
            entries.append((source, unit, words[2] if len(words) > 2 else None))
    if not entries:
        raise SystemExit(f"{path}: no files to draw from")
    return entries


def candidates(unit, paths=None):
    control, data = [], []
    for path in paths if paths is not None else unit_sources(unit):
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                # Leave out a line with a tab, which the table cannot hold
                if "\t" in text:
                    continue
                code = text.split("//", 1)[0].rstrip()
                if not code.strip() or SKIP.match(code):
                    continue
                if not any(re.search(pattern, code) for pattern, _, _ in OPERATORS):
                    continue
                entry = f"{unit}\t{path}\t{number}"
                (control if CONTROL_WORDS.search(code) else data).append(entry)
    return control, data


def shuf(lines, count):
    if not lines:
        return []
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def default_test(unit):
    listing = os.path.join("dv", "tests", "regress", f"{unit}.list")
    if os.path.exists(listing):
        with open(listing) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if fields:
                    return fields[0]
    return "none"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--files", help="draw only over the files listed in this file")
    args = parser.parse_args()

    rows = []
    taken = set()
    if os.path.exists(args.table):
        with open(args.table) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                rows.append(fields)
                taken.add((fields[2], fields[3]))

    if args.files:
        entries = read_file_list(args.files)
        groups = [(unit, [source]) for source, unit, _ in entries]
        tests = {source: test for source, _, test in entries if test}
    else:
        groups = [(unit, None) for unit in UNITS]
        tests = {}

    control, data = [], []
    for unit, paths in groups:
        unit_control, unit_data = candidates(unit, paths)
        control += [entry for entry in unit_control if tuple(entry.split("\t")[1:]) not in taken]
        data += [entry for entry in unit_data if tuple(entry.split("\t")[1:]) not in taken]
    print(f"draw: {len(control)} control and {len(data)} data lines to draw from")

    half = args.count // 2
    drawn = shuf(control, half) + shuf(data, args.count - half)
    if len(drawn) < args.count:
        print(f"draw: only {len(drawn)} lines available", file=sys.stderr)
        return 1

    next_row = 1 + max((int(fields[0]) for fields in rows), default=0)
    new_rows = []
    for entry in drawn:
        unit, path, number = entry.split("\t")
        with open(path) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        code = text.split("//", 1)[0]
        usable = [(pattern, replacement, name) for pattern, replacement, name in OPERATORS
                  if re.search(pattern, code)]
        pattern, replacement, name = random.choice(usable)
        mutated = re.sub(pattern, replacement, code, count=1) + text[len(code):]
        test = tests.get(path) or default_test(unit)
        new_rows.append([str(next_row), unit, path, number, text, mutated, test])
        print(f"draw: row {next_row} {path}:{number} ({name})")
        next_row += 1

    exists = os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if not exists:
            handle.write("# row\tunit\tfile\tline\told text\tnew text\ttest\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"draw: {len(new_rows)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
