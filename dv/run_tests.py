#!/usr/bin/env python3
"""Regression runner: reads dv/tests/regress/*.list and runs each line on the simulator."""

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import signal
import statistics
import subprocess
import sys
import threading
import time

BUILD_FAILED = 3
FOUR_STATE = "+four_state"
MODULE_RE = re.compile(r"^\s*module\s+(?:automatic\s+|static\s+)?([A-Za-z_]\w*)", re.M)
# Lines of a log that report a failed check, an assertion or a run-time error
ERROR_LINE = re.compile(r"\b(error|fatal)\b", re.IGNORECASE)
# Verilator stops a run at its first error with this line
STOP_LINE = r"Verilog \$stop"


class Test:
    def __init__(self, name, filelist, top, seed, plusargs, origin):
        self.name = name
        self.filelist = filelist
        self.top = top
        self.seed = seed
        self.plusargs = plusargs
        self.origin = origin


def read_lists(paths):
    """Return the tests and the lines that could not be parsed."""
    tests = []
    errors = []
    for path in paths:
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                text = line.split("#", 1)[0].strip()
                if not text:
                    continue
                fields = shlex.split(text)
                origin = f"{path}:{number}"
                if len(fields) < 4 or not fields[3].isdigit():
                    errors.append(f"{origin}: cannot parse '{line.rstrip()}'")
                    continue
                bad = [word for word in fields[4:] if not word.startswith("+")]
                if bad:
                    errors.append(f"{origin}: not a plusarg: {' '.join(bad)}")
                    continue
                tests.append(Test(fields[0], fields[1], fields[2], int(fields[3]), fields[4:], origin))
    return tests, errors


def read_reasons(path):
    """Read a list of NAME REASON lines, such as the skip list."""
    reasons = {}
    with open(path) as handle:
        for line in handle:
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            name, _, reason = text.partition(" ")
            reasons[name] = reason.strip() or "no reason given"
    return reasons


class KnownMiss:
    def __init__(self, name, pattern, reason, origin):
        self.name = name
        self.pattern = pattern
        self.reason = reason
        self.origin = origin


def read_known(paths):
    """Read one known-failing list, or several separated by commas; each must exist.

    A line is NAME "PATTERN" REASON. PATTERN is a Python regular expression without a double
    quote, searched for in the error lines of the test's log. Return the entries by name and
    the lines that could not be parsed.
    """
    known = {}
    errors = []
    for path in paths.split(","):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                text = line.strip()
                if not text or text.startswith("#"):
                    continue
                origin = f"{path}:{number}"
                name, _, rest = text.partition(" ")
                rest = rest.strip()
                end = rest.find('"', 1)
                if not rest.startswith('"') or end < 0:
                    errors.append(f'{origin}: expected NAME "PATTERN" REASON')
                    continue
                reason = rest[end + 1:].strip()
                if not reason:
                    errors.append(f"{origin}: no reason given")
                    continue
                try:
                    pattern = re.compile(rest[1:end])
                except re.error as error:
                    errors.append(f"{origin}: bad pattern: {error}")
                    continue
                # A pattern that matches anything, or the closing line, would waive every failure
                if pattern.search("") or pattern.search(f"TEST FAILED {name}"):
                    errors.append(f"{origin}: the pattern matches an empty or a closing line")
                    continue
                known[name] = KnownMiss(name, pattern, reason, origin)
    return known, errors


def known_miss(entry, code, log_lines):
    """Say why a failed run is not exactly the listed miss, or return an empty text.

    Every error line of the log must match the entry's pattern or close the run, at least
    one must match, the last must close the run, and the run must end with exit code 1.
    """
    if code != 1:
        return "exit code " + ("none" if code is None else str(code))
    closing = re.compile(rf"(TEST FAILED {re.escape(entry.name)}|{STOP_LINE})$")
    matched = 0
    last = ""
    for line in log_lines:
        text = " ".join(line.split())
        if not ERROR_LINE.search(text):
            continue
        last = text
        if entry.pattern.search(text):
            matched += 1
        elif not closing.search(text):
            return f"other error: {text[:200]}"
    if matched == 0:
        return "no error line matches the pattern"
    if not closing.search(last):
        return f"the run did not close after its last error: {last[:200]}"
    return ""


def logged_miss(entry, code, log_path):
    """Check a failed run's log against its known-failing entry, as known_miss does."""
    try:
        with open(log_path, errors="replace") as log:
            lines = log.read().splitlines()
    except OSError as error:
        return f"no log: {error}"
    return known_miss(entry, code, lines)


