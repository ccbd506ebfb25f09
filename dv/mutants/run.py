#!/usr/bin/env python3
"""Apply each enabled row of the mutant table to a copy of the RTL and run its test there."""

import argparse
import concurrent.futures
import glob
import os
import shutil
import subprocess
import sys

COPY = ["rtl", "dv", "include", "tools", "Makefile"]
BUILD_FAILED = 3
WAIVER_LIMIT = 2
COMMON_SOURCES = ["rtl/pkg/ul_pkg.sv", "rtl/if/*.sv", "rtl/lib/*.sv", "rtl/lib/macros/*.sv"]


def read_table(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 7:
                raise SystemExit(f"{path}:{number}: expected 7 fields, found {len(fields)}")
            rows.append(fields)
    return rows


def read_notes(path, fields):
    """Read a row-keyed side table (waivers or equivalence proofs)."""
    notes = {}
    if not os.path.exists(path):
        return notes
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            parts = line.rstrip("\n").split("\t")
            if len(parts) != fields or not parts[0].isdigit() or not parts[-1].strip():
                raise SystemExit(f"{path}:{number}: expected {fields} fields ending in a reason")
            notes[parts[0]] = parts[1:]
    return notes


def unit_sources(root, unit):
    """List the package, interfaces, library and unit sources of a tree, as absolute paths."""
    sources = []
    for pattern in COMMON_SOURCES:
        sources += sorted(glob.glob(os.path.join(root, pattern)))
    with open(os.path.join(root, "rtl", unit, f"{unit}.f")) as handle:
        for line in handle:
            word = line.split("//", 1)[0].strip()
            if word:
                sources.append(os.path.join(root, word))
    return sources


def prove_equivalent(row, top, workdir, args):
    """Check the mutated module against the original with eqy; return (passed, reason)."""
    number, unit = row[0], row[1]
    proof = os.path.join(workdir, "eqy")
    os.makedirs(proof, exist_ok=True)
    sections = []
    for name, root in (("gold", os.getcwd()), ("gate", workdir)):
        files = " ".join(unit_sources(root, unit))
        # Match flops by name and compare their next-state logic
        sections.append(f"[{name}]\nplugin -i slang\n"
                        f"read_slang -I {root}/include {files} --top {top}\n"
                        f"prep -top {top}\nflatten\nmemory_map\ndffunmap\nopt_clean\n")
    config = os.path.join(proof, f"row{number}.eqy")
    with open(config, "w") as handle:
        handle.write("\n".join(sections) + "\n[strategy sat]\nuse sat\ndepth 5\n")
    try:
        result = subprocess.run(["eqy", "-f", config], cwd=proof, capture_output=True, text=True,
                                timeout=args.timeout)
    except FileNotFoundError:
        return False, "eqy is not installed"
    except subprocess.TimeoutExpired:
        return False, "eqy time-out"
    with open(os.path.join(proof, "eqy.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return True, f"eqy proved {top} equivalent"
    return False, f"eqy did not prove {top} equivalent (exit {result.returncode})"


def run_row(row, args):
    number, unit, path, line, old, new, test = row
    workdir = os.path.abspath(os.path.join(args.build, number))
    if os.path.exists(workdir):
        shutil.rmtree(workdir)
    os.makedirs(workdir)
    for item in COPY:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(workdir, item))
        else:
            shutil.copy(item, workdir)

    # Apply the fault to the copy
    target = os.path.join(workdir, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = int(line) - 1
    if index >= len(lines) or lines[index] != old:
        # Follow the line when edits above it moved it, as long as its text is unique
        matches = [number for number, text in enumerate(lines) if text == old]
        if len(matches) != 1:
            return row, "error", "line is gone or changed"
        index = matches[0]
    lines[index] = new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))

    # A row listed as equivalent is proved so instead of simulated
    if number in args.equivalent:
        proved, reason = prove_equivalent(row, args.equivalent[number][0], workdir, args)
        return row, "equivalent" if proved else "survived", reason

    command = [sys.executable, "dv/run_tests.py", "--sim-cmd", args.sim_cmd, "--sim-name",
               "mutant", "--test", test, "--jobs", "1", "--timeout", str(args.timeout),
               "--build", "build/test"]
    try:
        result = subprocess.run(command, cwd=workdir, capture_output=True, text=True,
                                timeout=args.timeout + 60)
    except subprocess.TimeoutExpired:
        return row, "survived", "wall-clock time-out"
    output = result.stdout + result.stderr
    with open(os.path.join(workdir, "run.log"), "w") as handle:
        handle.write(output)
    if result.returncode == 0:
        return row, "survived", "test passed"
    if "did not build" in output:
        return row, "error", "did not build"
    if "time-out" in output:
        return row, "survived", "time-out"
    if "no test named" in output:
        return row, "error", f"no test named {test}"
    return row, "killed", "test failed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim-cmd", required=True)
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled_units.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--waived", default="dv/mutants/waived.tsv")
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.tsv")
    args = parser.parse_args()
    waived = read_notes(args.waived, 2)
    args.equivalent = read_notes(args.equivalent, 3)

    with open(args.enabled) as handle:
        enabled = {word for line in handle for word in line.split("#", 1)[0].split()}
    if not enabled:
        print("mutants: no unit is enabled in", args.enabled)
        return 0
    if not os.path.exists(args.table):
        print(f"mutants: FAIL, {args.table} is missing")
        return 1
    rows = [row for row in read_table(args.table) if row[1] in enabled]
    print(f"mutants: {len(rows)} rows for units {' '.join(sorted(enabled))}", flush=True)

    counts = {"killed": 0, "survived": 0, "equivalent": 0, "waived": 0, "error": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for future in concurrent.futures.as_completed([pool.submit(run_row, row, args)
                                                       for row in rows]):
            row, outcome, reason = future.result()
            if outcome == "survived" and row[0] in waived:
                outcome = "waived"
                reason = f"{reason}; waived: {waived[row[0]][0]}"
            counts[outcome] += 1
            print(f"{outcome.upper()} row {row[0]} {row[2]}:{row[3]} test {row[6]}: {reason}",
                  flush=True)

    print(f"mutants: {counts['killed']} killed, {counts['equivalent']} proved equivalent, "
          f"{counts['waived']} waived, {counts['survived']} survived, {counts['error']} not run",
          flush=True)
    if len(waived) > WAIVER_LIMIT:
        print(f"mutants: FAIL, {len(waived)} rows waived in {args.waived}, "
              f"at most {WAIVER_LIMIT} allowed", flush=True)
        return 1
    return 0 if counts["survived"] == 0 and counts["error"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
