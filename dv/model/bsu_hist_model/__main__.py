"""Command line: list, generate and re-check scenes."""

import argparse
import sys

from bsu_model.questions import SpecQuestion

from .build import Build
from .model import run_scene
from .scene import SceneError, read_scene, write_scene
from .scenes import SCENES, build_scene


def generate(args):
    build = Build(args.heads, args.group, args.bins, args.echoes,
                  args.max_cols)
    scene = build_scene(args.name, build, args.seed)
    write_scene(scene, args.folder)
    beats = sum(len(beats) for epoch in scene.epochs for beats in epoch.heads)
    expected = sum(len(part) for head in scene.expect for part in head)
    frames = sum(len(part) for head in scene.stats for part in head)
    print(f"{args.name} seed {args.seed}: {beats} beats in, {expected} "
          f"beats out, {frames} frames, watchdog {scene.watchdog}")


def check(args):
    """Recompute a folder's expected files from its stimulus."""
    written = read_scene(args.folder)
    scene = read_scene(args.folder)
    scene.watchdog = written.watchdog
    run_scene(scene)
    problems = []
    for head in range(scene.build.num_heads):
        for what in ("expect", "stats", "errors"):
            if getattr(scene, what)[head] != getattr(written, what)[head]:
                problems.append(f"{what}{head}.txt differs")
    if scene.latency and scene.latency_limit != written.latency_limit:
        problems.append("latency limit differs")
    for problem in problems:
        print(problem)
    print("ok" if not problems else "mismatch")
    return 1 if problems else 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="bsu_hist_model")
    commands = parser.add_subparsers(dest="command", required=True)

    gen = commands.add_parser("gen", help="write a scene folder")
    gen.add_argument("name")
    gen.add_argument("folder")
    gen.add_argument("--heads", type=int, default=2)
    gen.add_argument("--group", type=int, default=16)
    gen.add_argument("--bins", type=int, default=512)
    gen.add_argument("--echoes", type=int, default=3)
    gen.add_argument("--max-cols", type=int, default=512)
    gen.add_argument("--seed", type=int, default=1)

    commands.add_parser("list", help="print the scene names")

    recheck = commands.add_parser("check", help="re-run a scene folder")
    recheck.add_argument("folder")

    args = parser.parse_args(argv)
    try:
        if args.command == "list":
            for name in SCENES:
                print(name)
            return 0
        if args.command == "check":
            return check(args)
        generate(args)
        return 0
    except (SceneError, SpecQuestion, ValueError) as error:
        print(f"bsu_hist_model: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