def leave_out(tests, path):
    """Drop the tests named in a skip list, and name each one that no list holds."""
    skip = read_reasons(path)
    listed = {test.name for test in tests}
    errors = [f"{path}: no test named {name}" for name in skip if name not in listed]
    return [test for test in tests if test.name not in skip], errors, len(skip)


def expand_filelist(path, seen=None):
    """List the source files named by a file list, following -f and -F."""
    seen = set() if seen is None else seen
    files = []
    if path in seen:
        return files
    seen.add(path)
    with open(path) as handle:
        words = shlex.split(handle.read(), comments=False)
    words = [word for word in words if not word.startswith("//")]
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            target = words[index + 1]
            if word == "-F":
                target = os.path.join(os.path.dirname(path), target)
            files += expand_filelist(target, seen)
            index += 2
            continue
        if not word.startswith(("-", "+")):
            files.append(word)
        index += 1
    return files


def design_modules(filelist):
    """Modules of the design (files under rtl/ but not checkers) for the random start state."""
    modules = []
    for path in expand_filelist(filelist):
        norm = os.path.normpath(path)
        if not norm.startswith("rtl" + os.sep) or os.sep + "chk" + os.sep in norm:
            continue
        with open(norm) as handle:
            modules += MODULE_RE.findall(handle.read())
    return sorted(set(modules))


def source_bytes(filelist):
    total = 0
    for path in expand_filelist(filelist):
        if os.path.exists(path):
            total += os.path.getsize(path)
    return total


def descendants(pid):
    """Ids of the processes below one process, read from /proc."""
    children = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                parent = int(handle.read().rsplit(")", 1)[1].split()[1])
        except (OSError, IndexError, ValueError):
            continue
        children.setdefault(parent, []).append(int(entry))
    found = []
    pending = [pid]
    while pending:
        for child in children.get(pending.pop(), []):
            found.append(child)
            pending.append(child)
    return found


def run_measured(command, log, env, timeout):
    """Run a command and return its exit code, or None on a time-out, and its CPU seconds."""
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=env)
    expired = threading.Event()

    # Signal the process by its id, since Popen.kill() would poll and could reap it
    # before wait4 reads its usage. Kill what it started too, because a simulator
    # under a wrapper script would otherwise run on after the wrapper to its own end.
    def stop():
        expired.set()
        for pid in descendants(process.pid) + [process.pid]:
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

    timer = threading.Timer(timeout, stop) if timeout else None
    if timer:
        timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        if timer:
            timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), cpu


def read_durations(path, key):
    """CPU seconds per test name from a file of NAME KEY SECONDS lines.

    The key names the kind of run (sim for the event simulator, cov for the coverage
    builds). A test with no line of this key takes the other kind's figure, which is
    good enough for the order.
    """
    own = {}
    other = {}
    if not path or not os.path.exists(path):
        return own
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            fields = text.split("#", 1)[0].split()
            if not fields:
                continue
            try:
                seconds = float(fields[2]) if len(fields) == 3 else None
            except ValueError:
                seconds = None
            if seconds is None:
                print(f"regression: {path}:{number}: unparsed line ignored for the order", flush=True)
                continue
            (own if fields[1] == key else other)[fields[0]] = seconds
    return {**other, **own}


def save_durations(path, key, results):
    """Write the CPU seconds of the tests that ran into the durations file, keeping the others."""
    rows = {}
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                fields = text.split("#", 1)[0].split()
                if len(fields) == 3:
                    rows[(fields[0], fields[1])] = fields[2]
    for row in results:
        if row[2] in ("pass", "known"):
            rows[(row[0], key)] = row[7]
    with open(path, "w") as handle:
        handle.write("# Generated by dv/run_tests.py --save-durations: do not edit by hand.\n")
        handle.write("# CPU seconds of each test, used only to start the longest tests first.\n")
        handle.write("# Columns: test name, kind of run (sim or cov), CPU seconds.\n")
        for (name, kind), seconds in sorted(rows.items()):
            handle.write(f"{name} {kind} {seconds}\n")


def longest_first(tests, durations):
    """Order the tests by their recorded time, longest first.

    A test with no record takes the median of its testbench's recorded tests, so that a
    new test of a slow testbench still starts early.
    """
    bench_times = {}
    for test in tests:
        if test.name in durations:
            bench_times.setdefault((test.filelist, test.top), []).append(durations[test.name])

    def estimate(test):
        if test.name in durations:
            return durations[test.name]
        return statistics.median(bench_times.get((test.filelist, test.top), [0.0]))

    return sorted(tests, key=lambda test: -estimate(test))


