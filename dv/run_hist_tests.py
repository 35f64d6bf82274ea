#!/usr/bin/env python3
"""Histogram engine regression: generate the scenes, build the testbench, run every scene in both simulators."""

import os
import subprocess
import sys
import threading
import time
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402
from run_tests import Compiled, Task, judge, last_line, run_command, schedule  # noqa: E402

ROOT = run_tests.ROOT
MODEL_DIR = ROOT / "dv" / "model"
REGRESSION = ROOT / "dv" / "tests" / "hist_regression.txt"
KNOWN_ISSUES = run_tests.KNOWN_ISSUES
RTL_LIST = ROOT / "rtl" / "bsu_hist.f"
TB_LIST = ROOT / "dv" / "tb_hist" / "bsu_hist_tb.f"
TOP = "tb_hist"
SIMULATORS = run_tests.SIMULATORS
KNOWN_PREFIX = "hist:"

GENERATE_LIMIT_S = run_tests.GENERATE_LIMIT_S
COMPILE_LIMIT_S = run_tests.COMPILE_LIMIT_S

# First guesses for the order of the runs
GUESS_GENERATE_S = 20.0
GUESS_BUILD_S = 180.0
GUESS_RUN_S = {"verilator": 30.0, "sim4": 60.0}
GUESS_SIM4_COMPILE_S = 60.0


@dataclass(frozen=True)
class Build:
    heads: int
    group: int
    bins: int
    echoes: int
    max_cols: int

    @property
    def name(self):
        return f"h{self.heads}_g{self.group}_b{self.bins}_e{self.echoes}_c{self.max_cols}"

    def parameters(self):
        return {"NUM_HEADS": self.heads, "GROUP": self.group, "BINS": self.bins,
                "ECHOES": self.echoes, "MAX_COLS": self.max_cols}


@dataclass
class Scene:
    name: str
    build: Build
    seed: int
    folder: Path = None
    problem: str = ""


@dataclass
class Result:
    scene: Scene
    simulator: str
    status: str
    seconds: float
    reason: str = ""
    log: Path = None


def read_regression(path):
    scenes = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) != 7:
            raise ValueError(f"{path}:{number}: expected 'scene heads group bins echoes max_cols seed'")
        name, *numbers = words
        heads, group, bins, echoes, max_cols, seed = (int(value) for value in numbers)
        scenes.append(Scene(name, Build(heads, group, bins, echoes, max_cols), seed))
    return scenes


def engine_modules(rtl_list):
    """Modules of the design file list, each of which starts from a random state
    in the four-state simulator."""
    modules = []
    for line in rtl_list.read_text().splitlines():
        line = line.strip()
        if line.endswith(".sv") and not line.endswith("_pkg.sv"):
            modules.append(Path(line).stem)
    return modules


def known_name(known, scene, simulator):
    build = f"{KNOWN_PREFIX}{scene.name}@{scene.build.name}"
    for name in (f"{build}:{simulator}", build):
        if name in known:
            return name
    return None


def generate(scene, build_dir):
    seed = f"_s{scene.seed}" if scene.seed != 1 else ""
    scene.folder = build_dir / "scenes" / f"{scene.name}_{scene.build.name}{seed}"
    log = build_dir / "logs" / f"gen_{scene.folder.name}.log"
    build = scene.build
    command = [sys.executable, "-m", "bsu_hist_model", "gen", scene.name, scene.folder,
               "--heads", build.heads, "--group", build.group, "--bins", build.bins,
               "--echoes", build.echoes, "--max-cols", build.max_cols, "--seed", scene.seed]
    env = dict(os.environ, PYTHONPATH=str(MODEL_DIR))
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as out:
        out.write(" ".join(str(part) for part in command) + "\n\n")
        out.flush()
        try:
            code = subprocess.run([str(part) for part in command], cwd=ROOT, env=env, stdout=out,
                                  stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                  timeout=GENERATE_LIMIT_S).returncode
        except subprocess.TimeoutExpired:
            code = None
    if code != 0:
        scene.problem = (f"scene generation failed ({'time-out' if code is None else f'exit {code}'}): "
                         f"{last_line(log)}")
    elif not (scene.folder / "build.txt").exists():
        scene.problem = "scene generation wrote no build.txt"


def verilator_build(build, build_dir, compiled, rtl_list, coverage, jobs):
    out = build_dir / "verilator" / build.name
    out.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-j", jobs,
               "--timescale", "1ns/1ps", "--x-initial", "unique", "--x-assign", "unique",
               "-f", rtl_list, "-f", TB_LIST, "--top-module", TOP, "--Mdir", out]
    if coverage:
        command += run_tests.COVERAGE_FLAGS
    command += [f"-G{name}={value}" for name, value in build.parameters().items()]
    log = build_dir / "logs" / f"verilator_{build.name}.log"
    code, compiled.seconds = run_command(command, log, COMPILE_LIMIT_S)
    compiled.ok = code == 0 and (out / f"V{TOP}").exists()
    if not compiled.ok:
        compiled.problem = f"Verilator build failed: {last_line(log, run_tests.ERROR_PATTERN)}"


def run_verilator(scene, build_dir, limit, trace, coverage):
    binary = build_dir / "verilator" / scene.build.name / f"V{TOP}"
    log = build_dir / "runs" / f"{scene.folder.name}.verilator.log"
    data = build_dir / "coverage" / f"{scene.folder.name}.dat"
    command = [binary, f"+scene={scene.folder}", "+verilator+rand+reset+2",
               f"+verilator+seed+{max(scene.seed, 1)}"]
    if trace:
        command.append("+trace")
    if coverage:
        data.parent.mkdir(parents=True, exist_ok=True)
        data.unlink(missing_ok=True)
        command.append(f"+verilator+coverage+file+{data}")
    code, seconds = run_command(command, log, limit)
    status, reason = judge(code, log, limit)
    if coverage and status != "PASS":
        data.unlink(missing_ok=True)
    return status, reason, seconds, log


