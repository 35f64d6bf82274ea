#!/usr/bin/env python3
"""Top-level regression: generate the scenes, build the testbench, run every scene in both simulators."""

import argparse
import json
import os
import re
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
MODEL_DIR = ROOT / "dv" / "model"
REGRESSION = ROOT / "dv" / "tests" / "regression.txt"
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
RTL_LIST = ROOT / "rtl" / "bsu_rtl.f"
TB_LIST = ROOT / "dv" / "tb" / "bsu_tb.f"
SIM4 = ROOT / "tools" / "sim4"
SIMULATORS = ("verilator", "sim4")

GENERATE_LIMIT_S = 600
COMPILE_LIMIT_S = 1800
RUN_LIMIT_S = 3600

# Seconds of the last runs, which order the next ones
TIMES_FILE = "run_times.json"

# First guesses without a times file: seconds per thousand scene cycles and
# head, and for a Verilator build
GUESS_MS_PER_KCYCLE = {"verilator": 13.0, "sim4": 4.0}
GUESS_GENERATE_S = 20.0
GUESS_BUILD_S = 120.0
GUESS_SIM4_COMPILE_S = 30.0

ERROR_PATTERN = re.compile(r"%Error|assertion \S+ failed|FATAL", re.IGNORECASE)

# Line, branch and cover-point counters of the Verilator builds
COVERAGE_FLAGS = ("--coverage-line", "--coverage-user", ROOT / "dv" / "coverage.vlt")


@dataclass(frozen=True)
class Build:
    heads: int
    max_cols: int
    echoes: int
    radius: int

    @property
    def name(self):
        return f"h{self.heads}_c{self.max_cols}_e{self.echoes}_r{self.radius}"

    def parameters(self):
        return {"NUM_HEADS": self.heads, "MAX_COLS": self.max_cols,
                "ECHOES": self.echoes, "KERNEL_RADIUS": self.radius}


@dataclass
class Scene:
    name: str
    build: Build
    seed: int
    later: bool
    folder: Path = None
    problem: str = ""
    generate_s: float = 0.0


@dataclass
class Result:
    scene: Scene
    simulator: str
    status: str
    seconds: float
    reason: str = ""
    log: Path = None


@dataclass
class Compiled:
    ok: bool = False
    problem: str = ""
    seconds: float = 0.0


@dataclass
class Task:
    name: str
    action: object
    estimate: float
    needs: list = field(default_factory=list)
    slots: int = 1
    done: bool = False


def read_regression(path):
    scenes = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        later = words[-1] == "later"
        if later:
            words = words[:-1]
        if len(words) != 6:
            raise ValueError(f"{path}:{number}: expected 'scene heads max_cols echoes radius seed [later]'")
        name, *numbers = words
        heads, max_cols, echoes, radius, seed = (int(value) for value in numbers)
        scenes.append(Scene(name, Build(heads, max_cols, echoes, radius), seed, later))
    return scenes


def read_known_issues(path):
    """Names of known failures: scene or scene@build, optionally with :simulator."""
    known = {}
    if not path.exists():
        return known
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def run_command(command, log, limit, cwd=ROOT):
    """Runs a command into a log file; returns (exit code or None on time-out, seconds)."""
    start = time.time()
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as out:
        out.write(" ".join(str(part) for part in command) + "\n\n")
        out.flush()
        try:
            code = subprocess.run([str(part) for part in command], cwd=cwd, stdout=out,
                                  stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                  timeout=limit).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nwall-clock limit of {limit} s reached\n")
            code = None
        except OSError as error:
            out.write(f"\ncannot start: {error}\n")
            code = 127
    return code, time.time() - start


def last_line(log, pattern=None):
    """First line matching pattern, else the last line of the log."""
    lines = log.read_text(errors="replace").splitlines()[1:] if log.exists() else []
    if pattern is not None:
        for line in lines:
            if pattern.search(line):
                return line.strip()
    meaningful = [line.strip() for line in lines if line.strip()]
    return meaningful[-1] if meaningful else "no output"


