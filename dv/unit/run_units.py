#!/usr/bin/env python3
"""Run every unit testbench under dv/unit: make targets test (Verilator) and sim (four-state)."""

import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
UNIT_DIR = ROOT / "dv" / "unit"
WALL_LIMIT_S = 1200
TARGETS = ("test", "sim")


def run_unit(name, target, build, coverage):
    out = build / name
    out.mkdir(parents=True, exist_ok=True)
    log = out / f"{target}.log"
    command = ["make", "-C", str(UNIT_DIR / name), target, f"BUILD_DIR={out}"]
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
    return name, target, code == 0, time.time() - start, log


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

    jobs = [(name, target) for name in names for target in targets]
    with ThreadPoolExecutor(max_workers=args.j) as pool:
        results = list(pool.map(lambda job: run_unit(job[0], job[1], build, args.coverage),
                                jobs))

    failed = 0
    for name, target, ok, secs, log in results:
        print(f"unit {name:10s} {target:5s} {'PASS' if ok else 'FAIL'} {secs:7.1f}s  {log}")
        failed += not ok
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
