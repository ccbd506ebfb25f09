#!/usr/bin/env python3
"""Apply each enabled row of the mutant table to a copy of the RTL and run its test there."""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

from rows import locate, read_table

COPY = ["rtl", "dv", "include", "tools", "Makefile"]
WAIVER_LIMIT = 2
COMMON_SOURCES = ["rtl/pkg/ul_pkg.sv", "rtl/if/*.sv", "rtl/lib/*.sv", "rtl/lib/macros/*.sv"]
WRAPPERS = "dv/mutants/wrappers"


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


def unit_sources(root, unit, top):
    """List the package, interfaces, library and unit sources of a tree, as absolute paths.

    A top with interface ports is read through a flat wrapper of its own, kept in the
    wrapper folder under the name of the wrapper module.
    """
    sources = []
    for pattern in COMMON_SOURCES:
        sources += sorted(glob.glob(os.path.join(root, pattern)))
    with open(os.path.join(root, "rtl", unit, f"{unit}.f")) as handle:
        for line in handle:
            word = line.split("//", 1)[0].strip()
            if word:
                sources.append(os.path.join(root, word))
    wrapper = os.path.join(root, WRAPPERS, f"{top}.sv")
    if os.path.exists(wrapper):
        sources.append(wrapper)
    return sources


def run_group(command, cwd, timeout, log_path):
    """Run a command in its own process group with its output in a log, and end the whole
    group at a time-out; return the result and the CPU seconds of the command and all
    that it waited for."""
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        expired = threading.Event()

        def stop():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, stop)
        timer.start()
        try:
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
    seconds = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        error = subprocess.TimeoutExpired(command, timeout)
        error.cpu = seconds
        raise error
    with open(log_path, errors="replace") as log:
        output = log.read()
    process.returncode = os.waitstatus_to_exitcode(status)
    result = subprocess.CompletedProcess(command, process.returncode, output, "")
    return result, seconds


def prove_equivalent(row, top, workdir, args):
    """Check the mutated module against the original with eqy; return (outcome, reason, CPU s)."""
    number, unit = row[0], row[1]
    proof = os.path.join(workdir, "eqy")
    os.makedirs(proof, exist_ok=True)
    # Read every module that the fault leaves untouched as a black box, which both sides
    # share, so that the check covers the mutated module alone. Mapping the memory models
    # to flops left eqy's partition step running for over ten minutes on ul_txbuf.
    modules = {}
    for path in unit_sources(os.getcwd(), unit, top):
        with open(path) as handle:
            for module in re.findall(r"^\s*module\s+(\w+)", handle.read(), re.MULTILINE):
                modules[module] = os.path.relpath(path)
    wrapper = os.path.join(WRAPPERS, f"{top}.sv")
    read = {top}
    if os.path.exists(wrapper):
        with open(wrapper) as handle:
            read |= set(re.findall(r"\w+", handle.read())) & set(modules)

    # A black box above the fault would hide it, so the fault must lie in what the top reads
    if not any(modules.get(module) == row[2] for module in read):
        return "error", f"{top} does not read {row[2]} directly", 0.0
    boxes = " ".join(f"--blackboxed-module {module}" for module, path in sorted(modules.items())
                     if module not in read and path != row[2])
    # Read a constant index past an array end as a warning, which the simulator accepts, so that a
    # fault that adds a generate iteration can be checked. The shipped sources pass lint with
    # this check as an error, so it changes nothing on the gold side. Arrays are read as
    # registers and not as memories, because a memory write past the end wraps onto entry 0,
    # where the language drops it.
    sections = []
    for name, root in (("gold", os.getcwd()), ("gate", workdir)):
        files = " ".join(unit_sources(root, unit, top))
        # Match flops by name and compare their next-state logic
        sections.append(f"[{name}]\nplugin -i slang\n"
                        f"read_slang -I {root}/include {files} --top {top} {boxes} "
                        f"-Wno-error=index-oob --no-implicit-memories\n"
                        f"prep -top {top}\nflatten\nmemory_map\ndffunmap\nopt_clean -purge\n")
    # Prove each bit group of a matched net in one partition, since every partition costs a
    # second of start-up in the prover. The sat strategy is not used: its initial state
    # constraints cannot be met by a partition that holds a flop, so it passed such partitions
    # without a proof, faults in next-state logic among them. Induction over one step is
    # tried first, and a partition that it leaves undecided is tried again over five.
    strategies = ("[collect *]\njoin *\n\n"
                  "[strategy induction]\nuse sby\nengine smtbmc yices\ndepth 1\n\n"
                  "[strategy deeper]\nuse sby\nengine smtbmc yices\ndepth 5\n")
    config = os.path.join(proof, f"row{number}.eqy")
    with open(config, "w") as handle:
        handle.write("\n".join(sections) + "\n" + strategies)
    log_path = os.path.join(proof, "eqy.log")
    try:
        result, cpu = run_group(["eqy", "-f", "-j", str(args.eqy_jobs), config], proof, args.timeout,
                                log_path)
    except FileNotFoundError:
        return "error", "eqy is not installed", 0.0
    except subprocess.TimeoutExpired as error:
        return "error", f"eqy wall-clock time-out after {args.timeout} s", error.cpu
    if (result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
            and "DONE (PASS, rc=0)" in result.stdout):
        return "equivalent", f"eqy proved {top} equivalent ({cpu:.0f} CPU s)", cpu
    return "survived", (f"eqy did not prove {top} equivalent (exit {result.returncode}), "
                        f"see {log_path}"), cpu


