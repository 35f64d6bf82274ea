#!/usr/bin/env python3
"""Run every task of every formal/*.sby file and the mutant miters, and fail unless all of
them pass."""

import argparse
import os
import re
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from functools import partial
from pathlib import Path

import mutant_miter
from mutant_miter import run_mutants

FORMAL_DIR = Path(__file__).resolve().parent
ROOT = FORMAL_DIR.parent
# An undecided proof counts as failed, and so does one that runs out of time.
WALL_LIMIT_S = 600
# ABC's PDR gives each output time slices, so the same proof can end in seconds
# in one run and wander past the limit in the next. A task or miter build that
# runs out of time is started again, and fails when every attempt has.
ATTEMPTS = 3
# Tasks that took a minute or more in the last full run, slowest first. They
# start ahead of the rest so that none of them starts last and sets the wall
# time. A name missing here only changes the order.
SLOW_TASKS = [
    "hist_evictions top_default",
    "hist_evictions top_largest_h2",
    "hist_evictions top_largest_h3",
    "hist_evictions top_largest_h1",
    "hist_evictions top_largest_h0",
    "hist_echo prove_e2",
    "hist_echo prove_e1",
    "egress_pages prove_h2",
    "egress_path bmc_free",
    "egress_path bmc_stream",
    "commit_front prove_r2",
    "commit_regs prove_h2",
    "egress_arbiter prove_h3",
    "commit_front prove_r1",
    "commit_fifo prove",
    "egress_pages bmc_data",
    "egress_path cover_reuse",
    "miter_M62 h4",
    "hist_restart top_largest",
    "miter_M62 h3",
]


def sby_tasks(sby):
    tasks = []
    section = None
    for line in sby.read_text().splitlines():
        header = re.match(r"\[(\w+)\]", line.strip())
        if header:
            section = header.group(1)
        elif section == "tasks" and line.strip() and not line.startswith("#"):
            tasks.append(line.split()[0].rstrip(":"))
    return tasks


def run_task(sby, task, build):
    workdir = build / f"{sby.stem}_{task}"
    start = time.time()
    for attempt in range(1, ATTEMPTS + 1):
        log = build / f"{sby.stem}_{task}.log"
        if attempt > 1:
            log = build / f"{sby.stem}_{task}.attempt{attempt}.log"
        log.write_text("")
        code = mutant_miter.run(["sby", "-f", "-d", str(workdir), sby.name, task], FORMAL_DIR,
                                log, WALL_LIMIT_S)
        if code is not None:
            break
    status_file = workdir / "status"
    if code is None:
        status = "TIMEOUT"
    else:
        status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    if attempt > 1:
        status = f"{status}@{attempt}"
    return sby.stem, task, status, time.time() - start, log, status.startswith("PASS")


def run_miter(mutant, module, label, params, build):
    stem = "miter_" + mutant.ident
    seconds = 0.0
    for attempt in range(1, ATTEMPTS + 1):
        status, spent, log = mutant_miter.prove(mutant, module, label, params,
                                                build / stem / label)
        seconds += spent
        if status != "TIMEOUT":
            break
    ok, word = mutant_miter.verdict(mutant.ident, status)
    if attempt > 1:
        word = f"{word}@{attempt}"
    return stem, label, word, seconds, log, ok


def miter_jobs(table):
    """Every equivalent row that names the miter, and the control rows that
    the miter must tell apart from the clean RTL."""
    rows = [m.ident for m in run_mutants.read_table(table)
            if m.status.startswith("equivalent") and run_mutants.MITER_NAME.search(m.status)]
    jobs = []
    for ident in rows + list(mutant_miter.CONTROLS):
        try:
            jobs += [(f"miter_{ident}", job[2], partial(run_miter, *job))
                     for job in mutant_miter.proof_jobs(table, ident)]
        except mutant_miter.MiterError as error:
            jobs.append((f"miter_{ident}", "-", partial(miter_error, ident, str(error))))
    return jobs


def miter_error(ident, message, build):
    log = build / f"miter_{ident}.log"
    log.write_text(message + "\n")
    return f"miter_{ident}", "-", "ERROR", 0.0, log, False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--only", help="run the .sby files and miter rows whose name contains this")
    parser.add_argument("-j", type=int, default=min(os.cpu_count() or 2, 8))
    parser.add_argument("--table", type=Path, default=run_mutants.TABLE,
                        help="mutant table whose equivalent rows the miter proves")
    args = parser.parse_args()
    build = Path(args.build_dir).resolve()
    build.mkdir(parents=True, exist_ok=True)

    files = sorted(FORMAL_DIR.glob("*.sby"))
    jobs = [(sby.stem, task, partial(run_task, sby, task)) for sby in files
            for task in sby_tasks(sby)]
    jobs += miter_jobs(args.table.resolve())
    if args.only:
        jobs = [job for job in jobs if args.only in job[0]]
    rank = {name: index for index, name in enumerate(SLOW_TASKS)}
    jobs.sort(key=lambda job: rank.get(f"{job[0]} {job[1]}", len(rank)))
    if not jobs:
        print("no formal task found")
        print("0 passed, 1 failed")
        return 1

    with ThreadPoolExecutor(max_workers=args.j) as pool:
        results = list(pool.map(lambda job: job[2](build), jobs))

    failed = 0
    for stem, task, status, secs, log, ok in sorted(results, key=lambda result: result[:2]):
        print(f"formal {stem:18s} {task:11s} {status:8s} {secs:7.1f}s  {log}")
        failed += not ok
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
