#!/usr/bin/env python3
"""Add one synthesized unit to the summary table of the synthesis runs."""

import re
import sys
from pathlib import Path


def fail(message):
    print(f"synth_table: ERROR: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def field(text, pattern, path):
    match = re.search(pattern, text, re.M)
    if not match:
        fail(f"no match for '{pattern}' in {path}")
    return match.group(1)


def unit_row(top, outdir):
    results = read(outdir / "results.txt")
    cells = int(field(results, r"^cells (\d+)", "results.txt"))
    registers = int(field(results, r"^registers (\d+)", "results.txt"))
    area = float(field(results, r"^area ([\d.]+)", "results.txt"))

    # Count macro instances from the flat cell usage
    usage = read(outdir / "cells.txt")
    macros = sum(int(count) for count, name in
                 re.findall(r"^\s*(\d+)\s+[\d.]+\s+(fake\S+)\s*$", usage, re.M))

    # Take the static slack and its endpoint from the path report
    endpoints = read(outdir / "endpoints.txt")
    match = re.search(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?", endpoints, re.M)
    if not match:
        fail(f"no endpoint in {outdir / 'endpoints.txt'}")
    static_slack = float(match.group(2))
    endpoint = match.group(1)
    startpoint = match.group(3) or "?"

    # Take the layout estimate from the synthesis log
    log = read(outdir / "synth.log")
    note = field(log, r"\[FLOW-040\] (.*)$", "synth.log")
    spare = re.search(r"met with (-?\d+) ps to spare", note)
    missed = re.search(r"missed by (\d+) ps", note)
    if spare:
        estimate = int(spare.group(1))
    elif missed:
        estimate = -int(missed.group(1))
    else:
        fail(f"unparsed estimate: {note}")

    return (top, cells, registers, macros, f"{area:.1f}", estimate,
            f"{static_slack:.1f}", startpoint, endpoint)


def main():
    if len(sys.argv) != 4:
        fail("usage: synth_table.py TOP OUTDIR TABLE_DIR")
    top, outdir, table_dir = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])
    row = unit_row(top, outdir)
    (outdir / "row.txt").write_text("\t".join(str(value) for value in row) + "\n")

    # Gather every unit row in the table folder, with the full top last
    rows = []
    for row_file in sorted(table_dir.glob("*/row.txt")):
        rows.append(row_file.read_text().rstrip("\n").split("\t"))
    rows.sort(key=lambda line: (line[0] == "ul_top", line[0]))
    header = ("Unit", "Cells", "Flops", "Macros", "Area um2", "Estimate ps",
              "Static ps", "Worst path from", "Worst path to")
    widths = [max(len(str(line[i])) for line in rows + [header]) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    for line in rows:
        lines.append("  ".join(str(v).ljust(w) for v, w in zip(line, widths)).rstrip())
    lines.append(rule)
    table = "\n".join(lines) + "\n"
    (table_dir / "summary.rst").write_text(table)
    print(f"synth_table: {table_dir / 'summary.rst'}")
    print(table, end="")


if __name__ == "__main__":
    main()
