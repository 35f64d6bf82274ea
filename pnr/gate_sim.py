#!/usr/bin/env python3
"""Runs the synthesized netlist of the laid-out build in the four-state simulator: one scene, then a reset from X."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
CONFIG = ROOT / "pnr" / "config.mk"
SIM4 = ROOT / "tools" / "sim4"
TB_LIST = ROOT / "dv" / "tb" / "bsu_tb.f"
RUN_LIMIT_S = 7200
ERROR_PATTERN = re.compile(r"%Error|assertion \S+ failed|FATAL|TEST FAILED", re.IGNORECASE)
BUILD_NAMES = ("NUM_HEADS", "MAX_COLS", "ECHOES", "KERNEL_RADIUS")


def read_build(config):
    """The reduced build of the layout, from the BSU_ defaults of its config."""
    text = config.read_text()
    build = {}
    for name in BUILD_NAMES:
        match = re.search(rf"^BSU_{name}\s*\?=\s*([0-9]+)\s*$", text, re.M)
        if not match:
            raise SystemExit(f"gate_sim: no BSU_{name} in {config}")
        build[name] = int(match.group(1))
    return build


def kit_models(netlist_text):
    """Cell models of the kit, with the SRAM macros that the netlist holds."""
    kit = Path(os.environ.get("PDK_ROOT", "")) / "ihp-sg13g2" / "libs.ref"
    cells = kit / "sg13g2_stdcell" / "verilog"
    models = [cells / "sg13g2_udp.v", cells / "sg13g2_stdcell.v"]
    macros = sorted(set(re.findall(r"^\s*(RM_IHPSG13_1P_\w+)\s", netlist_text, re.M)))
    if macros:
        sram = kit / "sg13g2_sram" / "verilog"
        models.append(sram / "RM_IHPSG13_1P_core_behavioral_bm_bist.v")
        models += [sram / f"{macro}.v" for macro in macros]
    for model in models:
        if not model.exists():
            raise SystemExit(f"gate_sim: missing cell model {model} (PDK_ROOT)")
    return models, macros


def netlist_testbench(out):
    """The testbench list without files that bind into the RTL's hierarchy, which a netlist lacks."""
    kept = []
    for word in TB_LIST.read_text().split():
        path = ROOT / word
        if not word.startswith("+") and re.search(r"^\s*bind\s", path.read_text(), re.M):
            print(f"gate sim: {word} is left out, it binds into the RTL")
            continue
        kept.append(word if word.startswith("+") else str(path))
    listing = out / "tb.f"
    listing.write_text("\n".join(kept) + "\n")
    return listing


def run(command, log):
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as out:
        out.write(" ".join(str(part) for part in command) + "\n\n")
        out.flush()
        try:
            code = subprocess.run([str(part) for part in command], cwd=ROOT, stdout=out,
                                  stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                  timeout=RUN_LIMIT_S).returncode
        except subprocess.TimeoutExpired:
            return f"wall-clock limit of {RUN_LIMIT_S} s reached"
    lines = log.read_text(errors="replace").splitlines()[1:]
    errors = [line.strip() for line in lines if ERROR_PATTERN.search(line)]
    if code != 0:
        return errors[0] if errors else f"exit code {code}"
    if errors:
        return errors[0]
    if "TEST PASSED" not in lines:
        return "no TEST PASSED line"
    return ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="synthesized netlist of the laid-out build")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--scene", default="two_heads")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out = Path(args.build_dir).resolve()
    out.mkdir(parents=True, exist_ok=True)
    build = read_build(CONFIG)

    # Netlist under another name, behind the parameterized face
    text = Path(args.netlist).read_text()
    renamed, count = re.subn(r"^module bsu_top\b", "module bsu_top_gates", text, flags=re.M)
    if count != 1:
        print(f"gate_sim: expected one module bsu_top in {args.netlist}, found {count}")
        print("gate sim: FAILED")
        return 1
    (out / "bsu_top_gates.v").write_text(renamed)
    models, macros = kit_models(text)
    design = out / "gates.f"
    design.write_text("\n".join(str(path) for path in
                                [*models, ROOT / "rtl" / "bsu_pkg.sv", out / "bsu_top_gates.v",
                                 ROOT / "pnr" / "bsu_top_netlist.sv"]) + "\n")
    print(f"gate sim: {len(macros)} macro types, build "
          + " ".join(f"{name} {value}" for name, value in build.items()))

    # Every flop starts at x: no random start state is asked for.
    common = ["-nospecify", "-D", "FUNCTIONAL", "--seed", str(max(args.seed, 1))]
    for name, value in build.items():
        common += ["-G", f"{name}={value}"]

    # Scene
    scene = out / "scenes" / f"{args.scene}_s{args.seed}"
    generate = [sys.executable, "-m", "bsu_model", "gen", args.scene, scene,
                "--heads", build["NUM_HEADS"], "--max-cols", build["MAX_COLS"],
                "--echoes", build["ECHOES"], "--radius", build["KERNEL_RADIUS"],
                "--seed", args.seed]
    env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))
    log = out / "logs" / "generate.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as handle:
        generated = subprocess.run([str(part) for part in generate], cwd=ROOT, env=env,
                                   stdout=handle, stderr=subprocess.STDOUT).returncode
    results = {}
    if generated != 0:
        results["scene"] = f"scene generation failed (see {log})"
    else:
        results["scene"] = run([SIM4, "-f", design, "-f", netlist_testbench(out), "--top", "bsu_tb",
                                "--cache", out / "cache_scene", *common, f"+scene={scene}"],
                               out / "logs" / "scene.log")

    # Reset from x
    results["reset"] = run([SIM4, "-f", design, ROOT / "pnr" / "bsu_reset_tb.sv",
                            "--top", "bsu_reset_tb", "--cache", out / "cache_reset", *common],
                           out / "logs" / "reset.log")

    for name, problem in results.items():
        print(f"gate sim {name:6s} {'FAIL  ' + problem if problem else 'PASS'}")
    failed = sum(1 for problem in results.values() if problem)
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
