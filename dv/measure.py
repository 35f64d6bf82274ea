#!/usr/bin/env python3
"""Latency and isolation figures of the top-level runs, for the results table."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

DV = Path(__file__).resolve().parent
sys.path.insert(0, str(DV))
import run_tests  # noqa: E402

LATENCY_ALLOWANCE = 160

LATENCY = re.compile(r"head (\d+) latency: (\d+) pixels, worst latency - 2 x line time = (-?\d+)")
RECORDS = re.compile(r"head (\d+) records: (\d+) expected, (\d+) arrived, DROP_TOTAL (\d+|not read)")


def measured(scene):
    return scene.name.startswith("latency_") or scene.name == "isolation"


def log_path(build_dir, scene, simulator):
    folder = f"{scene.name}_{scene.build.name}_s{scene.seed}"
    return build_dir / "runs" / f"{folder}.{simulator}.log"


def run_scenes(scenes, build_dir, simulators, jobs):
    build_dir.mkdir(parents=True, exist_ok=True)
    test_list = build_dir / "measure.txt"
    test_list.write_text("".join(
        f"{s.name} {s.build.heads} {s.build.max_cols} {s.build.echoes} {s.build.radius} {s.seed}\n"
        for s in scenes))
    sim = simulators[0] if len(simulators) == 1 else "both"
    command = [sys.executable, DV / "run_tests.py", "--tests", test_list, "--build-dir", build_dir,
               "--sim", sim, "-j", jobs]
    subprocess.run([str(part) for part in command], check=False)


def read_log(path):
    """(passed, latency per head, records per head), or None without a log."""
    if not path.exists():
        return None
    text = path.read_text(errors="replace")
    latency = {}
    records = {}
    for match in LATENCY.finditer(text):
        latency[int(match[1])] = (int(match[2]), int(match[3]))
    for match in RECORDS.finditer(text):
        drop_total = None if match[4] == "not read" else int(match[4])
        records[int(match[1])] = (int(match[2]), int(match[3]), drop_total)
    return "TEST PASSED" in text.splitlines(), latency, records


def table(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    rule = " ".join("=" * width for width in widths)
    def line(cells):
        return " ".join(f"{str(cell):<{width}}" for cell, width in zip(cells, widths)).rstrip()

    return "\n".join([rule, line(header), rule] + [line(row) for row in rows] + [rule])


def latency_rows(runs):
    rows = []
    missing = 0
    for scene, simulator, result in runs:
        build = f"{scene.build.heads} x {scene.build.echoes}, R {scene.build.radius}"
        if result is None or not result[1]:
            rows.append((scene.name, build, simulator, "-", "-", "-", "no figure"))
            missing += 1
            continue
        passed, latency, _ = result
        head, (pixels, excess) = max(latency.items(), key=lambda item: item[1][1])
        verdict = "met" if excess <= LATENCY_ALLOWANCE else "missed"
        rows.append((scene.name, build, simulator, head, sum(p for p, _ in latency.values()),
                     excess, verdict if passed or verdict == "missed" else f"{verdict}, run failed"))
    return rows, missing


def isolation_rows(runs):
    rows = []
    missing = 0
    for scene, simulator, result in runs:
        if result is None or len(result[2]) < 2:
            rows.append((scene.build.heads, simulator, "-", "-", "-", "-", "no figure"))
            missing += 1
            continue
        passed, _, records = result
        cells = []
        for head in (0, 1):
            expected, arrived, drop_total = records[head]
            cells += [expected - arrived, "-" if drop_total is None else drop_total]
        rows.append((scene.build.heads, simulator, *cells, "pass" if passed else "fail"))
    return rows, missing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=str(run_tests.ROOT / "build" / "measure"))
    parser.add_argument("--sim", choices=("verilator", "sim4", "both"), default="verilator")
    parser.add_argument("--tests", default=str(run_tests.REGRESSION), help="test list to take the scenes from")
    parser.add_argument("-j", type=int, default=4, help="parallel runs")
    parser.add_argument("--no-run", action="store_true", help="only read the logs of an earlier run")
    args = parser.parse_args()
    build_dir = Path(args.build_dir).resolve()
    simulators = run_tests.SIMULATORS if args.sim == "both" else (args.sim,)

    scenes = [scene for scene in run_tests.read_regression(Path(args.tests))
              if measured(scene) and not scene.later]
    if not scenes:
        print("no latency or isolation scenes in the test list")
        return 1
    if not args.no_run:
        run_scenes(scenes, build_dir, simulators, args.j)

    runs = [(scene, simulator, read_log(log_path(build_dir, scene, simulator)))
            for scene in scenes for simulator in simulators]
    latency, missing_latency = latency_rows(
        [run for run in runs if run[0].name != "isolation"])
    isolation, missing_isolation = isolation_rows(
        [run for run in runs if run[0].name == "isolation"])

    print()
    print(f"Latency with m_axis_tready_i high: worst latency minus two line times, in cycles "
          f"(target {LATENCY_ALLOWANCE})")
    print()
    print(table(("Scene", "Heads x echoes", "Simulator", "Worst head", "Pixels", "Excess", "Target"),
                latency))
    if isolation:
        print()
        print("Isolation with the egress ready on 5 % of cycles: records lost and DROP_TOTAL per head")
        print()
        print(table(("Heads", "Simulator", "Head 0 lost", "Head 0 DROP_TOTAL", "Head 1 lost",
                     "Head 1 DROP_TOTAL", "Run"), isolation))
    return 1 if missing_latency or missing_isolation else 0


if __name__ == "__main__":
    sys.exit(main())