def judge(code, log, limit):
    """PASS only with exit code 0, a TEST PASSED line and no error line."""
    if code is None:
        return "FAIL", f"wall-clock limit of {limit} s reached"
    text = log.read_text(errors="replace") if log.exists() else ""
    lines = text.splitlines()
    failed = [line for line in lines if line.startswith("TEST FAILED")]
    if failed:
        return "FAIL", failed[0]
    errors = [line.strip() for line in lines[1:] if ERROR_PATTERN.search(line)]
    if code != 0:
        return "FAIL", errors[0] if errors else f"exit code {code}: {last_line(log)}"
    if "TEST PASSED" not in lines:
        return "FAIL", "no TEST PASSED line"
    if errors:
        return "FAIL", errors[0]
    return "PASS", ""


def generate(scene, build_dir):
    scene.folder = build_dir / "scenes" / f"{scene.name}_{scene.build.name}_s{scene.seed}"
    log = build_dir / "logs" / f"gen_{scene.folder.name}.log"
    command = [sys.executable, "-m", "bsu_model", "gen", scene.name, scene.folder,
               "--heads", scene.build.heads, "--max-cols", scene.build.max_cols,
               "--echoes", scene.build.echoes, "--radius", scene.build.radius,
               "--seed", scene.seed]
    env = dict(os.environ, PYTHONPATH=str(MODEL_DIR))
    start = time.time()
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as out:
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
    scene.generate_s = time.time() - start


def verilator_build(build, build_dir, compiled, rtl_list, coverage, jobs):
    out = build_dir / "verilator" / build.name
    out.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-j", jobs,
               "--timescale", "1ns/1ps", "--x-initial", "unique", "--x-assign", "unique",
               "-f", rtl_list, "-f", TB_LIST, "--top-module", "bsu_tb", "--Mdir", out]
    if coverage:
        command += COVERAGE_FLAGS
    command += [f"-G{name}={value}" for name, value in build.parameters().items()]
    log = build_dir / "logs" / f"verilator_{build.name}.log"
    code, compiled.seconds = run_command(command, log, COMPILE_LIMIT_S)
    compiled.ok = code == 0 and (out / "Vbsu_tb").exists()
    if not compiled.ok:
        compiled.problem = f"Verilator build failed: {last_line(log, ERROR_PATTERN)}"


def coverage_file(scene, build_dir):
    return build_dir / "coverage" / f"{scene.folder.name}.dat"


def run_verilator(scene, build_dir, limit, trace, coverage):
    binary = build_dir / "verilator" / scene.build.name / "Vbsu_tb"
    log = build_dir / "runs" / f"{scene.folder.name}.verilator.log"
    command = [binary, f"+scene={scene.folder}", "+verilator+rand+reset+2",
               f"+verilator+seed+{max(scene.seed, 1)}"]
    if trace:
        command.append("+trace")
    if coverage:
        # Without the plusarg the counters would land in the working directory
        data = coverage_file(scene, build_dir)
        data.parent.mkdir(parents=True, exist_ok=True)
        data.unlink(missing_ok=True)
        command.append(f"+verilator+coverage+file+{data}")
    code, seconds = run_command(command, log, limit)
    status, reason = judge(code, log, limit)
    if coverage and status != "PASS":
        # Only passing runs count towards coverage
        coverage_file(scene, build_dir).unlink(missing_ok=True)
    return status, reason, seconds, log


def run_sim4(scene, build_dir, limit, trace, rtl_list):
    log = build_dir / "runs" / f"{scene.folder.name}.sim4.log"
    command = [SIM4, "-f", rtl_list, "-f", TB_LIST, "--top", "bsu_tb",
               "--seed", max(scene.seed, 1), "--cache", build_dir / "sim4" / scene.build.name,
               "--random-init", "bsu_top"]
    for name, value in scene.build.parameters().items():
        command += ["-G", f"{name}={value}"]
    command.append(f"+scene={scene.folder}")
    if trace:
        command.append("+trace")
    code, seconds = run_command(command, log, limit)
    return (*judge(code, log, limit), seconds, log)


