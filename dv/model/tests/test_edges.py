"""Scenes at frame boundaries: each change must show on both sides of the
frame-start beat, and each enable write or restart must decide the
outcome."""

import copy

import pytest

from bsu_model import regs
from bsu_model.arith import summarize
from bsu_model.build import Build
from bsu_model.fields import FRAME_START, LINE_END, PIXEL_END, Echo
from bsu_model.ingress import (DISABLE, EXTRA_ECHO, LONG_LINE, SHORT_LINE,
                               TRUNCATED)
from bsu_model.model import beat_cycles, run_scene
from bsu_model.scene import SceneError
from bsu_model.scenes import build_scene, edges, matrix
from bsu_model.scenes.builder import scene_config
from bsu_model.scenes.directed import pileup
from bsu_model.scoring import score_frame

from beat_lists import frames_of

BUILDS = [Build(2, 512, 3, 2), Build(4, 512, 3, 1), Build(1, 64, 1, 2),
          Build(4, 1024, 4, 2)]


def rows_of(records, wanted):
    return [word for word in records if (word >> 51) & 0x3FF in wanted]


def records(build, head, config, pixels):
    return score_frame(build, head, config, pixels, True).records


@pytest.mark.parametrize("build", BUILDS, ids=str)
def test_commit_edge_changes_show_on_both_sides(build):
    seed = 7
    head, _ = matrix.heads_of(build, seed)
    scene = edges.build_commit_edge("commit_edge", build, seed)
    steps = edges.edge_steps(scene_config(*edges.EDGE_SHAPE,
                                          mode=matrix.MODE_FLAG))
    frames = frames_of(scene.epochs[0].heads[head])
    assert len(frames) == len(steps)
    assert all(line[0] == 0 for line in scene.stats[head][0])
    radius = build.radius
    for number in range(1, len(steps)):
        old, new = steps[number - 1], steps[number]
        if (old.rows, old.cols) != (new.rows, new.cols):
            continue
        flushed = range(old.rows - radius, old.rows)
        first = range(radius)
        before, after = frames[number - 1], frames[number]
        assert rows_of(records(build, head, old, before), flushed) != \
            rows_of(records(build, head, new, before), flushed), \
            f"step {number}: the flushed rows do not show the change"
        assert rows_of(records(build, head, new, after), first) != \
            rows_of(records(build, head, old, after), first), \
            f"step {number}: the first rows do not show the change"


@pytest.mark.parametrize("build", BUILDS, ids=str)
def test_commit_edge_classifier_switches_at_the_frame_start_beat(build):
    seed = 7
    head, _ = matrix.heads_of(build, seed)
    scene = edges.build_commit_edge("commit_edge", build, seed)
    steps = edges.edge_steps(scene_config(*edges.EDGE_SHAPE,
                                          mode=matrix.MODE_FLAG))
    frames = frames_of(scene.epochs[0].heads[head])
    switched = 0
    for number in range(1, len(steps)):
        old, new = steps[number - 1], steps[number]
        first = frames[number][0]
        last = frames[number - 1][-1]
        if summarize(first, old) == summarize(first, new):
            continue
        switched += 1
        # The last pixel of the frame before has the same borderline beats,
        # so the two sides of the frame start are classified differently
        assert summarize(last, old) != summarize(last, new)
        if old.itable != new.itable:
            continue
        # Pixel (0, 0) classified with the old set would change the
        # records of its neighbours
        saturated = summarize(first, old) is not None
        stand_in = [pileup(echo.range, echo.width) if saturated else
                    Echo(range=echo.range, amp=0, width=echo.width)
                    for echo in first]
        wrong = [stand_in] + frames[number][1:]
        own = records(build, head, new, frames[number])
        mixed = records(build, head, new, wrong)
        neighbours = {word for word in own if (word >> 41) & 0x3FF
                      or (word >> 51) & 0x3FF}
        assert neighbours != {word for word in mixed if (word >> 41) & 0x3FF
                              or (word >> 51) & 0x3FF}, \
            f"step {number}: pixel (0, 0) decides nothing"
    assert switched >= 4


def anchored(scene):
    return [access for access in scene.epochs[0].apb if access.anchor]


def shifted(scene, access, step):
    variant = copy.deepcopy(scene)
    index = scene.epochs[0].apb.index(access)
    moved = variant.epochs[0].apb[index]
    head, beat = moved.anchor
    moved.anchor = (head, beat + step)
    # The variant's reads take whatever the model gives them
    for read in variant.epochs[0].apb:
        if read.kind == "R":
            read.data = None
    run_scene(variant)
    return variant