def build_bench(filelist, top, jobs, args):
    """Build one testbench on the given jobs; return an error text, or an empty one."""
    start = time.time()
    workdir = os.path.join(args.build, args.sim_name, "build", top)
    os.makedirs(workdir, exist_ok=True)
    log_path = os.path.join(workdir, "log")
    env = dict(os.environ, SIM_BUILD_ONLY="1", SIM_BUILD_JOBS=str(jobs))
    command = shlex.split(args.sim_cmd) + [workdir, filelist, top, "1", ""]
    print(f"build: {top} ({filelist}) on {jobs} jobs", flush=True)
    with open(log_path, "w") as log:
        code, cpu = run_measured(command, log, env, 0)
    elapsed = time.time() - start
    if code != 0:
        print(f"build: FAIL {top} after {elapsed:.0f} s [{log_path}]", flush=True)
        return f"build failed with code {code} [{log_path}]"
    print(f"build: {top} ready in {elapsed:.0f} s, {cpu:.0f} CPU s", flush=True)
    return ""


def prebuild(tests, args):
    """Build every testbench before its tests start, and return the ones that failed.

    The large testbenches build one at a time on every job, then the small ones build
    side by side on one job each, so that no test waits for a build while holding a job.
    """
    benches = []
    for test in tests:
        key = (test.filelist, test.top)
        if key not in benches and os.path.exists(test.filelist):
            benches.append(key)
    large = [key for key in benches if source_bytes(key[0]) > args.large_bench]
    small = [key for key in benches if key not in large]
    failed = {}
    for filelist, top in large:
        error = build_bench(filelist, top, max(1, args.jobs), args)
        if error:
            failed[(filelist, top)] = error
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        errors = pool.map(lambda key: build_bench(key[0], key[1], 1, args), small)
        for key, error in zip(small, errors):
            if error:
                failed[key] = error
    return failed


def test_workdir(test, args):
    return os.path.join(args.build, args.sim_name, f"{test.name}_{test.seed}")