def schedule(tasks, workers):
    """Runs tasks on worker threads. The ready task with the longest path to
    the end goes first, so long chains start early and every slot stays busy.
    Estimates may be functions, because a run's length is known only once
    its scene is written."""
    followers = {id(task): [] for task in tasks}
    for task in tasks:
        for need in task.needs:
            followers[id(need)].append(task)
    waiting = list(tasks)
    free = workers
    condition = threading.Condition()

    def pick():
        paths = {}

        def path(task):
            if id(task) not in paths:
                cost = task.estimate() if callable(task.estimate) else task.estimate
                paths[id(task)] = cost + max((path(after) for after in followers[id(task)]),
                                             default=0.0)
            return paths[id(task)]

        ready = [task for task in waiting
                 if task.slots <= free and all(need.done for need in task.needs)]
        return max(ready, key=path) if ready else None

    def worker():
        nonlocal free
        while True:
            with condition:
                while True:
                    if not waiting:
                        return
                    task = pick()
                    if task:
                        waiting.remove(task)
                        free -= task.slots
                        break
                    condition.wait()
            try:
                task.action()
            finally:
                with condition:
                    task.done = True
                    free += task.slots
                    condition.notify_all()

    threads = [threading.Thread(target=worker, daemon=True) for _ in range(workers)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()


def scene_cycles(scene):
    """Cycles a scene runs. The model sets the watchdog to twice that plus
    20000 cycles."""
    try:
        for line in (scene.folder / "control.txt").read_text().splitlines():
            words = line.split()
            if words[:1] == ["watchdog"]:
                return max(int(words[1]) - 20000, 0) / 2
    except (OSError, ValueError, IndexError, TypeError):
        pass
    return 100000


def read_times(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError):
        return {}


def known_reason(known, scene, simulator):
    build = f"{scene.name}@{scene.build.name}"
    for name in (f"{build}:{simulator}", build, f"{scene.name}:{simulator}", scene.name):
        if name in known:
            return name
    return None


def argument_parser(description, tests, build_dir, rtl_list, traced):
    """Options of a top-level runner; the engine's runner takes the same ones."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--sim", choices=("verilator", "sim4", "both"), default="both")
    parser.add_argument("--only", help="run only this scene name")
    parser.add_argument("--tests", default=str(tests), help="test list to read")
    parser.add_argument("-j", type=int, default=min(os.cpu_count() or 2, 8),
                        help="parallel runs (default: CPU count, at most 8)")
    parser.add_argument("--build-dir", default=str(build_dir))
    parser.add_argument("--timeout", type=int, default=RUN_LIMIT_S,
                        help="wall-clock limit per run in seconds")
    parser.add_argument("--rtl-list", default=str(rtl_list), help="design file list")
    parser.add_argument("--trace", action="store_true", help=f"print every {traced} and access")
    parser.add_argument("--coverage", action=argparse.BooleanOptionalAction, default=True,
                        help="Verilator builds count lines, branches and cover points "
                             "into BUILD/coverage (on by default)")
    return parser


def main():
    parser = argument_parser(__doc__, REGRESSION, ROOT / "build", RTL_LIST, "record")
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
    known = read_known_issues(KNOWN_ISSUES)
    if args.only:
        scenes = [scene for scene in scenes if scene.name == args.only]
        if not scenes:
            print(f"no scene named {args.only} in {args.tests}")
            print("0 passed, 1 failed")
            return 1
    active = [scene for scene in scenes if not scene.later]
    skipped = (len(scenes) - len(active)) * len(simulators)
    workers = max(args.j, 1)
    coverage = args.coverage and "verilator" in simulators

    # A full run replaces the coverage data of earlier runs
    full = not args.only and Path(args.tests).resolve() == REGRESSION.resolve()
    if coverage and full:
        for stale in (build_dir / "coverage").glob("*.dat"):
            stale.unlink()

    # One task per scene, build and run
    times_path = build_dir / TIMES_FILE
    times = read_times(times_path)
    started = time.time()
    build_jobs = max(1, min(2, workers // 4))
    builds = {}
    for scene in active:
        builds.setdefault(scene.build, Compiled())

    results = []
    printing = threading.Lock()
    counts = {"passed": 0, "failed": 0, "known": 0, "unexpected": 0}

    def report(result):
        name = known_reason(known, result.scene, result.simulator)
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
                    note = f"unexpected pass, listed in known_issues.txt as {name}"
            print(f"{result.scene.name:16s} s{result.scene.seed:<4d} {result.scene.build.name:16s} "
                  f"{result.simulator:9s} "
                  f"{result.status:5s} {result.seconds:8.1f}s  {note}".rstrip(), flush=True)
            if result.status != "PASS" and result.log:
                print(f"{'':22s} log: {result.log}", flush=True)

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

    def run_key(scene, simulator):
        return f"{simulator} {scene.name} {scene.build.name} s{scene.seed}"

    def guess(scene, simulator, compile_s=0.0):
        if run_key(scene, simulator) in times:
            return times[run_key(scene, simulator)]
        cycles = scene_cycles(scene) if scene.folder else 100000
        return GUESS_MS_PER_KCYCLE[simulator] * cycles / 1000 * scene.build.heads + compile_s

    tasks = []
    build_tasks = {}
    if "verilator" in simulators:
        for build, compiled in builds.items():
            build_tasks[build] = Task(
                f"verilator {build.name}",
                lambda build=build, compiled=compiled: verilator_build(
                    build, build_dir, compiled, rtl_list, coverage, build_jobs),
                times.get(f"build {build.name}", GUESS_BUILD_S), slots=min(build_jobs, workers))
    generated = {}
    for scene in active:
        key = f"gen {scene.name} {scene.build.name} s{scene.seed}"
        generated[id(scene)] = Task(key, lambda scene=scene: generate(scene, build_dir),
                                    times.get(key, GUESS_GENERATE_S))
    tasks += list(build_tasks.values()) + list(generated.values())

    # The first four-state run of each build fills the simulator's cache
    # alone, and the build's other runs wait for it
    sim4_first = {}
    for scene in active:
        for simulator in simulators:
            needs = [generated[id(scene)]]
            compile_s = 0.0
            if simulator == "verilator":
                needs.append(build_tasks[scene.build])
            elif scene.build in sim4_first:
                needs.append(sim4_first[scene.build])
            else:
                compile_s = GUESS_SIM4_COMPILE_S
            task = Task(run_key(scene, simulator),
                        lambda scene=scene, simulator=simulator: run(scene, simulator),
                        lambda scene=scene, simulator=simulator, compile_s=compile_s:
                        guess(scene, simulator, compile_s), needs)
            if simulator == "sim4" and scene.build not in sim4_first:
                sim4_first[scene.build] = task
            tasks.append(task)
    schedule(tasks, workers)
    wall = time.time() - started

    # Times for the next run's order
    for scene in active:
        if not scene.problem:
            times[f"gen {scene.name} {scene.build.name} s{scene.seed}"] = round(scene.generate_s, 1)
    for result in results:
        scene = result.scene
        if result.seconds:
            times[run_key(scene, result.simulator)] = round(result.seconds, 1)
    for build in build_tasks:
        if builds[build].ok:
            times[f"build {build.name}"] = round(builds[build].seconds, 1)
    try:
        times_path.parent.mkdir(parents=True, exist_ok=True)
        times_path.write_text(json.dumps(times, indent=0, sort_keys=True) + "\n")
    except OSError:
        pass

    longest = sorted(results, key=lambda result: -result.seconds)[:8]
    build_s = sum(compiled.seconds for compiled in builds.values())
    print(f"{len(results)} runs in {wall:.0f}s with -j {workers}, {len(build_tasks)} Verilator "
          f"builds took {build_s:.0f}s in all; longest runs:")
    for result in longest:
        print(f"  {result.scene.folder.name if result.scene.folder else result.scene.name} "
              f"{result.simulator} {result.seconds:.0f}s")
    if counts["known"] or counts["unexpected"]:
        print(f"{counts['known']} known issues failed as listed, "
              f"{counts['unexpected']} unexpected passes")
    summary = f"{counts['passed']} passed, {counts['failed']} failed"
    if skipped:
        summary += f", {skipped} skipped"
    print(summary)
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
