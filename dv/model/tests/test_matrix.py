"""Back-to-back, error, commit-race, ghost and reset scenes, and the model
features they rely on: exact drops, write strobes, writes placed on a beat
and several resets."""

import copy
import os

import pytest

from bsu_model import regs
from bsu_model.build import Build
from bsu_model.fields import FRAME_START, LINE_END, PIXEL_END
from bsu_model.ingress import (DISABLE, EXTRA_ECHO, LONG_LINE, OVERFLOW,
                               SHORT_LINE, TRUNCATED)
from bsu_model.model import beat_cycles, run_scene
from bsu_model.regs import RegisterFile
from bsu_model.scene import (Access, Beat, Epoch, Scene, SceneError,
                             read_scene, write_scene)
from bsu_model.scenes import build_scene, matrix
from bsu_model.scenes.directed import true_echo
from bsu_model.scoring import score_frame

from beat_lists import frames_of

TWO = Build(2, 512, 3, 2)
ECHO = true_echo(300, 40)


def stats_of(scene, head, epoch=0):
    return scene.stats[head][epoch]


def error_reads(scene, head):
    found = {}
    for access in scene.epochs[-1].apb:
        offset = access.addr - regs.head_address(head, 0)
        if access.kind == "R" and offset in regs.ERRORS:
            found[regs.ERRORS.index(offset) + 1] = access.data
    return found


# Model features
@pytest.mark.parametrize("strobes", [0x0, 0x1, 0x7, 0xE])
def test_partial_strobes_change_nothing(strobes):
    regs_file = RegisterFile(TWO)
    for addr, data in ((regs.head_address(0, regs.GEOMETRY), 16 | 8 << 16),
                       (regs.head_address(1, regs.CTRL), 1),
                       (regs.IRQ_ENABLE, 0x111),
                       (regs.head_address(0, regs.ERR_BASE), 0)):
        before = regs_file.read(addr)
        assert regs_file.write(addr, data, strobes) == 1
        assert regs_file.read(addr) == before


def test_write_in_the_acceptance_cycle_joins_the_commit():
    def scene_with(anchor_beat):
        build = Build(1, 512, 3, 2)
        beats = []
        for frame in range(3):
            for number in range(8 * 16):
                tuser = PIXEL_END | (LINE_END if number % 16 == 15 else 0)
                if number == 0:
                    tuser |= FRAME_START
                beats.append(Beat(200 if frame == 0 and number == 0 else
                                  (0 if number == 0 else 5),
                                  ECHO.pack(), tuser))
        base = regs.head_address(0, 0)
        apb = [Access("W", 0, base + regs.GEOMETRY, 16 | 8 << 16),
               Access("W", 0, base + regs.ARM, 1),
               Access("W", 0, base + regs.CTRL, 1),
               Access("W", 500, base + regs.ARM, 1),
               Access("W", 0, base + regs.GEOMETRY, 16 | 6 << 16,
                      anchor=(0, anchor_beat))]
        scene = Scene("anchor", build, [Epoch([beats], apb)])
        run_scene(scene)
        return [line[2] for line in scene.stats[0][0]]

    # Frame 1 starts at beat 128 and commits in the cycle after. A geometry
    # written in the acceptance cycle is part of that commit, one written on
    # the next beat waits in the shadow.
    assert scene_with(128) == [128, 96, 96]
    assert scene_with(129) == [128] * 3
    with pytest.raises(SceneError):
        scene_with(400)


# Scenes
@pytest.mark.parametrize("kind", ["narrower", "wider", "equal"])
def test_b2b_frames_follow_without_blanking(kind):
    scene = build_scene(f"b2b_{kind}", TWO, 81)
    beats = scene.epochs[0].heads[0]
    cycles = beat_cycles(beats)
    starts = [number for number, beat in enumerate(beats)
              if beat.tuser & FRAME_START]
    interval = matrix.fastest_interval(TWO)
    for start in starts[1:]:
        assert cycles[start] - cycles[start - 1] <= interval
    widths = [len(frame) // rows for frame, (rows, _) in
              zip(frames_of(beats), matrix.B2B_SHAPES[kind])]
    assert widths == [cols for _, cols in matrix.B2B_SHAPES[kind]]
    steps = [later - earlier for earlier, later in zip(widths, widths[1:])]
    if kind == "narrower":
        assert all(step < 0 for step in steps)
    elif kind == "wider":
        assert all(step > 0 for step in steps)
    else:
        assert 0 in steps
    other = beat_cycles(scene.epochs[0].heads[1])
    assert other[0] < cycles[-1] and cycles[0] < other[-1]
    assert all(line[0] == 0 for line in stats_of(scene, 0))


def test_b2b_slow_egress_fits_the_room():
    scene = build_scene("b2b_narrower_slow", TWO, 81)
    assert scene.sink.startswith("random 5 ")
    assert not scene.drops


def test_error_matrix_covers_every_cause_three_times():
    head, other = matrix.heads_of(TWO, 82)
    scene = build_scene("error_matrix", TWO, 82)
    causes = [line[1] for line in stats_of(scene, head) if line[0]]
    for cause in (EXTRA_ECHO, SHORT_LINE, LONG_LINE, TRUNCATED, OVERFLOW):
        assert causes.count(cause) == 3
    assert error_reads(scene, head)[5] == 3
    assert all(line[:2] == (0, 0) for line in stats_of(scene, other))
    assert set(error_reads(scene, other).values()) == {0}
    pslverr = [access for access in scene.epochs[0].apb
               if access.kind == "W" and access.strobes != 0xF]
    assert pslverr and all(access.err == 1 for access in pslverr)


