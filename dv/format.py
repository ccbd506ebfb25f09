#!/usr/bin/env python3
"""Format the SystemVerilog sources with Verible, or check that they are formatted."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import tempfile

FOLDERS = ["rtl", "dv"]
SUFFIXES = (".sv",)

# Include fragments (.svh) are left alone. They hold module or package bodies, and the
# formatter, which reads each file on its own, would take their indentation away.
FRAGMENTS = (".svh",)
FLAGS = "verible_format.flags"
FORMATTER = "verible-verilog-format"
SETTLE_PASSES = 4


def sources(folders, suffixes):
    found = []
    for folder in folders:
        for root, _, names in os.walk(folder):
            found += [os.path.join(root, name) for name in names if name.endswith(suffixes)]
    return sorted(found)


def run_formatter(flags, path, extra=()):
    return subprocess.run([FORMATTER, f"--flagfile={flags}", *extra, path], capture_output=True,
                          text=True)


def settle(path, flags):
    """Format a file whose first pass does not converge by repeating passes until one is stable.

    The formatter aligns some port lists with interface ports differently on its second pass.
    The stable text passes the check, because the check formats it once more and compares.
    """
    with open(path) as handle:
        text = handle.read()
    for _ in range(SETTLE_PASSES):
        with tempfile.NamedTemporaryFile("w", suffix=".sv", delete=False) as scratch:
            scratch.write(text)
        try:
            result = run_formatter(flags, scratch.name, ["--verify_convergence=false"])
        finally:
            os.unlink(scratch.name)
        if result.returncode != 0:
            return None
        if result.stdout == text:
            return text
        text = result.stdout
    return None


def format_one(path, flags, check):
    """Return (path, formatted text or None, error message or None)."""
    result = run_formatter(flags, path)
    if result.returncode != 0:
        message = (result.stderr.strip() or f"exit {result.returncode}").splitlines()[0]
        if not check and "failed to converge" in result.stderr:
            text = settle(path, flags)
            if text is not None:
                return path, text, None
        return path, None, message
    return path, result.stdout, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="change nothing and fail on any file the formatter would change")
    parser.add_argument("--flags", default=FLAGS)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("folders", nargs="*", default=FOLDERS)
    args = parser.parse_args()

    # Refuse to run without the formatter, the flags or any file
    if shutil.which(FORMATTER) is None:
        print(f"format: FAIL, {FORMATTER} is not on PATH", flush=True)
        return 1
    if not os.path.exists(args.flags):
        print(f"format: FAIL, {args.flags} is missing", flush=True)
        return 1
    files = sources(args.folders, SUFFIXES)
    fragments = sources(args.folders, FRAGMENTS)
    if not files:
        print(f"format: FAIL, no SystemVerilog files under {' '.join(args.folders)}", flush=True)
        return 1
    mode = "checking" if args.check else "formatting"
    print(f"format: {mode} {len(files)} files with {args.flags}, leaving out "
          f"{len(fragments)} include fragments", flush=True)

    changed, failed = [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for path, text, error in pool.map(lambda path: format_one(path, args.flags, args.check), files):
            if error is not None:
                failed.append(path)
                print(f"ERROR {path}: {error}", flush=True)
                continue
            with open(path) as handle:
                if handle.read() == text:
                    continue
            changed.append(path)
            if args.check:
                print(f"UNFORMATTED {path}", flush=True)
            else:
                with open(path, "w") as handle:
                    handle.write(text)
                print(f"formatted {path}", flush=True)

    verb = "would change" if args.check else "changed"
    print(f"format: {len(changed)} of {len(files)} files {verb}, {len(failed)} not parsed",
          flush=True)
    if failed or (args.check and changed):
        print("format: FAIL", flush=True)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