def run_one(test, args):
    """Run one test; return it, whether it passed, the reason if not, its wall and CPU seconds, its log
    and the exit code of the simulator (None when it did not end on its own)."""
    workdir = test_workdir(test, args)
    os.makedirs(workdir, exist_ok=True)
    log_path = os.path.join(workdir, "log")
    start = time.time()
    try:
        if not os.path.exists(test.filelist):
            return test, False, f"missing file list {test.filelist}", 0.0, 0.0, log_path, None
        duts = " ".join(design_modules(test.filelist))
        # Name no design module for a four-state run, which then starts at X
        if FOUR_STATE in test.plusargs:
            duts = ""
    except OSError as error:
        return test, False, f"cannot read file list: {error}", 0.0, 0.0, log_path, None
    command = shlex.split(args.sim_cmd) + [workdir, test.filelist, test.top, str(test.seed), duts] + test.plusargs \
        + [f"+test_name={test.name}"]
    env = dict(os.environ, SIM_BUILD_JOBS="1") if args.prebuild else None
    with open(log_path, "w") as log:
        try:
            code, cpu = run_measured(command, log, env, args.timeout)
        except OSError as error:
            return test, False, f"cannot start simulator: {error}", time.time() - start, 0.0, log_path, None
    elapsed = time.time() - start
    if code is None:
        return test, False, f"time-out after {args.timeout} s", elapsed, cpu, log_path, None
    with open(log_path, errors="replace") as log:
        lines = [line.rstrip("\n") for line in log]
    passed_line = f"TEST PASSED {test.name}"
    if code == BUILD_FAILED:
        return test, False, "did not build", elapsed, cpu, log_path, code
    if code != 0:
        return test, False, f"exit code {code}", elapsed, cpu, log_path, code
    if passed_line not in (line.strip() for line in lines):
        return test, False, f"no '{passed_line}' line", elapsed, cpu, log_path, code
    return test, True, "", elapsed, cpu, log_path, code


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim-cmd", required=True, help="simulator wrapper command")
    parser.add_argument("--sim-name", default="sim", help="name used for the build folder")
    parser.add_argument("--lists", default="dv/tests/regress/*.list")
    parser.add_argument("--known", default="dv/known_failing.list")
    parser.add_argument("--skip", default="", help="list of tests not to run, one a line with its reason")
    parser.add_argument("--test", default="", help="run only this test")
    parser.add_argument("--seed", default="", help="seed for --test")
    parser.add_argument("--first-per-testbench", action="store_true",
                        help="run only the first line of each testbench")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--prebuild", action="store_true",
                        help="build every testbench before the tests start")
    parser.add_argument("--large-bench", type=int, default=500000,
                        help="source bytes above which a testbench builds on every job")
    parser.add_argument("--results", default="", help="write one line per test to this file")
    parser.add_argument("--durations", default="dv/tests/durations.txt",
                        help="recorded CPU seconds per test, to start the longest tests first")
    parser.add_argument("--save-durations", action="store_true",
                        help="write this run's CPU seconds into the --durations file")
    parser.add_argument("--durations-key", default="sim", choices=["sim", "cov"],
                        help="kind of run that keys the --durations rows")
    args = parser.parse_args()

    lists = sorted(glob.glob(args.lists))
    tests, errors = read_lists(lists)
    known, known_errors = read_known(args.known)
    errors += known_errors
    print(f"regression: {len(tests)} tests in {len(lists)} lists, simulator {args.sim_name}", flush=True)

    names = {}
    for test in tests:
        if test.name in names:
            errors.append(f"{test.origin}: test name {test.name} also at {names[test.name]}")
        names.setdefault(test.name, test.origin)

    if args.skip:
        tests, skip_errors, skipped = leave_out(tests, args.skip)
        errors += skip_errors
        print(f"regression: {skipped} tests left out by {args.skip}", flush=True)

    if args.test:
        tests = [test for test in tests if test.name == args.test][:1]
        if not tests:
            errors.append(f"no test named {args.test}")
        elif args.seed:
            tests[0].seed = int(args.seed)
    elif args.first_per_testbench:
        firsts = {}
        for test in tests:
            firsts.setdefault((test.filelist, test.top), test)
        tests = list(firsts.values())
        print(f"regression: first line of each of {len(tests)} testbenches", flush=True)

    for error in errors:
        print(f"FAIL list: {error}", flush=True)

    failures = len(errors)
    known_failures = 0
    passes = 0
    results = []

    # Build the testbenches first, then start the longest tests first
    broken = prebuild(tests, args) if args.prebuild else {}
    runnable = [test for test in tests if (test.filelist, test.top) not in broken]
    runnable = longest_first(runnable, read_durations(args.durations, args.durations_key))
    outcomes = [(test, False, broken[(test.filelist, test.top)], 0.0, 0.0, "", BUILD_FAILED)
                for test in tests if (test.filelist, test.top) in broken]

    def finished():
        yield from outcomes
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = [pool.submit(run_one, test, args) for test in runnable]
            for future in concurrent.futures.as_completed(futures):
                yield future.result()

    total_cpu = 0.0
    for test, ok, reason, elapsed, cpu, log_path, code in finished():
        workdir = test_workdir(test, args)
        total_cpu += cpu
        label = f"{test.name} seed={test.seed} ({elapsed:.1f} s, {cpu:.1f} CPU s)"
        other = ""
        if not ok and test.name in known:
            other = logged_miss(known[test.name], code, log_path)
        if ok:
            passes += 1
            status = "pass"
            note = " (listed as known failing)" if test.name in known else ""
            print(f"PASS {label}{note}", flush=True)
        elif test.name in known and not other:
            known_failures += 1
            status = "known"
            print(f"FAIL {label}: {reason}, known failing: {known[test.name].reason} [{log_path}]",
                  flush=True)
        else:
            failures += 1
            status = "fail"
            if other:
                reason = f"{reason}, not the miss listed at {known[test.name].origin}: {other}"
            print(f"FAIL {label}: {reason} [{log_path}]", flush=True)
        results.append((test.name, test.seed, status, f"{elapsed:.1f}", workdir, test.origin, reason, f"{cpu:.1f}"))

    if args.results:
        os.makedirs(os.path.dirname(os.path.abspath(args.results)), exist_ok=True)
        with open(args.results, "w") as handle:
            for row in sorted(results):
                handle.write("\t".join(str(field) for field in row) + "\n")

    if args.save_durations:
        save_durations(args.durations, args.durations_key, results)
        print(f"regression: CPU seconds written to {args.durations}", flush=True)

    total = len(tests)
    print(f"regression: {total_cpu:.0f} CPU s in the tests", flush=True)
    print(f"summary: {passes} passed, {failures} failed, {known_failures} known failing, "
          f"{total} run", flush=True)
    if total == 0 and not errors:
        print("FAIL no tests to run", flush=True)
        return 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
