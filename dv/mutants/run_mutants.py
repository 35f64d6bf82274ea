#!/usr/bin/env python3
"""Apply every mutant of mutants.tsv to its own copy of the tree and run its test."""

import argparse
import concurrent.futures
import functools
import os
import re
import shlex
import shutil
from contextlib import contextmanager
import subprocess
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SKIP = shutil.ignore_patterns(".git", "build", "build_*", "__pycache__", "*.pyc")
PROOF = re.compile(r"\bformal/(\w+)\.sby\b")
MITER = "formal/mutant_miter.py"
MITER_NAME = re.compile(r"\b%s\b" % re.escape(MITER))
# File list and top of each block, the suppressor's first
TOPS = (("rtl/bsu_rtl.f", "bsu_top"), ("rtl/bsu_hist.f", "bsu_hist_top"))
ASSERTION = re.compile(r"assertion \w+ failed")


@dataclass
class Mutant:
    ident: str
    file: str
    line: int
    old: str
    new: str
    test: str
    status: str


@dataclass
class Outcome:
    verdict: str
    seconds: float = 0.0
    detail: str = ""
    notes: list = field(default_factory=list)


def read_table(path):
    rows = []
    lines = path.read_text().splitlines()
    columns = None
    for text in lines:
        if not text or text.startswith("#"):
            continue
        cells = text.split("\t")
        if columns is None:
            columns = cells
            continue
        cells += [""] * (len(columns) - len(cells))
        row = dict(zip(columns, cells))
        rows.append(
            Mutant(
                ident=row["id"],
                file=row["file"],
                line=int(row["line"]),
                old=row["old"],
                new=row["new"],
                test=row["test"],
                status=row["status"].strip(),
            )
        )
    return rows


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, ignore=SKIP, symlinks=True)


def apply(mutant, tree):
    path = tree / mutant.file
    lines = path.read_text().splitlines(keepends=True)
    index = mutant.line - 1
    notes = []
    if not (0 <= index < len(lines) and lines[index].strip() == mutant.old):
        matches = [i for i, text in enumerate(lines) if text.strip() == mutant.old]
        if len(matches) != 1:
            return None, ["old text not found once in %s" % mutant.file]
        index = matches[0]
        notes.append("line moved to %d" % (index + 1))
    text = lines[index]
    indent = text[: len(text) - len(text.lstrip())]
    ending = text[len(text.rstrip("\r\n")) :]
    lines[index] = indent + mutant.new + ending
    path.write_text("".join(lines))
    return index + 1, notes


