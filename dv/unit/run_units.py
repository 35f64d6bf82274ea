#!/usr/bin/env python3
"""Run every unit testbench under dv/unit: make targets test (Verilator) and sim (four-state)."""

import argparse
import json
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
UNIT_DIR = ROOT / "dv" / "unit"
WALL_LIMIT_S = 1200
TARGETS = ("test", "sim")
TIMES_FILE = "unit_times.json"

# First guesses without a times file, in seconds per build
GUESS_S = {"test": 120.0, "sim": 15.0}


def goals_of(name, target, out):
    """The per-build goals behind a unit's target, so that builds of one unit
    can run side by side. A unit with one build keeps its target.

    Four-state goals stay whole because some units share the simulator's
    cache between builds, and they take seconds only.
    """
    if target != "test":
        return [target]
    command = ["make", "-C", str(UNIT_DIR / name), "-p", "-q", target, f"BUILD_DIR={out}"]
    try:
        text = subprocess.run(command, capture_output=True, text=True, timeout=60).stdout
    except (OSError, subprocess.TimeoutExpired):
        return [target]
    for line in text.splitlines():
        match = re.fullmatch(rf"{re.escape(target)}:(.*)", line)
        if match:
            goals = match[1].split()
            if len(goals) > 1 and all(goal.startswith(str(out)) for goal in goals):
                return goals
    return [target]


def run_goal(name, target, goal, build, coverage):
    out = build / name
    label = Path(goal).name if goal != target else target
    log = out / f"{label}.make.log"
    command = ["make", "-C", str(UNIT_DIR / name), goal, f"BUILD_DIR={out}"]
    if not coverage:
        command.append("COVERAGE=")
    start = time.time()
    with open(log, "w") as handle:
        try:
            code = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=WALL_LIMIT_S).returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\nwall-clock limit of {WALL_LIMIT_S} s reached\n")
            code = -1
    return name, target, label, code == 0, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "unit"))
    parser.add_argument("--only")
    parser.add_argument("-j", type=int, default=min(os.cpu_count() or 2, 8))
    parser.add_argument("--targets", default=",".join(TARGETS),
                        help="comma-separated make targets (test is Verilator, sim four-state)")
    parser.add_argument("--coverage", action=argparse.BooleanOptionalAction, default=True,
                        help="Verilator builds write coverage data into BUILD/NAME/coverage")
    args = parser.parse_args()
    build = Path(args.build_dir).resolve()

    names = sorted(p.parent.name for p in UNIT_DIR.glob("*/Makefile"))
    if args.only:
        names = [n for n in names if n == args.only]
    if not names:
        print("no unit testbench found")
        print("0 passed, 1 failed")
        return 1

    targets = [target for target in args.targets.split(",") if target]
    unknown = [target for target in targets if target not in TARGETS]
    if unknown or not targets:
        print(f"unknown target {' '.join(unknown)}; choose from {', '.join(TARGETS)}")
        print("0 passed, 1 failed")
        return 1

    # Longest goals first, so that -j stays full to the end
    times_path = build / TIMES_FILE
    try:
        times = json.loads(times_path.read_text())
    except (OSError, ValueError):
        times = {}
    jobs = []
    for name in names:
        (build / name).mkdir(parents=True, exist_ok=True)
        for target in targets:
            for goal in goals_of(name, target, build / name):
                label = Path(goal).name if goal != target else target
                jobs.append((times.get(f"{name} {label}", GUESS_S[target]), name, target, goal))
    jobs.sort(key=lambda job: -job[0])

    started = time.time()
    with ThreadPoolExecutor(max_workers=max(args.j, 1)) as pool:
        results = list(pool.map(lambda job: run_goal(job[1], job[2], job[3], build,
                                                     args.coverage), jobs))
    wall = time.time() - started

    failed = 0
    for name, target, label, ok, secs, log in sorted(results):
        print(f"unit {name:10s} {label:16s} {'PASS' if ok else 'FAIL'} {secs:7.1f}s  {log}")
        failed += not ok
        if ok:
            times[f"{name} {label}"] = round(secs, 1)
        elif target == "test":
            # Only passing runs count towards coverage
            for data in (build / name / "coverage").glob("*.dat"):
                data.unlink()
    try:
        times_path.write_text(json.dumps(times, indent=0, sort_keys=True) + "\n")
    except OSError:
        pass
    print(f"{len(results)} unit goals in {wall:.0f}s with -j {max(args.j, 1)}")
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