def test_reconfig_steps_change_the_records():
    head, _ = matrix.heads_of(TWO, 83)
    scene = build_scene("reconfig_b2b", TWO, 83)
    steps = matrix.reconfig_steps(TWO, matrix.scene_config(
        8, 16, mode=matrix.MODE_FLAG))
    frames = frames_of(scene.epochs[0].heads[head])
    assert len(frames) == len(steps)
    for number in range(1, len(steps)):
        current, previous = steps[number], steps[number - 1]
        if (current.rows, current.cols) != (previous.rows, previous.cols):
            continue
        own = score_frame(TWO, head, current, frames[number], True).records
        old = score_frame(TWO, head, previous, frames[number], True).records
        assert own != old, f"step {number} changes nothing"


def test_truncations_and_disables():
    scene = build_scene("truncate_rows", TWO, 84)
    head, _ = matrix.heads_of(TWO, 84)
    assert [line[1] for line in stats_of(scene, head)].count(TRUNCATED) >= 8
    scene = build_scene("enable_toggle", TWO, 85)
    head, _ = matrix.heads_of(TWO, 85)
    assert [line[1] for line in stats_of(scene, head)].count(DISABLE) == 3


def shifted(scene, access, step):
    """The scene with one write placed a beat earlier or later."""
    variant = copy.deepcopy(scene)
    index = scene.epochs[0].apb.index(access)
    moved = variant.epochs[0].apb[index]
    head, beat = moved.anchor
    moved.anchor = (head, beat + step)
    run_scene(variant)
    return variant


def test_each_commit_race_decides_the_records():
    scene = build_scene("commit_race", TWO, 86)
    head, _ = matrix.heads_of(TWO, 86)
    anchored = [access for access in scene.epochs[0].apb if access.anchor]
    assert len(anchored) == 5
    starts = {number for number, beat in
              enumerate(scene.epochs[0].heads[head])
              if beat.tuser & FRAME_START}
    for access in anchored:
        step = 1 if access.anchor[1] in starts else -1
        variant = shifted(scene, access, step)
        assert variant.records[head] != scene.records[head], access.line()


def test_ghost_last_records():
    scene = build_scene("ghost_last", TWO, 87)
    head, _ = matrix.heads_of(TWO, 87)
    words = scene.records[head][0]
    pixels = []
    pixel = []
    for word in words:
        pixel.append(word)
        if word >> 63:
            pixels.append(pixel)
            pixel = []
    confidences = {(word >> 31) & 0xFF for word in words
                   if (word >> 14) & 0x3FF == 0 and (word >> 30) & 1}
    assert {128, 255} <= confidences
    removed = [line[5] for line in stats_of(scene, head)]
    assert removed[0] > 0 and removed[3] > 0
    assert any(len(p) == 1 and (p[0] >> 61) & 3 == 0 for p in pixels)


def test_ghost_drop_counts():
    head, other = matrix.heads_of(TWO, 88)
    scene = build_scene("ghost_drop", TWO, 88)
    assert scene.drops and scene.sink.startswith("stall 0 ")
    final = {access.addr: access.data for access in scene.epochs[0].apb
             if access.kind == "R"}
    assert final[regs.head_address(head, regs.DROP_TOTAL)] == 5
    assert final[regs.head_address(head, regs.ST_DROP_GHOST)] == 3
    assert final[regs.head_address(head, regs.ST_DROP_PIXEL)] == 1
    assert final[regs.head_address(other, regs.DROP_TOTAL)] == 0


def test_reset_matrix_epochs(tmp_path):
    scene = build_scene("reset_matrix", TWO, 89)
    assert len(scene.epochs) == 5 and len(scene.reset) == 4
    assert scene.sink[3].startswith("stall 0 ") and scene.sink[4] == \
        "stall -3 -1"
    for epoch in scene.epochs:
        for beats in epoch.heads:
            assert beats[0].gap == 0
        assert epoch.apb[0].cycle == 0
    write_scene(scene, tmp_path)
    again = read_scene(tmp_path)
    run_scene(again)
    assert again.reset == scene.reset and again.sink == scene.sink
    assert again.records == scene.records and again.stats == scene.stats
    with open(os.path.join(tmp_path, "control.txt"), encoding="ascii") as f:
        assert sum(line.startswith("reset ") for line in f) == 4


def test_anchored_writes_survive_the_files(tmp_path):
    scene = build_scene("commit_race", TWO, 86)
    write_scene(scene, tmp_path)
    with open(os.path.join(tmp_path, "apb.txt"), encoding="ascii") as f:
        assert sum(line.startswith("WB ") for line in f) == 5
    again = read_scene(tmp_path)
    run_scene(again)
    assert again.records == scene.records


@pytest.mark.parametrize("build", [TWO, Build(4, 512, 3, 2),
                                   Build(4, 512, 3, 1)], ids=str)
def test_long_line_behind_a_wider_flush_keeps_the_rate_rule(build):
    head, _ = matrix.heads_of(build, 83)
    scene = build_scene("error_matrix", build, 83)
    beats = scene.epochs[0].heads[head]
    cycles = beat_cycles(beats)
    frames = []
    for number, beat in enumerate(beats):
        if beat.tuser & FRAME_START:
            frames.append([])
        if frames and beat.tuser & PIXEL_END:
            frames[-1].append((cycles[number], beat.tuser))
    wide = matrix.WIDE_FLUSH * matrix.ERROR_SHAPE[1]
    narrowed = 0
    for before, after in zip(frames, frames[1:]):
        ends = [number for number, (_, tuser) in enumerate(before)
                if tuser & LINE_END and number]
        if not ends or ends[0] + 1 != wide:
            continue
        narrowed += 1
        spacing = (after[-1][0] - after[0][0]) / (len(after) - 1)
        assert spacing >= build.num_heads * (2 + matrix.WIDE_FLUSH)
    assert narrowed == 1

