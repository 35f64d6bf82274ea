"""Command line: generate, list and re-check scenes."""

import argparse
import sys

from .build import Build
from .model import run_scene
from .questions import SpecQuestion
from .scene import SceneError, read_scene, write_scene
from .scenes import SCENES, build_scene


def generate(args):
    build = Build(args.heads, args.max_cols, args.echoes, args.radius)
    scene = build_scene(args.name, build, args.seed)
    write_scene(scene, args.outdir)
    beats = sum(len(beats) for epoch in scene.epochs for beats in epoch.heads)
    records = sum(len(part) for head in scene.records for part in head)
    frames = sum(len(part) for head in scene.stats for part in head)
    print(f"{args.name} seed {args.seed}: {beats} beats, {records} records, "
          f"{frames} frames, watchdog {scene.watchdog}")


def check(args):
    """Recompute a scene folder's expected files from its stimulus."""
    written = read_scene(args.folder)
    scene = read_scene(args.folder)
    run_scene(scene)
    problems = []
    for head in range(scene.build.num_heads):
        if scene.records[head] != written.records[head]:
            problems.append(f"expect{head}.txt differs")
        if scene.stats[head] != written.stats[head]:
            problems.append(f"stats{head}.txt differs")
    for problem in problems:
        print(problem)
    print("ok" if not problems else "mismatch")
    return 1 if problems else 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="bsu_model")
    commands = parser.add_subparsers(dest="command", required=True)

    gen = commands.add_parser("gen", help="write a scene folder")
    gen.add_argument("name")
    gen.add_argument("outdir")
    gen.add_argument("--heads", type=int, default=1)
    gen.add_argument("--max-cols", type=int, default=512)
    gen.add_argument("--echoes", type=int, default=3)
    gen.add_argument("--radius", type=int, default=2)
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
        print(f"bsu_model: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
