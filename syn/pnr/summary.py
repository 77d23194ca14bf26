#!/usr/bin/env python3

import argparse
import json
import re
import sys
from pathlib import Path


def fail(message):
    print(f"FAIL pnr summary ({message})")
    sys.exit(1)


def read_text(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError:
        fail(f"{path} is not JSON")


def figure(metrics, key, path):
    if key not in metrics:
        fail(f"{path} has no {key}")
    return metrics[key]


def count(metrics, key, path):
    value = figure(metrics, key, path)
    if type(value) is not int or value < 0:
        fail(f"{path} gives {key} as {value!r}, not a count")
    return value


def slack_value(text):
    # A slack that prints as -0.000 is still below zero.
    value = float(text)
    if text.startswith("-"):
        return min(value, -0.0005)
    return value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pnr_dir", help="the PNR_DIR of the layout")
    parser.add_argument("--flow-subdir", default="asap7/vtr/base")
    parser.add_argument("--period", type=float, required=True, help="the stated clock period in ps")
    parser.add_argument("--corners", default="WC BC", help="the slow and fast corners")
    args = parser.parse_args()

    pnr_dir = Path(args.pnr_dir)
    logs = pnr_dir / "flow" / "logs" / args.flow_subdir
    reports = pnr_dir / "flow" / "reports" / args.flow_subdir

    # SYNTHESIS
    synth_path = pnr_dir / "synth" / "summary.txt"
    synth = read_text(synth_path)
    match = re.search(r"^cells:\s+(\d+)", synth, re.M)
    if not match:
        fail(f"{synth_path} gives no cell count")
    synth_cells = int(match.group(1))

    # ROUTE
    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)
    violations = count(route, "detailedroute__route__drc_errors", route_path)
    antenna_nets = count(route, "detailedroute__antenna__violating__nets", route_path)

    # FINISH
    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    cells = figure(finish, "finish__design__instance__count__stdcell", finish_path)
    cell_area = figure(finish, "finish__design__instance__area__stdcell", finish_path)
    macros = figure(finish, "finish__design__instance__count__macros", finish_path)
    macro_area = figure(finish, "finish__design__instance__area__macros", finish_path)
    core_area = figure(finish, "finish__design__core__area", finish_path)
    die_area = figure(finish, "finish__design__die__area", finish_path)

    # CORNERS
    # Exactly one setup and one hold slack at each stated corner, every clock
    # at the stated period, no unconstrained endpoint or port, and every net
    # routed.
    corners_path = reports / "6_corners.rpt"
    corners_text = read_text(corners_path)
    clocks = re.findall(r"^clock (\S+) period (\S+)$", corners_text, re.M)
    if "clk" not in [name for name, _ in clocks]:
        fail(f"{corners_path} names no clock clk")
    for name, period in clocks:
        if abs(float(period) - args.period) > 0.0005:
            fail(f"clock {name} has a period of {period} ps, not {args.period:g} ps")
    slacks = re.findall(r"^corner (\S+) (setup|hold) (\S+)$", corners_text, re.M)
    wanted = [(corner, check) for corner in args.corners.split() for check in ("setup", "hold")]
    found = [(corner, check) for corner, check, _ in slacks]
    if sorted(found) != sorted(wanted):
        fail(f"{corners_path} gives slacks for {found}, not exactly {wanted}")
    for corner, check, slack in slacks:
        if not re.fullmatch(r"-?[0-9]+\.[0-9]+", slack) or abs(float(slack)) >= 1e29:
            fail(f"the {check} slack at {corner} is {slack}, so no path was timed")
    match = re.search(r"^constraint findings (\d+)$", corners_text, re.M)
    if not match:
        fail(f"{corners_path} gives no count of constraint findings")
    findings = int(match.group(1))
    match = re.search(r"^unrouted nets (\d+)$", corners_text, re.M)
    if not match:
        fail(f"{corners_path} gives no unrouted net count")
    unrouted = int(match.group(1))
    match = re.search(r"^design routed ([01])$", corners_text, re.M)
    if not match:
        fail(f"{corners_path} does not say whether the design is routed")
    routed = match.group(1) == "1"

    # EQUIVALENCE
    equiv_path = pnr_dir / "equiv" / "result.txt"
    verdict = read_text(equiv_path).strip()

    # FIGURES
    rows = [
        ("cells after synthesis", f"{synth_cells}"),
        ("standard cells after layout", f"{cells}"),
        ("standard-cell area", f"{cell_area:.1f} um2"),
        ("macros", f"{macros}"),
        ("macro area", f"{macro_area:.1f} um2"),
        ("core area", f"{core_area:.1f} um2"),
        ("die area", f"{die_area:.1f} um2"),
        ("router violations", f"{violations}"),
        ("antenna violating nets", f"{antenna_nets}"),
        ("unrouted nets", f"{unrouted}"),
        ("design routed", "yes" if routed else "no"),
        ("constraint findings", f"{findings}"),
    ]
    for name, period in clocks:
        rows.append((f"clock {name} period", f"{float(period):.1f} ps"))
    for corner, check, slack in slacks:
        rows.append((f"worst {check} slack {corner}", f"{float(slack):.3f} ps"))
    rows.append(("equivalence", verdict))
    for name, value in rows:
        print(f"{name + ':':30s} {value}")

    # VERDICT
    problems = []
    if violations:
        problems.append(f"{violations} router violations")
    if antenna_nets:
        problems.append(f"{antenna_nets} antenna violating nets")
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")
    if not routed:
        problems.append("the router does not call the design routed")
    if findings:
        problems.append(f"{findings} constraint findings")
    for corner, check, slack in slacks:
        if slack_value(slack) < 0:
            problems.append(f"negative {check} slack at {corner}")
    if verdict != "equivalent":
        problems.append(f"equivalence {verdict}")
    if problems:
        fail(", ".join(problems))
    print(f"PASS pnr summary ({pnr_dir})")


if __name__ == "__main__":
    main()
