#!/usr/bin/env python3
"""Reads the reports of a layout run and fails on a missed criterion, a missing section or an unparsed line."""

import argparse
import json
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
SOURCE_SDC = ROOT / "syn" / "bsu.sdc"
CORNERS = ("slow", "fast")
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing", "set_case_analysis", "set_clock_groups")

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:e[-+]?[0-9]+)?"
SUMMARY_LINES = {
    "timing": re.compile(rf"corner (\S+) setup_ws ({NUMBER}) setup_tns ({NUMBER}) "
                         rf"hold_ws ({NUMBER}) hold_tns ({NUMBER})$"),
    "routing": re.compile(r"(signal_nets|unrouted_nets) ([0-9]+)$"),
    "design": re.compile(rf"(die_um) ({NUMBER}) ({NUMBER})$|"
                         rf"(cells|macros|cell_area_um2|macro_area_um2|core_area_um2|utilization_pct) ({NUMBER})$"),
    "paths": re.compile(rf"path (\S+) (setup|hold) slack ({NUMBER}) depth ([0-9]+) from (\S+) to (\S+)$"),
}
REQUIRED_SECTIONS = ("timing", "routing", "design", "paths")
DESIGN_KEYS = ("die_um", "cells", "macros", "cell_area_um2", "macro_area_um2", "core_area_um2",
               "utilization_pct")

# Lines that the router's DRC report may hold
DRC_LINES = (re.compile(r"violation type: .+"), re.compile(r"srcs: .*"),
             re.compile(r"(comment|congestion information): .*"),
             re.compile(rf"bbox = \( ?{NUMBER}, {NUMBER} ?\) - \( ?{NUMBER}, {NUMBER} ?\) on Layer \S+"))

# Commands that the written SDC of the routed block may hold
SDC_COMMANDS = {"current_design", "create_clock", "set_propagated_clock", "set_clock_uncertainty",
                "set_input_delay", "set_output_delay", "set_driving_cell", "set_load",
                "set_max_transition", "set_false_path", "set_units", "set_clock_transition"}


class Problems(list):
    def add(self, where, text):
        self.append(f"{where}: {text}")


def run_folder(work, kind):
    folders = sorted(path for path in (work / kind).glob("*/*/*") if path.is_dir())
    if len(folders) != 1:
        raise SystemExit(f"check_reports: expected one {kind} folder under {work}, found {len(folders)}")
    return folders[0]


def read_summary(path, problems):
    sections = {}
    current = None
    if not path.exists():
        problems.add(path.name, "missing")
        return sections
    for number, line in enumerate(path.read_text().splitlines(), 1):
        where = f"{path.name}:{number}"
        if current is None:
            match = re.fullmatch(r"section (\S+)", line)
            if not match or match.group(1) not in SUMMARY_LINES:
                problems.add(where, f"unparsed line: {line!r}")
                continue
            current = match.group(1)
            if current in sections:
                problems.add(where, f"section {current} given twice")
            sections[current] = []
        elif line == "end":
            current = None
        else:
            match = SUMMARY_LINES[current].match(line)
            if not match:
                problems.add(where, f"unparsed line in section {current}: {line!r}")
            else:
                sections[current].append([group for group in match.groups() if group is not None])
    if current is not None:
        problems.add(path.name, f"section {current} has no end")
    for name in REQUIRED_SECTIONS:
        if name not in sections:
            problems.add(path.name, f"section {name} missing")
    return sections


def count_drc(path, problems):
    if not path.exists():
        problems.add(path.name, "missing")
        return None
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        if not any(pattern.fullmatch(text) for pattern in DRC_LINES):
            problems.add(f"{path.name}:{number}", f"unparsed line: {text!r}")
        elif text.startswith("violation type:"):
            count += 1
    return count


def read_metrics(path, keys, problems):
    if not path.exists():
        problems.add(path.name, "missing")
        return {}
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        problems.add(path.name, f"not JSON: {error}")
        return {}
    found = {}
    for key in keys:
        if key not in metrics:
            problems.add(path.name, f"no {key}")
        else:
            found[key] = metrics[key]
    return found


def netlist_ports(path, top, problems):
    """Input and output port names of the top module of a flat netlist."""
    if not path.exists():
        problems.add(path.name, "missing")
        return [], []
    text = path.read_text()
    match = re.search(rf"module {top}\b.*?;(.*?)endmodule", text, re.S)
    if not match:
        problems.add(path.name, f"no module {top}")
        return [], []
    ports = {"input": [], "output": []}
    for direction, msb, lsb, names in re.findall(
            r"^\s*(input|output)\s+(?:\[([0-9]+):([0-9]+)\])?\s*([^;]+);", match.group(1), re.M):
        for name in names.split(","):
            name = name.strip().lstrip("\\")
            if msb:
                low, high = sorted((int(msb), int(lsb)))
                ports[direction] += [f"{name}[{bit}]" for bit in range(low, high + 1)]
            else:
                ports[direction].append(name)
    return ports["input"], ports["output"]