def run_sim4(scene, build_dir, limit, trace, rtl_list):
    log = build_dir / "runs" / f"{scene.folder.name}.sim4.log"
    command = [run_tests.SIM4, "-f", rtl_list, "-f", TB_LIST, "--top", TOP,
               "--seed", max(scene.seed, 1), "--cache", build_dir / "sim4" / scene.build.name]
    for module in engine_modules(rtl_list):
        command += ["--random-init", module]
    for name, value in scene.build.parameters().items():
        command += ["-G", f"{name}={value}"]
    command.append(f"+scene={scene.folder}")
    if trace:
        command.append("+trace")
    code, seconds = run_command(command, log, limit)
    return (*judge(code, log, limit), seconds, log)


def main():
    parser = run_tests.argument_parser(__doc__, REGRESSION, ROOT / "build" / "hist", RTL_LIST,
                                       "beat")
    args = parser.parse_args()
    build_dir = Path(args.build_dir).resolve()
    simulators = SIMULATORS if args.sim == "both" else (args.sim,)
    rtl_list = Path(args.rtl_list).resolve()

    try:
        scenes = read_regression(Path(args.tests))
    except (OSError, ValueError) as error:
        print(f"cannot read the test list: {error}")
        print("0 passed, 1 failed")
        return 1
    known = run_tests.read_known_issues(KNOWN_ISSUES)
    if args.only:
        scenes = [scene for scene in scenes if scene.name == args.only]
        if not scenes:
            print(f"no scene named {args.only} in {args.tests}")
            print("0 passed, 1 failed")
            return 1
    workers = max(args.j, 1)
    coverage = args.coverage and "verilator" in simulators
    build_jobs = max(1, min(2, workers // 4))
    builds = {}
    for scene in scenes:
        builds.setdefault(scene.build, Compiled())

    results = []
    printing = threading.Lock()
    counts = {"passed": 0, "failed": 0, "known": 0, "unexpected": 0}
    started = time.time()

    def report(result):
        name = known_name(known, result.scene, result.simulator)
        note = ""
        with printing:
            results.append(result)
            if result.status == "FAIL" and name:
                result.status = "KNOWN"
                counts["known"] += 1
                note = f"known issue: {known[name]}"
            elif result.status == "FAIL":
                counts["failed"] += 1
                note = result.reason
            else:
                counts["passed"] += 1
                if name:
                    counts["unexpected"] += 1
                    note = f"passes now, listed in known_issues.txt as {name}"
            print(f"{result.scene.name:24s} s{result.scene.seed:<4d} {result.scene.build.name:22s} "
                  f"{result.simulator:9s} {result.status:5s} {result.seconds:8.1f}s  {note}".rstrip(),
                  flush=True)
            if result.status != "PASS" and result.log:
                print(f"{'':30s} log: {result.log}", flush=True)

    def run(scene, simulator):
        if scene.problem:
            report(Result(scene, simulator, "FAIL", 0.0, scene.problem))
            return
        if simulator == "verilator":
            compiled = builds[scene.build]
            if not compiled.ok:
                report(Result(scene, simulator, "FAIL", 0.0, compiled.problem))
                return
            outcome = run_verilator(scene, build_dir, args.timeout, args.trace, coverage)
        else:
            outcome = run_sim4(scene, build_dir, args.timeout, args.trace, rtl_list)
        status, reason, seconds, log = outcome
        report(Result(scene, simulator, status, seconds, reason, log))

    tasks = []
    build_tasks = {}
    if "verilator" in simulators:
        for build, compiled in builds.items():
            build_tasks[build] = Task(
                f"verilator {build.name}",
                lambda build=build, compiled=compiled: verilator_build(
                    build, build_dir, compiled, rtl_list, coverage, build_jobs),
                GUESS_BUILD_S, slots=min(build_jobs, workers))
    generated = {}
    for scene in scenes:
        generated[id(scene)] = Task(f"gen {scene.name} {scene.build.name} s{scene.seed}",
                                    lambda scene=scene: generate(scene, build_dir),
                                    GUESS_GENERATE_S)
    tasks += list(build_tasks.values()) + list(generated.values())

    # The first four-state run of a build fills the simulator's cache alone,
    # and the build's other runs wait for it
    sim4_first = {}
    for scene in scenes:
        for simulator in simulators:
            needs = [generated[id(scene)]]
            estimate = GUESS_RUN_S[simulator]
            if simulator == "verilator":
                needs.append(build_tasks[scene.build])
            elif scene.build in sim4_first:
                needs.append(sim4_first[scene.build])
            else:
                estimate += GUESS_SIM4_COMPILE_S
            task = Task(f"{simulator} {scene.name} {scene.build.name} s{scene.seed}",
                        lambda scene=scene, simulator=simulator: run(scene, simulator),
                        estimate, needs)
            if simulator == "sim4" and scene.build not in sim4_first:
                sim4_first[scene.build] = task
            tasks.append(task)
    schedule(tasks, workers)

    print(f"{len(results)} runs in {time.time() - started:.0f}s with -j {workers}, "
          f"{len(build_tasks)} Verilator builds")
    if counts["known"] or counts["unexpected"]:
        print(f"{counts['known']} known issues failed as listed, "
              f"{counts['unexpected']} listed known issues passed")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