def run_row(row, args):
    """Run one row; return it, its outcome and reason, and the CPU seconds of each part."""
    number, unit, path, line, old, new, test = row
    cpu = {}
    workdir = os.path.abspath(os.path.join(args.build, number))
    start = time.thread_time()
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
    cpu["copy"] = time.thread_time() - start
    if old == new:
        return row, "error", "new text is the same as the old text", cpu
    try:
        index = locate(lines, line, old)
    except LookupError as error:
        return row, "error", f"line not found: {error}", cpu
    lines[index] = new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))

    # A row listed as equivalent is proved so instead of simulated
    if number in args.equivalent:
        outcome, reason, cpu["proof"] = prove_equivalent(row, args.equivalent[number][0], workdir,
                                                         args)
        return row, outcome, reason, cpu

    command = [sys.executable, "dv/run_tests.py", "--sim-cmd", args.sim_cmd, "--sim-name",
               "mutant", "--test", test, "--jobs", "1", "--timeout", str(args.timeout),
               "--build", "build/test"]
    try:
        result, cpu["test"] = run_group(command, workdir, args.timeout + 60,
                                        os.path.join(workdir, "run.log"))
    except subprocess.TimeoutExpired as error:
        cpu["test"] = error.cpu
        return row, "error", "wall-clock time-out of the test runner, which is no kill", cpu
    output = result.stdout

    # Only a test that built and ended on its own counts as a kill
    failures = [text for text in output.splitlines() if text.startswith("FAIL ")]
    if "no test named" in output:
        return row, "error", f"no test named {test}", cpu
    if any(": did not build" in text for text in failures):
        return row, "error", "the mutated copy did not build", cpu
    if any(": time-out after" in text for text in failures):
        return row, "error", "wall-clock time-out, which is no kill", cpu
    if result.returncode == 0:
        return row, "survived", "test passed", cpu
    if not any(text.startswith(f"FAIL {test}") for text in failures):
        return row, "error", f"test runner failed without a test result (exit {result.returncode})", cpu
    return row, "killed", f"test failed ({cpu['test']:.0f} CPU s)", cpu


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
    parser.add_argument("--rows", default="", help="run only these rows (comma separated)")
    parser.add_argument("--eqy-jobs", type=int, default=2, help="partitions eqy proves at once")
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
    rows = read_table(args.table)
    idle = sorted({row[1] for row in rows} - enabled)
    if idle:
        print(f"mutants: FAIL, rows of units {' '.join(idle)} are in the table but not enabled "
              f"in {args.enabled}", flush=True)
        return 1
    if args.rows:
        chosen = args.rows.split(",")
        missing = sorted(set(chosen) - {row[0] for row in rows}, key=int)
        if missing:
            print(f"mutants: FAIL, no rows {' '.join(missing)} in {args.table}", flush=True)
            return 1
        rows = [row for row in rows if row[0] in chosen]
    print(f"mutants: {len(rows)} rows for units {' '.join(sorted(enabled))}", flush=True)

    counts = {"killed": 0, "survived": 0, "equivalent": 0, "waived": 0, "error": 0}
    spent = {"copy": [], "proof": [], "test": []}
    # Start the proofs first, because they take the longest
    ordered = ([row for row in rows if row[0] in args.equivalent]
               + [row for row in rows if row[0] not in args.equivalent])
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for future in concurrent.futures.as_completed([pool.submit(run_row, row, args)
                                                       for row in ordered]):
            row, outcome, reason, cpu = future.result()
            if outcome == "survived" and row[0] in waived:
                outcome = "waived"
                reason = f"{reason}; waived: {waived[row[0]][0]}"
            counts[outcome] += 1
            for part, seconds in cpu.items():
                spent[part].append(seconds)
            print(f"{outcome.upper()} row {row[0]} {row[2]}:{row[3]} test {row[6]}: {reason}",
                  flush=True)

    print("mutants: CPU s in " + ", ".join(f"{part} {sum(values):.0f} ({len(values)} rows)"
                                           for part, values in spent.items()), flush=True)
    print(f"mutants: {counts['killed']} killed, {counts['equivalent']} proved equivalent, "
          f"{counts['waived']} waived, {counts['survived']} survived, {counts['error']} not run",
          flush=True)
    if counts["error"]:
        print(f"mutants: FAIL, {counts['error']} rows could not be run, see ERROR lines above",
              flush=True)
    if len(waived) > WAIVER_LIMIT:
        print(f"mutants: FAIL, {len(waived)} rows waived in {args.waived}, "
              f"at most {WAIVER_LIMIT} allowed", flush=True)
        return 1
    return 0 if counts["survived"] == 0 and counts["error"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
