"""Frames cut by the next frame start, and the valid frame after each cut."""

import pytest

from bsu_model.model import beat_cycles

from bsu_hist_model.build import Build
from bsu_hist_model.config import Config
from bsu_hist_model.fifo import FifoBounds, Sink, group_interval
from bsu_hist_model.ingress import FRAME_START, GROUP_END
from bsu_hist_model.regs import TRUNCATED
from bsu_hist_model.scene import read_scene, write_scene
from bsu_hist_model.scenes import build_scene
from bsu_hist_model.scenes.cut import CUT_GROUP_SHOTS

DEFAULT = Build()
BUILDS = [DEFAULT, Build(1, 8, 256, 1, 64), Build(4, 32, 1024, 4, 1024)]
NAMES = ["cut_reference", "cut_dense", "cut_shots"]


def head_beats(scene, head=0):
    beats = scene.epochs[0].heads[head]
    return list(zip(beat_cycles(beats), beats))


def frame_starts(scene):
    return [cycle for cycle, beat in head_beats(scene)
            if beat.tuser & FRAME_START]


def group_ends(scene):
    return [cycle for cycle, beat in head_beats(scene)
            if beat.tuser & GROUP_END]


def check_frames(scene, cuts):
    """Every cut frame aborts with cause 3 and every other one is whole."""
    lines = scene.stats[0][0]
    config = scene_config(scene)
    groups = config.cols // scene.build.group
    assert [line[:2] for line in lines if line[0]] == [(1, TRUNCATED)] * cuts
    for line in lines:
        if not line[0]:
            assert line[6] == groups
            assert line[7] == groups * scene.build.group
    assert scene.errors[0] == (0, 0, cuts, 0, 0, 0, 0)
    assert not scene.bands
    assert all(not part for head in scene.expect[1:] for part in head)


def scene_config(scene):
    name = scene.name
    build = scene.build
    if name == "cut_reference":
        return Config.reset(build).with_(cols=build.group, rows=1,
                                         pixel_gap=58)
    if name == "cut_dense":
        return Config.reset(build).with_(cols=build.group, rows=1)
    return Config.reset(build).with_(cols=2 * build.group, rows=1)


def check_rule(scene):
    """Group ends keep the rule; a cut frame start is no group end."""
    interval = group_interval(scene.build, scene_config(scene))
    ends = group_ends(scene)
    assert ends
    for before, after in zip(ends, ends[1:]):
        assert after - before >= interval


def test_truncation_is_no_group_end_for_the_rule():
    config = Config.reset(DEFAULT).with_(cols=DEFAULT.group, rows=1)
    interval = group_interval(DEFAULT, config)
    fifo = FifoBounds(DEFAULT, Sink())
    fifo.add(100, True, config)
    for cycle in range(110, 180):
        fifo.add(cycle, False)

    # The cutting frame start finds room, and so do the hits after it
    assert fifo.room(180, True, config, extra=1)
    fifo.add(180, True, config, truncated=True)
    for cycle in range(181, 260):
        assert fifo.room(cycle, False, config)
        fifo.add(cycle, False)

    # The next group end is spaced from the one before the cut
    assert fifo.guaranteed(100 + interval, config, True)
    assert not fifo.guaranteed(100 + interval - 1, config, True)


@pytest.mark.parametrize("build", BUILDS, ids=lambda b: b.tag())
@pytest.mark.parametrize("name", NAMES)
def test_scene_keeps_the_rule_and_loses_no_frame(name, build):
    scene = build_scene(name, build, 1)
    check_rule(scene)
    cuts = 2 * (CUT_GROUP_SHOTS + 1) + 2 if name == "cut_shots" else 1
    check_frames(scene, cuts)


def test_reference_case_timing():
    scene = build_scene("cut_reference", DEFAULT, 1)
    first, cut, last = frame_starts(scene)
    ends = group_ends(scene)
    assert group_interval(DEFAULT, scene_config(scene)) == 928
    assert ends[0] - first == 927
    assert cut - ends[0] == 10
    assert last - cut == 96
    assert ends[1] - last == 927
    assert 1020 <= ends[1] - ends[0] <= 1040
    lines = scene.stats[0][0]
    hits = sum(1 for cycle, beat in head_beats(scene)
               if cut <= cycle < last and beat.tdata >> 19 & 1)
    assert lines[1][2] == hits
    assert scene.unpolled == [(0, 0, 0)]


def test_dense_case_timing():
    scene = build_scene("cut_dense", DEFAULT, 1)
    beats = head_beats(scene)
    first, cut, last = frame_starts(scene)
    ends = group_ends(scene)
    b_hits = [cycle for cycle, beat in beats
              if cut <= cycle < last and beat.tdata >> 19 & 1]
    assert len(b_hits) == 4
    assert last - b_hits[-1] == 100
    assert ends[1] - last == 30 * DEFAULT.group - 1
    c_hits = sum(1 for cycle, beat in beats
                 if cycle >= last and beat.tdata >> 19 & 1)
    assert c_hits == 30 * DEFAULT.group
    assert scene.stats[0][0][2][2] == c_hits


def test_every_shot_count_is_cut_in_both_groups():
    scene = build_scene("cut_shots", DEFAULT, 1)
    lines = scene.stats[0][0]
    cut_hits = [line[2] for line in lines if line[0]]
    group = DEFAULT.group
    # Group 0 cuts: the frame-start beat alone, then k whole shots
    first = [1] + [count * group for count in range(1, CUT_GROUP_SHOTS + 1)]
    assert cut_hits[:CUT_GROUP_SHOTS + 1] == first
    # Group 1 cuts carry the hits of their sealed group 0 as well
    later = [line for line in lines if line[0]][CUT_GROUP_SHOTS + 1:-2]
    sealed = cut_hits[CUT_GROUP_SHOTS + 1]
    assert [hits - sealed for hits in cut_hits[CUT_GROUP_SHOTS + 1:-2]] == \
        [count * group for count in range(CUT_GROUP_SHOTS + 1)]
    assert all(line[6] == 1 for line in later)
    # Two cuts in a row, then a whole frame
    assert cut_hits[-2:] == [3 * group, 2 * group]
    assert lines[-1][:2] == (0, 0)


def test_unpolled_frames_are_the_ones_before_a_first_group_cut():
    scene = build_scene("cut_shots", DEFAULT, 1)
    lines = scene.stats[0][0]
    for _, head, frame in scene.unpolled:
        assert head == 0
        assert lines[frame + 1][0]
    assert len(scene.unpolled) == CUT_GROUP_SHOTS + 1 + 2


@pytest.mark.parametrize("name", NAMES)
def test_scene_is_deterministic_and_round_trips(name, tmp_path):
    scene = build_scene(name, DEFAULT, 1)
    again = build_scene(name, DEFAULT, 1)
    assert again.epochs[0].heads[0] == scene.epochs[0].heads[0]
    assert again.expect == scene.expect and again.stats == scene.stats
    other = build_scene(name, DEFAULT, 2)
    assert other.epochs[0].heads[0] != scene.epochs[0].heads[0]
    folder = tmp_path / name
    write_scene(scene, folder)
    loaded = read_scene(folder)
    assert loaded.unpolled == scene.unpolled
    assert loaded.expect == scene.expect and loaded.stats == scene.stats
