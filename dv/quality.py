#!/usr/bin/env python3
"""Masking quality of the RTL: shares of halo and true echoes masked in flag mode."""

import argparse
import sys
from concurrent.futures import ProcessPoolExecutor, ThreadPoolExecutor
from pathlib import Path

DV = Path(__file__).resolve().parent
sys.path.insert(0, str(DV))
sys.path.insert(0, str(DV / "model"))
import run_tests  # noqa: E402
from bsu_model.build import Build  # noqa: E402
from bsu_model.scene import Label, write_scene  # noqa: E402
from bsu_model.scenes.physical import (HALO, TRUE, LabelError, build_quality,  # noqa: E402
                                       label_shares, masked_shares, quality_config)

SCENE = "quality"
BUILD = Build(2, 512, 3, 2)
ROWS = 128
COLS = 256
FRAMES = 2

# MARGIN and T_MIN were chosen by "quality.py tune" on the tuning seeds only.
# The measurement seeds must never be used to choose them.
TUNING_SEEDS = (101, 102, 103)
MEASUREMENT_SEEDS = (201, 202, 203)
MARGIN = 0x10
T_MIN = 0x1000

MARGINS = (0x0C, 0x10, 0x14, 0x18, 0x20)
FLOORS = (0x100, 0x400, 0x1000)
TUNING_HALO_SHARE = 0.995

HALO_TARGET = 0.97
TRUE_TARGET = 0.01

RUN_LIMIT_S = 600


class InputError(Exception):
    """A file the measurement needs is missing or cannot be read."""


def settings(margin=MARGIN, t_min=T_MIN):
    return quality_config(BUILD, ROWS, COLS, margin=margin, t_min=t_min)


def parse_records(path):
    """Record words of a +records file, in arrival order."""
    path = Path(path)
    if not path.is_file():
        raise InputError(f"{path}: no records file")
    words = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        text = line.strip()
        if len(text) != 16:
            raise InputError(f"{path}:{number}: expected 16 hex digits, found {line!r}")
        try:
            words.append(int(text, 16))
        except ValueError:
            raise InputError(f"{path}:{number}: expected 16 hex digits, found {line!r}") from None
    return words


def parse_labels(path):
    """Labels of labels.txt, with the frame number of each head counted from 0."""
    path = Path(path)
    if not path.is_file():
        raise InputError(f"{path}: no labels file")
    labels = []
    frame = None
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "#":
            if len(words) != 3 or words[1] != "frame" or not words[2].isdigit():
                raise InputError(f"{path}:{number}: expected '# frame N', found {line!r}")
            frame = int(words[2])
            continue
        if frame is None or len(words) != 5 or words[4] not in (HALO, TRUE) or \
                not all(word.isdigit() for word in words[:4]):
            raise InputError(f"{path}:{number}: expected 'head row col echo_index halo|true' "
                             f"after a frame line, found {line!r}")
        head, row, col, echo_index = (int(word) for word in words[:4])
        labels.append(Label(frame, head, row, col, echo_index, words[4]))
    if not labels:
        raise InputError(f"{path}: no labelled echo")
    return labels


def verdict(halo, true):
    """Problems with the two shares, each given as (masked, total)."""
    problems = []
    if halo[1] == 0 or true[1] == 0:
        problems.append("no halo or no true echo was measured")
        return problems
    if halo[0] < HALO_TARGET * halo[1]:
        problems.append(f"halo share {percent(halo)} is below {100 * HALO_TARGET:g} %")
    if true[0] > TRUE_TARGET * true[1]:
        problems.append(f"true share {percent(true)} is above {100 * TRUE_TARGET:g} %")
    return problems


def ratio(pair):
    masked, total = pair
    return masked / total if total else 0.0


def percent(pair):
    return f"{100.0 * ratio(pair):.2f} %" if pair[1] else "n/a"


def total(results, name):
    return (sum(shares[name][0] for shares in results), sum(shares[name][1] for shares in results))


def generate(seed, folder):
    """Writes one measurement scene; returns the model's shares."""
    scene = build_quality(SCENE, BUILD, seed, settings(), frames=FRAMES)
    write_scene(scene, folder)
    return masked_shares(scene)


def model_shares(job):
    seed, margin, t_min = job
    scene = build_quality(SCENE, BUILD, seed, settings(margin, t_min), frames=FRAMES)
    return masked_shares(scene)


