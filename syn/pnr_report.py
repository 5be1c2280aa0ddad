#!/usr/bin/env python3
"""Prints the figures of one finished layout run: cells, macros, area, routing, hold buffers, and
slack and clock latency per corner."""
import json
import pathlib
import re
import sys

# metric of the finish and route steps for each printed figure
FIGURES = [
    ("cells", "6_report.json", "finish__design__instance__count__stdcell"),
    ("macros", "6_report.json", "finish__design__instance__count__macros"),
    ("core_area_um2", "6_report.json", "finish__design__core__area"),
    ("utilization", "6_report.json", "finish__design__instance__utilization"),
    ("routed_nets", "5_2_route.json", "detailedroute__route__net"),
    ("drc_errors", "5_2_route.json", "detailedroute__route__drc_errors"),
]

# rh_corners.txt holds, per corner and check, a heading and the slack of every path group. Recovery
# and removal checks of the asynchronous resets form the group "asynchronous", which every run must
# report, because every unit holds flops with an asynchronous reset.
ASYNC_GROUP = "asynchronous"
HEADING = re.compile(r"^corner (\S+) (max|min) Group\s+Slack$")
RULE = re.compile(r"^-+$")
GROUP = re.compile(r"^(\S+)\s+(-?[0-9]+\.[0-9]+)$")

# rh_cts_latency.txt and rh_latency.txt hold, per corner, the clock latency report of the tree and
# the input paths with the latency of the clock that launches them
CORNER = re.compile(r"^corner (\S+)$")
TREE = re.compile(r"^(-?[0-9]+\.[0-9]+)\s+(-?[0-9]+\.[0-9]+) latency$")
START = re.compile(r"^Startpoint: \S+ \(input port clocked by (\S+)\)$")
EDGE = re.compile(r"^-?[0-9]+\.[0-9]+\s+-?[0-9]+\.[0-9]+\s+clock (\S+) \((?:rise|fall) edge\)$")
# the launch clock path ends at the reference pin, or at the latency of a clock without one
LAUNCH = re.compile(r"^-?[0-9]+\.[0-9]+\s+(-?[0-9]+\.[0-9]+)\s+(?:[v^]\s+(\S+)\s+\(.*\)|(clock .*))$")
EXTERNAL = re.compile(r"^-?[0-9]+\.[0-9]+\s+-?[0-9]+\.[0-9]+\s+[v^]\s+input external delay$")

# instances that the resizer's hold repair inserts, in the final netlist
HOLD_BUFFER = re.compile(r"^\s*(\S+)\s+\\?(?:\S*/)?hold[0-9]+\s*\(", re.MULTILINE)


def fail(text):
    print(f"FAIL pnr_report: {text}")
    sys.exit(1)


def read_latency(path):
    """Smallest tree latency, and the port latency with its reference pin, at every corner."""
    if not path.exists():
        fail(f"no {path}")
    tree, port, reference = {}, {}, {}
    corner = launch_clock = launch = None
    for line in (line.strip() for line in path.read_text().splitlines()):
        heading, latency, start = CORNER.match(line), TREE.match(line), START.match(line)
        if heading:
            corner = heading.group(1)
        elif corner and latency:
            value = float(latency.group(1))
            tree[corner] = min(value, tree.get(corner, value))
        elif corner and start:
            launch_clock, launch = start.group(1), None
        elif corner and launch_clock and launch is None:
            edge = EDGE.match(line)
            if edge and edge.group(1) == launch_clock:
                launch = []
        elif corner and launch_clock:
            if EXTERNAL.match(line):
                step = LAUNCH.match(launch[-1]) if launch else None
                if not step:
                    fail(f"no launch latency of {launch_clock} at {corner} in {path.name}")
                value = float(step.group(1))
                if port.setdefault(corner, value) != value:
                    fail(f"two port latencies at {corner} in {path.name}")
                reference[corner] = step.group(2) or step.group(3).replace(" ", "_")
                launch_clock = None
            else:
                launch.append(line)
    for corner in ("WC", "BC"):
        if corner not in tree or corner not in port:
            fail(f"no tree or port latency at {corner} in {path.name}")
    return tree, port, reference


def count_hold_buffers(path):
    """Hold buffers left in the final netlist."""
    if not path.exists():
        fail(f"no {path}")
    return len(HOLD_BUFFER.findall(path.read_text()))


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py RUN_FOLDER NAME")
    run, name = pathlib.Path(sys.argv[1]), sys.argv[2]
    logs = run / "logs" / "asap7" / name / "base"
    reports = run / "reports" / "asap7" / name / "base"
    results = run / "results" / "asap7" / name / "base"

    values = {}
    loaded = {}
    for label, file_name, key in FIGURES:
        if file_name not in loaded:
            path = logs / file_name
            if not path.exists():
                fail(f"no {path}")
            loaded[file_name] = json.loads(path.read_text())
        if key not in loaded[file_name]:
            fail(f"no {key} in {file_name}")
        values[label] = loaded[file_name][key]

    corners_path = reports / "rh_corners.txt"
    if not corners_path.exists():
        fail(f"no {corners_path}")
    slack, reset_slack = {}, {}
    current = None
    for line in corners_path.read_text().splitlines():
        line = line.strip()
        if not line or RULE.match(line):
            continue
        heading, group = HEADING.match(line), GROUP.match(line)
        if heading:
            current = (heading.group(1), heading.group(2))
        elif group and current:
            value = float(group.group(2))
            slack[current] = min(value, slack.get(current, value))
            if group.group(1) == ASYNC_GROUP:
                reset_slack[current] = value
        else:
            fail(f"unparsed line in {corners_path.name}: {line!r}")
    for corner in ("WC", "BC"):
        for check in ("max", "min"):
            if (corner, check) not in slack:
                fail(f"no {check} slack at {corner}")
            if (corner, check) not in reset_slack:
                fail(f"no {'recovery' if check == 'max' else 'removal'} slack at {corner}")

    latency = {stage: read_latency(reports / file_name)
               for stage, file_name in (("cts", "rh_cts_latency.txt"), ("route", "rh_latency.txt"))}
    hold_buffers = count_hold_buffers(results / "6_final.v")

    print(f"run {name}")
    for label, _, _ in FIGURES:
        print(f"{label} {values[label]}")
    print(f"hold_buffers {hold_buffers}")
    for corner in ("WC", "BC"):
        print(f"{corner} setup_ps {slack[(corner, 'max')]:.1f} hold_ps {slack[(corner, 'min')]:.1f}"
              f" recovery_ps {reset_slack[(corner, 'max')]:.1f}"
              f" removal_ps {reset_slack[(corner, 'min')]:.1f}")
    for stage, (tree, port, reference) in latency.items():
        for corner in ("WC", "BC"):
            print(f"{stage} {corner} tree_min_ps {tree[corner]:.1f} port_latency_ps {port[corner]:.1f}"
                  f" reference {reference[corner]}")
    # a port latency above the smallest tree latency would hide hold violations at the ports
    met = (values["drc_errors"] == 0
           and all(value >= 0 for value in slack.values())
           and all(port[corner] <= tree[corner]
                   for tree, port, _ in latency.values() for corner in ("WC", "BC")))
    print("PASS" if met else "MISS", name)


if __name__ == "__main__":
    main()
