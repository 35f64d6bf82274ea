#!/usr/bin/env python3
"""Top-level regression: generate the scenes, build the testbench, run every scene in both simulators."""

import argparse
import os
import re
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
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
    lock: threading.Lock = field(default_factory=threading.Lock)
    warmed: bool = False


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
    return time.time() - start


def verilator_build(build, build_dir, compiled, rtl_list, coverage, jobs):
    out = build_dir / "verilator" / build.name
    out.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-j", jobs,
               "--timescale", "1ns/1ps", "--x-initial", "unique", "--x-assign", "unique",
               "-f", rtl_list, "-f", TB_LIST, "--top-module", "bsu_tb", "--Mdir", out]
    if coverage:
        command += COVERAGE_FLAGS
    command += [f"-G{name}={value}" for name, value in build.parameters().items()]
    code, _ = run_command(command, build_dir / "logs" / f"verilator_{build.name}.log",
                          COMPILE_LIMIT_S)
    compiled.ok = code == 0 and (out / "Vbsu_tb").exists()
    if not compiled.ok:
        compiled.problem = (f"Verilator build failed: "
                            f"{last_line(build_dir / 'logs' / f'verilator_{build.name}.log', ERROR_PATTERN)}")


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


def known_reason(known, scene, simulator):
    build = f"{scene.name}@{scene.build.name}"
    for name in (f"{build}:{simulator}", build, f"{scene.name}:{simulator}", scene.name):
        if name in known:
            return name
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", choices=("verilator", "sim4", "both"), default="both")
    parser.add_argument("--only", help="run only this scene name")
    parser.add_argument("--tests", default=str(REGRESSION), help="test list to read")
    parser.add_argument("-j", type=int, default=min(os.cpu_count() or 2, 8),
                        help="parallel runs (default: CPU count, at most 8)")
    parser.add_argument("--build-dir", default=str(ROOT / "build"))
    parser.add_argument("--timeout", type=int, default=RUN_LIMIT_S,
                        help="wall-clock limit per run in seconds")
    parser.add_argument("--rtl-list", default=str(RTL_LIST), help="design file list")
    parser.add_argument("--trace", action="store_true", help="print every record and access")
    parser.add_argument("--coverage", action=argparse.BooleanOptionalAction, default=True,
                        help="Verilator builds count lines, branches and cover points "
                             "into BUILD/coverage (on by default)")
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
    if coverage and not args.only:
        for stale in (build_dir / "coverage").glob("*.dat"):
            stale.unlink()

    # Scenes and builds
    with ThreadPoolExecutor(max_workers=workers) as pool:
        list(pool.map(lambda scene: generate(scene, build_dir), active))
    builds = {}
    for scene in active:
        builds.setdefault(scene.build, Compiled())
    if "verilator" in simulators:
        # Builds in parallel share the -j budget between them
        parallel = min(workers, len(builds) or 1)
        jobs = max(workers // parallel, 1)
        with ThreadPoolExecutor(max_workers=parallel) as pool:
            list(pool.map(lambda item: verilator_build(item[0], build_dir, item[1], rtl_list,
                                                       coverage, jobs),
                          builds.items()))

    def run(job):
        scene, simulator = job
        if scene.problem:
            return Result(scene, simulator, "FAIL", 0.0, scene.problem)
        compiled = builds[scene.build]
        if simulator == "verilator":
            if not compiled.ok:
                return Result(scene, simulator, "FAIL", 0.0, compiled.problem)
            status, reason, seconds, log = run_verilator(scene, build_dir, args.timeout, args.trace,
                                                         coverage)
        else:
            # The first run of a build fills the simulator's cache alone
            with compiled.lock:
                if not compiled.warmed:
                    compiled.warmed = True
                    status, reason, seconds, log = run_sim4(scene, build_dir, args.timeout,
                                                            args.trace, rtl_list)
                    return Result(scene, simulator, status, seconds, reason, log)
            status, reason, seconds, log = run_sim4(scene, build_dir, args.timeout, args.trace,
                                                    rtl_list)
        return Result(scene, simulator, status, seconds, reason, log)

    jobs = [(scene, simulator) for scene in active for simulator in simulators]
    passed = failed = known_failed = unexpected = 0
    with ThreadPoolExecutor(max_workers=workers) as pool:
        for result in pool.map(run, jobs):
            name = known_reason(known, result.scene, result.simulator)
            note = ""
            if result.status == "FAIL" and name:
                result.status = "KNOWN"
                known_failed += 1
                note = f"known issue: {known[name]}"
            elif result.status == "FAIL":
                failed += 1
                note = result.reason
            else:
                passed += 1
                if name:
                    unexpected += 1
                    note = f"unexpected pass, listed in known_issues.txt as {name}"
            print(f"{result.scene.name:16s} s{result.scene.seed:<4d} {result.scene.build.name:16s} "
                  f"{result.simulator:9s} "
                  f"{result.status:5s} {result.seconds:8.1f}s  {note}".rstrip(), flush=True)
            if result.status != "PASS" and result.log:
                print(f"{'':22s} log: {result.log}", flush=True)

    if known_failed or unexpected:
        print(f"{known_failed} known issues failed as listed, {unexpected} unexpected passes")
    summary = f"{passed} passed, {failed} failed"
    if skipped:
        summary += f", {skipped} skipped"
    print(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