@pytest.mark.parametrize("build", BUILDS[:2], ids=str)
def test_enable_edges_each_write_decides_the_frames(build):
    seed = 5
    head, other = matrix.heads_of(build, seed)
    scene = edges.build_enable_edges("enable_edges", build, seed)
    stats = scene.stats[head][0]
    assert [line[1] for line in stats] == [0] * 5 + [DISABLE, 0] * 2
    writes = anchored(scene)
    assert len(writes) == 7
    # ENABLE on a frame-start beat, on the beat after one, and on the
    # frame-start beat after a disable each decide whether a frame begins
    deciding = 0
    for access in writes:
        changed = False
        for step in (1, -1):
            try:
                variant = shifted(scene, access, step)
            except SceneError:
                continue
            changed |= variant.stats[head] != scene.stats[head]
        deciding += changed
    assert deciding >= 4
    reads = {access.addr: access.data for access in scene.epochs[0].apb
             if access.kind == "R"}
    assert reads[regs.IRQ_STATUS] & 1 << (4 + head) == 0
    for offset in regs.ERRORS[:-1]:
        assert reads[regs.head_address(head, offset)] == 0
    assert reads[regs.head_address(head, regs.ERRORS[-1])] == 2
    if other is not None:
        assert all(line[0] == 0 for line in scene.stats[other][0])


@pytest.mark.parametrize("build", BUILDS, ids=str)
def test_abort_restart_frames_all_begin(build):
    seed = 3
    head, other = matrix.heads_of(build, seed)
    scene = edges.build_abort_restart("abort_restart", build, seed)
    causes = [line[1] for line in scene.stats[head][0]]
    rows = edges.restart_rows(build)
    per_cause = 2 * len(rows)
    for cause in (EXTRA_ECHO, SHORT_LINE, LONG_LINE, DISABLE):
        assert causes.count(cause) == per_cause
    # Every abort is followed by a complete frame
    for number, cause in enumerate(causes):
        if cause:
            assert causes[number + 1] == 0
    # Truncations that commit a set armed in the cut frame, back and forth
    assert causes.count(TRUNCATED) == 2 * len(rows)
    assert len(causes) == 4 * per_cause * 2 + 4 * len(rows) + 4 * len(rows)
    removed = [line[5] for line in scene.stats[head][0][-4 * len(rows):]]
    assert any(removed[1::4]) and not any(removed[3::4])
    if other is not None:
        assert all(line[0] == 0 for line in scene.stats[other][0])


# Rate rule for a frame narrower than the one before it
FIFO_PIXELS = 8


def frame_timing(beats):
    """Per frame started: columns, pixel-end cycles and line-end cycles."""
    cycles = beat_cycles(beats)
    frames = []
    for beat, cycle in zip(beats, cycles):
        if beat.tuser & FRAME_START:
            frames.append({"start": cycle, "pixels": [], "lines": [],
                           "cols": None})
        if not frames or not beat.tuser & PIXEL_END:
            continue
        frame = frames[-1]
        frame["pixels"].append(cycle)
        if beat.tuser & LINE_END and len(frame["pixels"]) > 1:
            frame["lines"].append(cycle)
            frame.setdefault("ends", []).append(len(frame["pixels"]))
    # The width shows in two lines of equal length; a short line may be an
    # error
    for frame in frames:
        ends = frame.get("ends", [])
        if len(ends) >= 2 and ends[1] == 2 * ends[0]:
            frame["cols"] = ends[0]
    return frames


def rate_violations(build, beats):
    """Narrower frames whose first R rows come faster than the rule allows,
    allowing the pixel FIFO's burst for a frame cut short."""
    radius, heads = build.radius, build.num_heads
    found = []
    frames = frame_timing(beats)
    for before, frame in zip(frames, frames[1:]):
        # A frame cut in its first line shows no width
        wide, cols = before["cols"], frame["cols"]
        if not wide or not cols or len(before["lines"]) < 2 or cols >= wide:
            continue
        line_time = before["lines"][-1] - before["lines"][-2]
        if frame["start"] - before["lines"][-1] >= radius * line_time:
            continue
        bound = heads * (2 + wide / cols)
        if wide > cols * (radius * cols - 1):
            bound = max(bound, heads * (1 + radius * wide /
                                        (radius * cols - 1)))
        pixels = frame["pixels"][:radius * cols]
        slack = 0 if len(pixels) == radius * cols else FIFO_PIXELS
        elapsed = pixels[-1] - frame["start"] if pixels else 0
        if elapsed < (len(pixels) - 1 - slack) * bound:
            found.append((frame["start"], wide, cols, len(pixels), elapsed,
                          bound))
    return found


RATE_SCENES = ["commit_edge", "enable_edges", "abort_restart", "error_matrix",
               "truncate_rows", "reconfig_b2b", "enable_toggle",
               "commit_race", "ghost_last"]


@pytest.mark.parametrize("name", RATE_SCENES)
@pytest.mark.parametrize("build", [Build(2, 512, 3, 2), Build(4, 512, 3, 2),
                                   Build(4, 512, 3, 1)], ids=str)
def test_scenes_keep_the_rate_rule(name, build):
    builders = {"commit_edge": edges.build_commit_edge,
                "enable_edges": edges.build_enable_edges,
                "abort_restart": edges.build_abort_restart}
    for seed in (1, 2):
        if name in builders:
            scene = builders[name](name, build, seed)
        else:
            scene = build_scene(name, build, seed)
        for head in range(build.num_heads):
            beats = scene.epochs[0].heads[head]
            assert rate_violations(build, beats) == [], (head, seed)