def tune(jobs):
    """Sweeps margin and floor on the tuning seeds with the model only."""
    grid = [(margin, t_min) for margin in MARGINS for t_min in FLOORS]
    work = [(seed, margin, t_min) for margin, t_min in grid for seed in TUNING_SEEDS]
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        shares = list(pool.map(model_shares, work))
    print(f"tuning seeds {', '.join(map(str, TUNING_SEEDS))}, "
          f"{BUILD.num_heads} heads x {FRAMES} frames of {ROWS} x {COLS}")
    print("margin  floor     halo masked (worst seed)   true masked (worst seed)")
    chosen = None
    for number, (margin, t_min) in enumerate(grid):
        results = shares[number * len(TUNING_SEEDS):(number + 1) * len(TUNING_SEEDS)]
        halo = min((s[HALO] for s in results), key=ratio)
        true = max((s[TRUE] for s in results), key=ratio)
        print(f"0x{margin:02X}    0x{t_min:06X}  {percent(halo):>10s}"
              f"                 {percent(true):>10s}")
        # The smallest margin, then the highest floor, that still masks the
        # halos with room to spare puts the fewest true echoes at risk.
        good = halo[0] >= TUNING_HALO_SHARE * halo[1] and true[0] <= TRUE_TARGET * true[1]
        if good and (chosen is None or margin < chosen[0] or
                     (margin == chosen[0] and t_min > chosen[1])):
            chosen = (margin, t_min)
    if chosen is None:
        print("no setting masks enough halo echoes on the tuning seeds")
        return 1
    print(f"chosen: MARGIN 0x{chosen[0]:02X}, T_MIN 0x{chosen[1]:06X}")
    return 0


def measure(build_dir, jobs):
    build_dir.mkdir(parents=True, exist_ok=True)
    folders = {seed: build_dir / "scenes" / f"{SCENE}_s{seed}" for seed in MEASUREMENT_SEEDS}
    print(f"measurement seeds {', '.join(map(str, MEASUREMENT_SEEDS))}, "
          f"build {BUILD.line()}, MARGIN 0x{MARGIN:02X}, T_MIN 0x{T_MIN:06X}", flush=True)

    # Scenes and the testbench binary
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        expected = dict(zip(MEASUREMENT_SEEDS,
                            pool.map(generate, MEASUREMENT_SEEDS, folders.values())))
    target = run_tests.Build(BUILD.num_heads, BUILD.max_cols, BUILD.echoes, BUILD.radius)
    compiled = run_tests.Compiled()
    run_tests.verilator_build(target, build_dir, compiled, run_tests.RTL_LIST, coverage=False,
                              jobs=jobs)
    if not compiled.ok:
        print(compiled.problem)
        print("quality FAIL: no testbench binary")
        return 1
    binary = build_dir / "verilator" / target.name / "Vbsu_tb"

    def run(seed):
        folder = folders[seed]
        records = build_dir / "runs" / f"{folder.name}.records.txt"
        log = build_dir / "runs" / f"{folder.name}.verilator.log"
        if records.exists():
            records.unlink()
        command = [binary, f"+scene={folder}", "+verilator+rand+reset+2",
                   f"+verilator+seed+{seed}", f"+records={records}"]
        code, _ = run_tests.run_command(command, log, RUN_LIMIT_S)
        status, reason = run_tests.judge(code, log, RUN_LIMIT_S)
        return status, reason, log, records

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = dict(zip(MEASUREMENT_SEEDS, pool.map(run, MEASUREMENT_SEEDS)))

    # Shares from the records each run wrote
    problems = []
    measured = []
    for seed in MEASUREMENT_SEEDS:
        status, reason, log, records = runs[seed]
        if status != "PASS":
            problems.append(f"seed {seed}: testbench run failed: {reason} (log {log})")
        try:
            labels = parse_labels(folders[seed] / "labels.txt")
            shares = label_shares(parse_records(records), labels, missing_masked=False)
        except (InputError, LabelError) as error:
            problems.append(f"seed {seed}: {error}")
            continue
        measured.append(shares)
        agrees = "equal to the model" if shares == expected[seed] else \
            f"model {expected[seed][HALO][0]} and {expected[seed][TRUE][0]}"
        print(f"seed {seed}: halo {shares[HALO][0]} of {shares[HALO][1]} masked, "
              f"true {shares[TRUE][0]} of {shares[TRUE][1]} masked ({agrees})")

    halo = total(measured, HALO)
    true = total(measured, TRUE)
    print(f"halo echoes masked: {percent(halo)} ({halo[0]} of {halo[1]}), "
          f"target at least {100 * HALO_TARGET:g} %")
    print(f"true echoes masked: {percent(true)} ({true[0]} of {true[1]}), "
          f"target at most {100 * TRUE_TARGET:g} %")
    if len(measured) == len(MEASUREMENT_SEEDS):
        problems += verdict(halo, true)
    for problem in problems:
        print(problem)
    print("quality FAIL" if problems else "quality PASS")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", nargs="?", choices=("measure", "tune"), default="measure")
    parser.add_argument("--build-dir", default=str(DV.parent / "build" / "quality"))
    parser.add_argument("-j", type=int, default=2, help="parallel jobs (default 2)")
    args = parser.parse_args()
    if set(TUNING_SEEDS) & set(MEASUREMENT_SEEDS):
        print("tuning and measurement seeds overlap")
        return 1
    jobs = max(args.j, 1)
    if args.command == "tune":
        return tune(jobs)
    return measure(Path(args.build_dir).resolve(), jobs)


if __name__ == "__main__":
    sys.exit(main())
