#!/usr/bin/env python3
"""Sequential equivalence of mutant rows against the clean RTL, one miter per build."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

FORMAL_DIR = Path(__file__).resolve().parent
ROOT = FORMAL_DIR.parent
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
import run_mutants  # noqa: E402

WALL_LIMIT_S = 300
RESET = "rst_ni"

# Rows that the tests kill today. Each must come out not equivalent, which shows
# that the miter can fail at all. M50 is no control because it only changes an
# input check of an assertion.
CONTROLS = ("M47", "M63")

# Builds of each module that a row can sit in: the unit test's builds, the
# default and the largest legal build
BUILDS = {
    "bsu_hist_lane": [
        ("b256e4", {"BINS": 256, "ECHOES": 4}),
        ("b512e1", {"BINS": 512, "ECHOES": 1}),
        ("b256e3", {"BINS": 256, "ECHOES": 3}),
        ("b512e3", {}),
        ("b1024e4", {"BINS": 1024, "ECHOES": 4}),
    ],
    "bsu_hist_scan": [
        ("g8b256e4", {"GROUP": 8, "BINS": 256, "ECHOES": 4}),
        ("g16b512e1", {"GROUP": 16, "BINS": 512, "ECHOES": 1}),
        ("g8b256e3", {"GROUP": 8, "BINS": 256, "ECHOES": 3}),
        ("g16b512e3", {}),
        ("g32b1024e4", {"GROUP": 32, "BINS": 1024, "ECHOES": 4}),
    ],
    "bsu_hist_regfile": [
        ("h1", {"NUM_HEADS": 1, "GROUP": 8, "BINS": 256, "ECHOES": 1, "MAX_COLS": 64}),
        ("h2", {}),
        ("h3", {"NUM_HEADS": 3, "GROUP": 8, "BINS": 256, "ECHOES": 2, "MAX_COLS": 128}),
        ("h4", {"NUM_HEADS": 4, "GROUP": 32, "BINS": 1024, "ECHOES": 4, "MAX_COLS": 1024}),
    ],
}

# Cell types after proc, flatten and memory
PLAIN_FLOPS = {"$dff", "$dffe"}
RESET_FLOPS = {"$adff", "$adffe", "$aldff", "$aldffe"}
STATE = re.compile(r"^\$(_.*DFF.*|_.*LATCH.*|.*dff.*|.*dlatch.*|sr|ff|mem.*|anyinit)$")


class MiterError(Exception):
    pass


def module_of(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)
    if match is None:
        raise MiterError("no module in %s" % path)
    return match.group(1)


def find_row(table, ident):
    for mutant in run_mutants.read_table(table):
        if mutant.ident == ident:
            return mutant
    raise MiterError("no row %s in %s" % (ident, table))


def proof_jobs(table, ident):
    """The (row, module, build label, parameters) of every build a row is proved in."""
    mutant = find_row(table, ident)
    module = module_of(ROOT / mutant.file)
    if module not in BUILDS:
        raise MiterError("%s: no builds listed for %s" % (ident, module))
    return [(mutant, module, label, params) for label, params in BUILDS[module]]


def copy_rtl(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(ROOT / "rtl", destination / "rtl")


def run(command, cwd, log, limit):
    with open(log, "a") as handle:
        handle.write("$ %s\n" % " ".join(command))
        handle.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            # SIGTERM lets sby stop its solvers, which run in process groups of
            # their own and would outlive a SIGKILL.
            process.terminate()
            try:
                process.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            handle.write("\nwall-clock limit of %d s reached\n" % limit)
            return None


def flatten(tree, file_list, module, params, side, log):
    """Flattened RTLIL of one side, with the module renamed to gold or gate.

    Undefined bits (case defaults, the log table's unused entries) are zero on
    both sides, so they cannot tell the sides apart."""
    generics = " ".join("-G %s=%d" % item for item in sorted(params.items()))
    script = "; ".join([
        "read_slang -D BSU_NO_ASSERT %s -f %s --top %s" % (generics, file_list, module),
        "hierarchy -top %s" % module,
        "proc",
        "flatten",
        "memory",
        "opt_clean",
        "setundef -zero",
        "rename %s %s" % (module, side),
        "write_rtlil %s.il" % side,
    ])
    code = run(["yosys", "-q", "-p", script], tree, log, WALL_LIMIT_S)
    if code != 0:
        raise MiterError("yosys failed on the %s side" % side)
    return (tree / ("%s.il" % side)).read_text()


def port_name(signal_text):
    name = re.sub(r"\s+", "", signal_text).replace("\\", "")
    return "\\init." + name


def instrument(text, side):
    """Give every flop without reset a free first value from an input that the
    other side shares, and hold the reset in the first cycle.

    Returns the module line, the new body, the added inputs with their widths
    and the next free port number."""
    lines = text.splitlines()
    if sum(line.startswith("module ") for line in lines) != 1:
        raise MiterError("%s is not one flat module" % side)
    start = next(i for i, line in enumerate(lines) if line.startswith("module "))
    stop = max(i for i, line in enumerate(lines) if line == "end")
    body = lines[start + 1:stop]
    if not any(re.match(r"\s*wire .*\binput \d+ \\%s$" % RESET, line) for line in body):
        raise MiterError("%s has no input %s" % (side, RESET))

    ports = [int(n) for n in re.findall(r"\b(?:input|output|inout) (\d+) ", text)]
    next_port = max(ports) + 1
    counter = 0
    added_wires = []
    added_cells = []
    inits = {}
    result = []
    cell_type = None
    width = None
    for line in body:
        stripped = line.strip()
        cell = re.match(r"cell (\S+) (\S+)$", stripped)
        if cell:
            cell_type = cell.group(1)
            width = None
            if STATE.match(cell_type) and cell_type not in PLAIN_FLOPS | RESET_FLOPS:
                raise MiterError("%s: unsupported state element %s %s"
                                 % (side, cell_type, cell.group(2)))
        elif stripped == "end":
            cell_type = None
        elif cell_type and stripped.startswith("parameter \\WIDTH "):
            width = int(stripped.split()[-1])

        if stripped.startswith("connect "):
            tokens = line.split(" ")
            tokens = ["$miter$rst_n" if token == "\\" + RESET else token for token in tokens]
            line = " ".join(tokens)

        if cell_type in PLAIN_FLOPS and stripped.startswith("connect \\Q "):
            if width is None:
                raise MiterError("%s: flop without WIDTH before Q" % side)
            target = stripped[len("connect \\Q "):]
            name = port_name(target)
            if name in inits:
                raise MiterError("%s: two flops named %s" % (side, name))
            inits[name] = width
            raw = "$miter$q%d" % counter
            added_wires.append("  wire width %d %s" % (width, raw))
            added_wires.append("  wire width %d input %d %s" % (width, next_port, name))
            next_port += 1
            added_cells += [
                "  cell $mux $miter$first%d" % counter,
                "    parameter \\WIDTH %d" % width,
                "    connect \\A %s" % raw,
                "    connect \\B %s" % name,
                "    connect \\S $miter$initstate",
                "    connect \\Y %s" % target,
                "  end",
            ]
            counter += 1
            line = line[: line.index("\\Q ")] + "\\Q " + raw
        result.append(line)

    added_wires += [
        "  wire $miter$initstate",
        "  wire $miter$running",
        "  wire $miter$rst_n",
    ]
    added_cells += [
        "  cell $initstate $miter$initstate_cell",
        "    connect \\Y $miter$initstate",
        "  end",
        "  cell $not $miter$running_cell",
        "    parameter \\A_SIGNED 0",
        "    parameter \\A_WIDTH 1",
        "    parameter \\Y_WIDTH 1",
        "    connect \\A $miter$initstate",
        "    connect \\Y $miter$running",
        "  end",
        "  cell $and $miter$rst_n_cell",
        "    parameter \\A_SIGNED 0",
        "    parameter \\B_SIGNED 0",
        "    parameter \\A_WIDTH 1",
        "    parameter \\B_WIDTH 1",
        "    parameter \\Y_WIDTH 1",
        "    connect \\A \\%s" % RESET,
        "    connect \\B $miter$running",
        "    connect \\Y $miter$rst_n",
        "  end",
    ]
    return lines[start], added_wires + result + added_cells, inits, next_port


def build_design(gold_text, gate_text):
    """Both sides in one RTLIL file, with the same first-value inputs."""
    gold = instrument(gold_text, "gold")
    gate = instrument(gate_text, "gate")
    notes = []
    sides = [list(gold), list(gate)]
    for this, other in ((sides[0], gate[2]), (sides[1], gold[2])):
        for name, width in sorted(other.items()):
            if name not in this[2]:
                # A flop of one side only starts free
                this[1].insert(0, "  wire width %d input %d %s" % (width, this[3], name))
                this[3] += 1
                notes.append("flop only on one side: %s" % name[len("\\init."):])
    text = ["autoidx 1"]
    for header, body, _, _ in sides:
        text += [header] + body + ["end"]
    return "\n".join(text) + "\n", sorted(set(notes))


# Signal correspondence (scorr) pairs up the flops of the two sides by
# induction, which leaves PDR a handful of flops. PDR is slow to find a deep
# difference, so a BMC runs beside it.
SBY = """\
[options]
mode prove
depth 40

[engines]
abc scorr; pdr
smtbmc --basecase yices

[script]
read_rtlil miter.il
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
miter.il
"""


def prove(mutant, module, label, params, work):
    """Run one build's miter. Returns the sby status (PASS, FAIL, ERROR or
    TIMEOUT), the seconds and the log."""
    start = time.time()
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    log = work / "miter.log"
    log.write_text("%s %s %s %s\n" % (mutant.ident, mutant.file, module, label))
    try:
        file_list, _ = run_mutants.top_of(mutant.file)
        gold = work / "gold"
        gate = work / "gate"
        copy_rtl(gold)
        copy_rtl(gate)
        line, notes = run_mutants.apply(mutant, gate)
        if line is None:
            raise MiterError(notes[0])
        design, flops = build_design(
            flatten(gold, file_list, module, params, "gold", log),
            flatten(gate, file_list, module, params, "gate", log))
        with open(log, "a") as handle:
            handle.writelines(text + "\n" for text in notes + flops)
        (work / "miter.il").write_text(design)
        (work / "miter.sby").write_text(SBY)
        code = run(["sby", "-f", "-d", "sby", "miter.sby"], work, log, WALL_LIMIT_S)
        if code is None:
            status = "TIMEOUT"
        else:
            status_file = work / "sby" / "status"
            status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    except MiterError as error:
        with open(log, "a") as handle:
            handle.write("error: %s\n" % error)
        status = "ERROR"
    return status, time.time() - start, log


def verdict(ident, status):
    """Whether a proof's result is the wanted one, and the word for it."""
    if ident in CONTROLS:
        return status == "FAIL", {"FAIL": "DIFFERS", "PASS": "PROVED"}.get(status, status)
    return status == "PASS", status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rows", nargs="*", metavar="ID",
                        help="rows to prove equivalent (default: the control rows)")
    parser.add_argument("--table", type=Path, default=run_mutants.TABLE)
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build" / "miter")
    parser.add_argument("--build", action="append", metavar="LABEL", help="run this build only")
    parser.add_argument("-j", type=int, default=1)
    args = parser.parse_args()

    try:
        jobs = [job for ident in (args.rows or CONTROLS)
                for job in proof_jobs(args.table.resolve(), ident)]
    except MiterError as error:
        print("miter: %s" % error)
        print("0 passed, 1 failed")
        return 1
    if args.build:
        jobs = [job for job in jobs if job[2] in args.build]
    if not jobs:
        print("miter: no build selected")
        print("0 passed, 1 failed")
        return 1

    build = args.build_dir.resolve()
    with ThreadPoolExecutor(max_workers=args.j) as pool:
        results = list(pool.map(
            lambda job: prove(*job, build / job[0].ident / job[2]), jobs))

    failed = 0
    for (mutant, module, label, _), (status, seconds, log) in zip(jobs, results):
        ok, word = verdict(mutant.ident, status)
        failed += not ok
        print("miter %-5s %-17s %-11s %-8s %7.1fs  %s" % (
            mutant.ident, module, label, word, seconds, log))
    print("%d passed, %d failed" % (len(jobs) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