def run_test(command, tree, log, timeout):
    start = time.monotonic()
    with open(log, "w") as handle:
        # Start the test in its own session so that a time-out can take down
        # the whole process group, simulator included.
        process = subprocess.Popen(
            command,
            shell=True,
            cwd=tree,
            stdout=handle,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            code = None
    return code, time.monotonic() - start


def top_of(path):
    """File list and top of the block whose list holds the file."""
    for file_list, top in TOPS:
        if path in (ROOT / file_list).read_text().split():
            return file_list, top
    return TOPS[0]


@functools.lru_cache(maxsize=None)
def listed(file_list):
    return set((ROOT / file_list).read_text().split())


def block_of(path):
    """The engine holds the files of its own list that the suppressor's lacks."""
    if path in listed("rtl/bsu_hist.f") and path not in listed("rtl/bsu_rtl.f"):
        return "engine"
    return "suppressor"


BLOCKS = ("suppressor", "engine")
COLUMNS = ("rows", "killed", "equivalent", "waived", "known", "retired", "failed")
WAIVERS_PER_BLOCK = 2


def print_summary(counts):
    print("%-10s" % "block" + "".join("%11s" % column for column in COLUMNS))
    for block in BLOCKS:
        print("%-10s" % block + "".join("%11d" % counts[block][column] for column in COLUMNS))


def builds(tree, path):
    file_list, top = top_of(path)
    result = subprocess.run(
        ["slang", "-q", "-f", file_list, "--top", top],
        cwd=tree,
        capture_output=True,
        text=True,
    )
    return result.returncode == 0, (result.stdout + result.stderr).strip()


def log_lines(log):
    """Lines of a log, read one at a time; an assertion that fires every cycle
    can write gigabytes."""
    with open(log, errors="replace") as handle:
        yield from handle


def assertion_failed(log):
    return any(ASSERTION.search(text) for text in log_lines(log))


def first_failure(log, tree):
    pattern = re.compile(r"fail|error|timeout|assert", re.IGNORECASE)
    passed = re.compile(r"\bPASS(ED)?\b")
    for text in log_lines(log):
        # A passing scene can carry one of the words in its name (errors)
        if pattern.search(text) and not passed.search(text) and not text.startswith(("make", "grep")):
            return text.replace(str(tree) + "/", "").strip()[:120]
    return ""


LOG_KEEP = 512 * 1024


def trim_log(log):
    """Keep the head and tail of a log; a firing assertion can print every cycle."""
    if not log.is_file() or log.stat().st_size <= 2 * LOG_KEEP:
        return
    with open(log, "rb") as handle:
        head = handle.read(LOG_KEEP)
        handle.seek(-LOG_KEEP, 2)
        tail = handle.read()
    log.write_bytes(head + b"\n[... trimmed ...]\n" + tail)


@contextmanager
def scratch_tree(work):
    """A fresh copy of the tree for one run, removed afterwards with the log trimmed."""
    tree = work / "tree"
    copy_tree(tree)
    try:
        yield tree
    finally:
        # Simulator caches of a copy run to gigabytes; keep only the log
        shutil.rmtree(tree, ignore_errors=True)
        trim_log(work / "test.log")


def baseline(command, work, timeout):
    with scratch_tree(work) as tree:
        log = work / "test.log"
        code, seconds = run_test(command, tree, log, timeout)
        if code is None:
            return Outcome("time-out", seconds)
        if code != 0 or assertion_failed(log):
            return Outcome("failed", seconds, first_failure(log, tree))
        return Outcome("passed", seconds)


def run_mutant(mutant, work, timeout, table):
    with scratch_tree(work) as tree:
        outcome = mutated_run(mutant, tree, work, timeout)
        if outcome.verdict == "survived" and mutant.status.startswith("equivalent"):
            if MITER_NAME.search(mutant.status):
                outcome = miter_run(mutant, work, timeout, table, outcome)
            else:
                outcome = proved_run(mutant, tree, work, timeout, outcome)
        return outcome


def miter_run(mutant, work, timeout, table, survived):
    """Compare the clean RTL with the row applied, in every build of its module.

    The miter applies the row to copies of its own, so it runs from the clean
    tree."""
    log = work / "proof.log"
    command = "%s %s %s --table %s --build-dir %s -j 1" % (
        shlex.quote(sys.executable), MITER, mutant.ident, shlex.quote(str(table)),
        shlex.quote(str(work / "miter")))
    code, seconds = run_test(command, ROOT, log, timeout)
    seconds += survived.seconds
    if code is None:
        return Outcome("proof time-out", seconds, MITER, survived.notes)
    if code != 0:
        failures = [text.strip() for text in log_lines(log)
                    if text.startswith("miter") and " PASS " not in text]
        return Outcome("proof failed", seconds, (failures or [MITER])[0][:120], survived.notes)
    return Outcome("equivalent, proved by " + MITER, seconds, notes=survived.notes)


def proved_run(mutant, tree, work, timeout, survived):
    """Run the proof that the row's status names, in the mutated copy."""
    match = PROOF.search(mutant.status)
    if match is None or not (tree / match.group(0)).is_file():
        return Outcome("no proof", survived.seconds,
                       "the status names no existing formal/*.sby file", survived.notes)
    proof = match.group(0)
    log = work / "proof.log"
    # Four tasks at a time keep the eviction proof, whose top tasks take two to
    # four minutes each, well inside the row's wall-clock limit
    command = "%s formal/run_formal.py --only %s --build-dir %s -j 4" % (
        shlex.quote(sys.executable), match.group(1), shlex.quote(str(work / "proof")))
    code, seconds = run_test(command, tree, log, timeout)
    seconds += survived.seconds
    if code is None:
        return Outcome("proof time-out", seconds, proof, survived.notes)
    if code != 0:
        return Outcome("proof failed", seconds, first_failure(log, tree), survived.notes)
    return Outcome("equivalent, proved by " + proof, seconds, notes=survived.notes)


def mutated_run(mutant, tree, work, timeout):
    line, notes = apply(mutant, tree)
    if line is None:
        return Outcome("line gone", 0.0, notes[0])

    log = work / "test.log"
    code, seconds = run_test(mutant.test, tree, log, timeout)
    if code is None:
        return Outcome("time-out", seconds, notes=notes)

    # A failed assertion counts as a kill even where a test target lets the
    # run finish.
    if code == 0:
        if assertion_failed(log):
            return Outcome("killed", seconds, first_failure(log, tree), notes)
        return Outcome("survived", seconds, notes=notes)

    # A failing test only counts once we know the mutated RTL still elaborates.
    good, message = builds(tree, mutant.file)
    if not good:
        return Outcome("build error", seconds, message.splitlines()[0], notes)
    return Outcome("killed", seconds, first_failure(log, tree), notes)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", action="append", metavar="ID", help="run this row only")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--timeout", type=float, default=900.0, help="wall-clock seconds per test")
    parser.add_argument("--table", type=Path, default=TABLE)
    args = parser.parse_args()

    # A row whose line left the RTL stays in the table as a record, and a new
    # draw is added in its place.
    table = read_table(args.table)
    counts = {block: dict.fromkeys(COLUMNS, 0) for block in BLOCKS}
    for mutant in table:
        if mutant.status.startswith("retired"):
            print("%s retired, %s" % (mutant.ident, mutant.status.split(":", 1)[-1].strip()))
            if not args.only:
                counts[block_of(mutant.file)]["retired"] += 1
    mutants = [m for m in table if not m.status.startswith("retired")]
    if args.only:
        wanted = set(args.only)
        unknown = wanted - {m.ident for m in mutants}
        if unknown:
            parser.error("no such row: " + ", ".join(sorted(unknown)))
        mutants = [m for m in mutants if m.ident in wanted]

    build = args.build_dir.resolve()
    if build.is_relative_to(ROOT) and not build.is_relative_to(ROOT / "build"):
        parser.error("the build folder must be under build/ or outside the tree")
    build.mkdir(parents=True, exist_ok=True)

    # Each test's clean run goes first, and its rows start as soon as it passed,
    # so that a slow clean run holds up only its own rows.
    commands = sorted({m.test for m in mutants})
    clean = {}
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        clean_runs = {
            pool.submit(baseline, command, build / ("baseline_%d" % n), args.timeout): command
            for n, command in enumerate(commands)
        }
        mutant_runs = {}
        for future in concurrent.futures.as_completed(clean_runs):
            command = clean_runs[future]
            clean[command] = future.result()
            for mutant in mutants:
                if mutant.test != command:
                    continue
                if clean[command].verdict == "passed":
                    run = pool.submit(run_mutant, mutant, build / mutant.ident, args.timeout,
                                      args.table.resolve())
                    mutant_runs[run] = mutant
                else:
                    outcomes[mutant.ident] = Outcome("unrun", 0.0,
                                                     "baseline " + clean[command].verdict)
        for future in concurrent.futures.as_completed(mutant_runs):
            outcomes[mutant_runs[future].ident] = future.result()

    for command in commands:
        outcome = clean[command]
        print("baseline %-8s %6.1f s  %s" % (outcome.verdict, outcome.seconds, command))
        if outcome.detail:
            print("  " + outcome.detail)

    passed = failed = 0
    for mutant in mutants:
        outcome = outcomes[mutant.ident]
        verdict = outcome.verdict
        if verdict == "killed" and mutant.status.startswith("equivalent"):
            # A test that tells the two apart contradicts the proof
            ok = False
            verdict = "killed, but equivalent"
        elif verdict == "killed":
            ok = True
            column = "killed"
        elif verdict.startswith("equivalent, proved"):
            ok = True
            column = "equivalent"
        elif verdict == "survived" and mutant.status.startswith("waived"):
            ok = True
            verdict = "survived, waived"
            column = "waived"
        elif verdict == "survived" and mutant.status.startswith("known"):
            # Listed in dv/known_issues.txt until it gets a test or a proof
            ok = True
            verdict = "survived, known issue"
            column = "known"
        else:
            ok = False
        passed += ok
        failed += not ok
        block = counts[block_of(mutant.file)]
        block["rows"] += 1
        block["failed" if not ok else column] += 1
        where = "%s:%d" % (mutant.file, mutant.line)
        print("%s %-4s %-20s %6.1f s  %s" % (
            mutant.ident, "ok" if ok else "FAIL", verdict, outcome.seconds, where))
        for text in outcome.notes + ([outcome.detail] if outcome.detail else []):
            print("    " + text)

    for block in BLOCKS:
        counts[block]["rows"] += counts[block]["retired"]
    print_summary(counts)

    # The waiver limit holds for the whole table, whichever rows were run
    too_many = False
    for block in BLOCKS:
        waived = [m.ident for m in table
                  if m.status.startswith("waived") and block_of(m.file) == block]
        if len(waived) > WAIVERS_PER_BLOCK:
            too_many = True
            print("%s has %d waived rows (%s), at most %d are allowed" % (
                block, len(waived), ", ".join(waived), WAIVERS_PER_BLOCK))

    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed or too_many else 0


if __name__ == "__main__":
    sys.exit(main())