def port_delays(path, problems):
    """Ports of each kind of delay in the written SDC, by (command, min or max)."""
    delays = {}
    if not path.exists():
        problems.add(path.name, "missing")
        return delays
    text = path.read_text().replace("\\\n", " ")
    for number, line in enumerate(text.splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if words[0] not in SDC_COMMANDS:
            problems.add(f"{path.name}:{number}", f"unexpected command {words[0]}")
            continue
        if words[0] not in ("set_input_delay", "set_output_delay"):
            continue
        sides = [side for side in ("min", "max") if f"-{side}" in words] or ["min", "max"]
        ports = re.findall(r"get_ports\s+\{([^}]*)\}|get_ports\s+(\S+?)\]", line)
        if not ports:
            problems.add(f"{path.name}:{number}", f"unparsed port list: {line!r}")
            continue
        for braced, plain in ports:
            for name in (braced or plain).split():
                for side in sides:
                    delays.setdefault((words[0], side), set()).add(name.strip("{}\\"))
    return delays


def check_exception_reasons(path, problems):
    """Every exception in the source SDC follows a comment of at least one sentence."""
    lines = path.read_text().splitlines()
    for number, line in enumerate(lines, 1):
        if line.split() and line.split()[0] in EXCEPTIONS:
            comment = []
            for before in reversed(lines[:number - 1]):
                if not before.startswith("#"):
                    break
                comment.insert(0, before.lstrip("# "))
            if len(" ".join(comment).split()) < 6:
                problems.add(f"{path.name}:{number}", f"exception without a reason: {line.strip()}")


def check_power(path, problems):
    """The power grid analysis of the final report found every supply shape connected."""
    if not path.exists():
        problems.add(path.name, "missing")
        return
    text = path.read_text(errors="replace")
    for net in ("VDD", "VSS"):
        if f"All shapes on net {net} are connected." not in text:
            problems.add(path.name, f"no proof that every shape of {net} is connected")
    for line in text.splitlines():
        if re.search(r"\[(WARNING|ERROR) PSM-", line) or re.search(r"unconnected", line, re.I):
            problems.add(path.name, f"power grid: {line.strip()}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", help="the flow's WORK_HOME of the run")
    parser.add_argument("--top", default="bsu_top")
    args = parser.parse_args()
    work = Path(args.work).resolve()
    reports = run_folder(work, "reports")
    logs = run_folder(work, "logs")
    results = run_folder(work, "results")
    problems = Problems()

    summary = read_summary(reports / "6_summary.rpt", problems)
    drc = count_drc(reports / "5_route_drc.rpt", problems)
    route = read_metrics(logs / "5_2_route.json",
                         ("detailedroute__route__wirelength", "detailedroute__route__drc_errors"),
                         problems)
    inputs, outputs = netlist_ports(results / "6_final.v", args.top, problems)
    delays = port_delays(results / "6_final.sdc", problems)
    check_exception_reasons(SOURCE_SDC, problems)
    check_power(logs / "6_report.log", problems)

    # Timing
    timing = {row[0]: [float(value) for value in row[1:]] for row in summary.get("timing", [])}
    for corner in CORNERS:
        if corner not in timing:
            problems.add("timing", f"no figures for the {corner} corner")
            continue
        setup_ws, setup_tns, hold_ws, hold_tns = timing[corner]
        print(f"{corner:5s} setup worst {setup_ws:7.3f} ns total {setup_tns:8.3f} ns, "
              f"hold worst {hold_ws:7.3f} ns total {hold_tns:8.3f} ns")
        if setup_ws < 0:
            problems.add("timing", f"setup missed at the {corner} corner by {-setup_ws:.3f} ns")
        if hold_ws < 0:
            problems.add("timing", f"hold missed at the {corner} corner by {-hold_ws:.3f} ns")
    for corner, kind, slack, depth, start, end in summary.get("paths", []):
        if float(slack) < 0:
            print(f"failing {kind} path at {corner}: {start} -> {end}, slack {slack} ns, "
                  f"depth {depth}")

    # Routing
    routing = {row[0]: int(row[1]) for row in summary.get("routing", [])}
    for key in ("signal_nets", "unrouted_nets"):
        if key not in routing:
            problems.add("routing", f"no {key}")
    if routing.get("unrouted_nets", 0) > 0:
        problems.add("routing", f"{routing['unrouted_nets']} unrouted nets")
    if drc is not None:
        print(f"router DRC violations {drc}, unrouted nets {routing.get('unrouted_nets')} "
              f"of {routing.get('signal_nets')}")
        if drc > 0:
            problems.add("routing", f"{drc} DRC violations")
    if "detailedroute__route__drc_errors" in route:
        if route["detailedroute__route__drc_errors"] != (drc or 0):
            problems.add("routing", "the router's DRC count and its report differ")
    if "detailedroute__route__wirelength" in route:
        print(f"wire length {route['detailedroute__route__wirelength']} um")

    # Design
    design = {row[0]: row[1:] for row in summary.get("design", [])}
    for key in DESIGN_KEYS:
        if key not in design:
            problems.add("design", f"no {key}")
    for row in summary.get("design", []):
        print(" ".join(row))

    # Port delays
    if not inputs or not outputs:
        problems.add("ports", "no ports read from the netlist")
    for direction, command, names in (("input", "set_input_delay", inputs),
                                      ("output", "set_output_delay", outputs)):
        for name in names:
            if name == "clk_i":
                continue
            for side in ("min", "max"):
                if name not in delays.get((command, side), set()):
                    problems.add("ports", f"{direction} {name} has no {side} delay")

    for problem in problems:
        print(f"FAILED {problem}")
    print("pnr reports: " + ("passed" if not problems else f"FAILED, {len(problems)} problems"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
