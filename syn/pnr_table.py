#!/usr/bin/env python3
"""Layout results table"""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_json(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"unreadable report {path}: {error}") from error


def metric(data, key, path):
    if key not in data:
        raise ReportError(f"no {key} in {path}")
    return data[key]


def line_field(text, pattern, path):
    match = re.search(pattern, text, re.M)
    if not match:
        raise ReportError(f"no line '{pattern}' in {path}")
    return match.groups()


def slack(value, path):
    if value == "none":
        raise ReportError(f"no timed path in {path}")
    return float(value)


def port_path(text, name, path):
    (rest,) = line_field(text, rf"^{name} (.+)$", path)
    fields = rest.split()
    if fields[1:] == ["none"]:
        raise ReportError(f"no timed {name} path in {path}")
    if len(fields) != 5:
        raise ReportError(f"unreadable line '{name} {rest}' in {path}")
    return {"slack": float(fields[1]), "start": fields[2], "end": fields[3], "cells": int(fields[4])}


def unit_result(run_dir, need_equivalence):
    # Find the one design of the run
    designs = sorted((run_dir / "logs" / PLATFORM).glob("*/base"))
    if len(designs) != 1:
        raise ReportError(f"expected one design under {run_dir / 'logs' / PLATFORM}, found {len(designs)}")
    top = designs[0].parent.name
    logs = designs[0]
    reports = run_dir / "reports" / PLATFORM / top / "base"

    # Read the router and final metrics
    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    drc = int(metric(route, "detailedroute__route__drc_errors", route_path))

    finish_path = logs / "6_report.json"
    finish = read_json(finish_path)
    cells = int(metric(finish, "finish__design__instance__count__stdcell", finish_path))
    macros = int(metric(finish, "finish__design__instance__count__macros", finish_path))
    utilization = float(metric(finish, "finish__design__instance__utilization", finish_path))

    # Read the per-corner slacks, open nets and die
    signoff_path = reports / "6_signoff.rpt"
    signoff = read_text(signoff_path)
    (setup,) = line_field(signoff, r"^setup_slack WC (\S+)$", signoff_path)
    (hold,) = line_field(signoff, r"^hold_slack BC (\S+)$", signoff_path)
    (setup_fast,) = line_field(signoff, r"^setup_slack BC (\S+)$", signoff_path)
    (hold_slow,) = line_field(signoff, r"^hold_slack WC (\S+)$", signoff_path)
    ports = {name: port_path(signoff, name, signoff_path)
             for name in ("input_setup", "output_setup", "input_hold", "output_hold")}
    (hold_buffers,) = line_field(signoff, r"^hold_buffers (\d+)$", signoff_path)
    (unrouted,) = line_field(signoff, r"^unrouted_nets (\d+)$", signoff_path)
    die_x, die_y = line_field(signoff, r"^die_um ([\d.]+) ([\d.]+)$", signoff_path)

    # Read the run time and the equivalence result
    runtime_path = run_dir / "runtime.txt"
    (runtime,) = line_field(read_text(runtime_path), r"^seconds (\d+)$", runtime_path)
    equivalence = "not asked"
    if need_equivalence:
        result_path = run_dir / "eq" / "result.txt"
        (equivalence,) = line_field(read_text(result_path), r"^result (.+)$", result_path)

    return {
        "top": top,
        "cells": cells,
        "macros": macros,
        "die": f"{float(die_x):.1f} x {float(die_y):.1f} um",
        "utilization": f"{100 * utilization:.1f} %",
        "drc": drc,
        "unrouted": int(unrouted),
        "setup": slack(setup, signoff_path),
        "hold": slack(hold, signoff_path),
        "setup_fast": slack(setup_fast, signoff_path),
        "hold_slow": slack(hold_slow, signoff_path),
        "ports": ports,
        "hold_buffers": int(hold_buffers),
        "equivalence": equivalence,
        "runtime": int(runtime),
    }


def passes(result):
    return (result["drc"] == 0 and result["unrouted"] == 0
            and result["setup"] >= 0 and result["hold"] >= 0
            and result["equivalence"] in ("equivalent", "not asked"))


def list_table(results):
    header = ("Unit", "Cells", "Die", "Utilization", "Router DRC violations",
              "Unrouted nets", "Setup slack (WC)", "Hold slack (BC)", "Equivalence",
              "Run time")
    lines = [".. list-table::", "   :header-rows: 1", ""]
    rows = [header]
    for result in results:
        rows.append((result["top"], f"{result['cells']:,}", result["die"], result["utilization"],
                     str(result["drc"]), str(result["unrouted"]), f"{result['setup']:+,.1f} ps",
                     f"{result['hold']:+,.1f} ps", result["equivalence"],
                     f"{result['runtime'] // 60} min {result['runtime'] % 60} s"))
    for row in rows:
        lines.append(f"   * - {row[0]}")
        lines.extend(f"     - {value}" for value in row[1:])
    return "\n".join(lines)


def port_table(results):
    header = ("Unit", "Input setup (WC)", "Output setup (WC)", "Input hold (BC)",
              "Output hold (BC)", "Hold buffers")
    lines = [".. list-table::", "   :header-rows: 1", ""]
    rows = [header]
    for result in results:
        ports = result["ports"]
        rows.append((result["top"],
                     *(f"{ports[name]['slack']:+,.1f} ps" for name in
                       ("input_setup", "output_setup", "input_hold", "output_hold")),
                     f"{result['hold_buffers']:,}"))
    for row in rows:
        lines.append(f"   * - {row[0]}")
        lines.extend(f"     - {value}" for value in row[1:])
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description="Read layout runs into a table")
    parser.add_argument("--check", action="store_true",
                        help="fail on DRC violations, open nets or negative slack")
    parser.add_argument("--no-equivalence", action="store_true",
                        help="do not ask for the equivalence result")
    parser.add_argument("run_dirs", nargs="+", type=Path)
    args = parser.parse_args()

    # Read every run, so that all missing reports are listed
    results = []
    errors = []
    for run_dir in args.run_dirs:
        print(f"pnr_table: reading {run_dir}")
        try:
            results.append(unit_result(run_dir, not args.no_equivalence))
        except ReportError as error:
            errors.append(str(error))
    for error in errors:
        print(f"pnr_table: ERROR: {error}")
    if errors:
        return 1

    print(list_table(results))
    print()
    print(port_table(results))

    # Check the layout goals
    failed = [result["top"] for result in results if not passes(result)]
    for result in results:
        state = "meets" if passes(result) else "FAILS"
        print(f"pnr_table: {result['top']} {state}: {result['drc']} DRC violations, "
              f"{result['unrouted']} unrouted nets, setup {result['setup']:+,.1f} ps at WC, "
              f"hold {result['hold']:+,.1f} ps at BC, equivalence {result['equivalence']}")
        # Note the other two checks, which the goals leave out
        print(f"pnr_table: {result['top']} also: setup {result['setup_fast']:+,.1f} ps at BC, "
              f"hold {result['hold_slow']:+,.1f} ps at WC, {result['hold_buffers']:,} hold buffers")
        for name, port in result["ports"].items():
            print(f"pnr_table: {result['top']} worst {name.replace('_', ' ')}: "
                  f"{port['slack']:+,.1f} ps from {port['start']} to {port['end']}, "
                  f"{port['cells']} cells between")

    # Give the least slack of the other two checks over every unit
    if results:
        print(f"pnr_table: least over all units: setup "
              f"{min(result['setup_fast'] for result in results):+,.1f} ps at BC, hold "
              f"{min(result['hold_slow'] for result in results):+,.1f} ps at WC")
    if args.check and failed:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
