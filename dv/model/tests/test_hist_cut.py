"""Frames cut by the next frame start, and the valid frame after each cut."""

from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np
import pytest

from bsu_model.model import beat_cycles

from bsu_hist_model.arith import scan_lane
from bsu_hist_model.build import HIT_FIFO_DEPTH, Build
from bsu_hist_model.config import Config
from bsu_hist_model.fifo import FifoBounds, Sink, group_interval
from bsu_hist_model.ingress import FRAME_START, GROUP_END, SHOT_END
from bsu_hist_model.model import EpochRun
from bsu_hist_model.regs import TRUNCATED
from bsu_hist_model.scene import SceneError, read_scene, write_scene
from bsu_hist_model.scenes import build_scene, cut
from bsu_hist_model.scenes.builder import HIT, SceneBuilder

DEFAULT = Build()
BUILDS = [DEFAULT, Build(1, 8, 256, 1, 64), Build(4, 32, 1024, 4, 1024)]
SMALL = ["cut_reference", "cut_dense", "cut_end_starts",
         "cut_chain_end_starts", "cut_run"]
LONG = ["cut_shots", "cut_shots_later", "cut_chain"]
NAMES = SMALL + LONG


@lru_cache(maxsize=None)
def scene_of(name, build):
    return build_scene(name, build, 1)


def scene_config(scene):
    build = scene.build
    if scene.name == "cut_reference":
        return Config.reset(build).with_(cols=build.group, rows=1,
                                         pixel_gap=58)
    if scene.name == "cut_dense":
        return Config.reset(build).with_(cols=build.group, rows=1)
    return Config.reset(build).with_(cols=2 * build.group, rows=1)


def head_beats(scene, head=0):
    beats = scene.epochs[0].heads[head]
    return list(zip(beat_cycles(beats), beats))


def group_ends(scene):
    return [cycle for cycle, beat in head_beats(scene)
            if beat.tuser & GROUP_END and not beat.tuser & FRAME_START]


@dataclass
class Frame:
    start: int
    last: int = 0
    beats: int = 0
    sealed: int = 0
    shots: int = 0
    ends: list = field(default_factory=list)


def frames_of(scene):
    """Head 0's frames from the stimulus, with the groups sealed and the
    shots of the open group where the next frame start cuts them."""
    frames = []
    for cycle, beat in head_beats(scene):
        if beat.tuser & FRAME_START:
            frames.append(Frame(cycle))
        frame = frames[-1]
        frame.last = cycle
        frame.beats += 1
        if beat.tuser & GROUP_END and not beat.tuser & FRAME_START:
            frame.sealed += 1
            frame.shots = 0
            frame.ends.append(cycle)
        elif beat.tuser & SHOT_END:
            frame.shots += 1
    return frames


def cuts_of(scene):
    """(sealed groups, shots) of every cut frame, in order."""
    config = scene_config(scene)
    groups = config.cols // scene.build.group * config.rows
    return [(frame.sealed, frame.shots) for frame in frames_of(scene)
            if frame.sealed < groups]


def expected_cuts(name, build):
    shots = cut.rule_shots(build, scene_config(scene_of(name, build)))
    return {
        "cut_reference": [(0, 6)],
        "cut_dense": [(0, 0)],
        "cut_shots": [(0, count) for count in range(shots + 1)]
        + [(0, 3), (0, 2)],
        "cut_shots_later": [(1, count) for count in range(shots + 1)],
        "cut_end_starts": [(1, 0), (0, 0)],
        "cut_chain": [(0, cut.CHAIN_SHOTS)] * cut.CHAIN_RUNS,
        "cut_chain_end_starts": [(0, cut.CHAIN_SHOTS)] * build.group
        + [(1, 1), (0, 0)],
        "cut_run": [(0, 1)] * sum(cut.RUN_CUTS),
    }[name]


def test_rule_arithmetic():
    # BINS + W + GROUP x ECHO_LIMIT + 32 against GROUP x max(PIXEL_GAP,
    # ECHO_LIMIT), and 38 shots of GROUP beats at one beat a cycle
    figures = {DEFAULT: (596, 48), BUILDS[1]: (300, 8), BUILDS[2]: (1188, 128)}
    for build, (scan, send) in figures.items():
        config = Config.reset(build).with_(cols=2 * build.group, rows=1)
        assert group_interval(build, config) == scan
        assert build.group * config.echo_limit == send
        assert cut.rule_shots(build, config) == 38
        assert 38 * build.group >= scan > 37 * build.group
    reference = Config.reset(DEFAULT).with_(cols=16, rows=1, pixel_gap=58)
    assert group_interval(DEFAULT, reference) == max(596, 16 * 58) == 928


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


def test_spacing_check_refuses_a_short_group():
    builder = SceneBuilder("short", DEFAULT, 1)
    config = Config.reset(DEFAULT).with_(cols=DEFAULT.group, rows=1)
    head = cut.CutHead(builder, 0, config)
    head.whole()
    head.cut_first(2)
    cut.exact_group(builder, 0, head.last_end() + 595, frame_start=True,
                    line_end=True)
    with pytest.raises(SceneError, match="needs 596"):
        head.scene()


@pytest.mark.parametrize("build", BUILDS, ids=lambda b: b.tag())
@pytest.mark.parametrize("name", NAMES)
def test_group_ends_keep_the_rule(name, build):
    scene = scene_of(name, build)
    interval = group_interval(build, scene_config(scene))
    ends = group_ends(scene)
    assert len(ends) >= 2
    assert min(after - before for before, after in zip(ends, ends[1:])) \
        >= interval


@pytest.mark.parametrize("build", BUILDS, ids=lambda b: b.tag())
@pytest.mark.parametrize("name", NAMES)
def test_cut_frames_and_whole_frames(name, build):
    scene = scene_of(name, build)
    cuts = expected_cuts(name, build)
    assert cuts_of(scene) == cuts

    # Every cut frame aborts with cause 3 and sends its sealed groups only
    lines = scene.stats[0][0]
    config = scene_config(scene)
    groups = config.cols // build.group
    aborted = [line for line in lines if line[0]]
    assert [line[:2] for line in aborted] == [(1, TRUNCATED)] * len(cuts)
    assert [line[6] for line in aborted] == [sealed for sealed, _ in cuts]
    for line in lines:
        if not line[0]:
            assert line[6] == groups
            assert line[7] == groups * build.group
    assert scene.errors[0] == (0, 0, len(cuts), 0, 0, 0, 0)
    assert not scene.bands
    assert all(not part for head in scene.expect[1:] for part in head)


@pytest.mark.parametrize("build", BUILDS, ids=lambda b: b.tag())
@pytest.mark.parametrize("name", NAMES)
def test_unpolled_frames_are_the_ones_before_a_first_group_cut(name, build):
    scene = scene_of(name, build)
    frames = frames_of(scene)
    lines = scene.stats[0][0]
    config = scene_config(scene)
    groups = config.cols // build.group
    before = {number for number, frame in enumerate(frames[1:])
              if frame.sealed == 0 and frame.sealed < groups}
    assert {frame for _, _, frame in scene.unpolled} == before
    for number in before:
        assert lines[number + 1][0] and lines[number + 1][6] == 0


def sealed_groups(scene):
    run = EpochRun(scene, 0)
    run.run()
    return run.heads[0].groups


def next_frame_groups(groups):
    """Each first group of a frame that follows cut frames, with the
    discard groups of those cuts."""
    pairs = []
    discards = []
    for group in groups:
        if group.discard:
            discards.append(group)
            continue
        if discards and group.frame_start:
            pairs.append((discards, group))
        discards = []
    return pairs


def echoes(group, counts, build):
    return scan_lane(counts, group.shots, group.config, build.bins).echoes


def check_cut_shows(build, discards, group):
    """Every pixel reports an echo, and one hit more from the cut frames or
    one hit less of the group changes it."""
    for lane in range(build.group):
        base = echoes(group, group.counts[lane], build)
        assert base, f"lane {lane} reports no echo"
        leaked = sum(discard.counts[lane] for discard in discards)
        for time_bin in np.nonzero(leaked)[0]:
            counts = group.counts[lane].copy()
            counts[time_bin] += 1
            assert echoes(group, counts, build) != base, \
                f"a stray hit in lane {lane} bin {time_bin} does not show"
        for time_bin in np.nonzero(group.counts[lane])[0]:
            counts = group.counts[lane].copy()
            counts[time_bin] -= 1
            assert echoes(group, counts, build) != base, \
                f"a lost hit in lane {lane} bin {time_bin} does not show"


def check_next_frames(scene, cuts):
    pairs = next_frame_groups(sealed_groups(scene))
    assert len(pairs) == cuts
    assert any(discard.counts.any() for discards, _ in pairs
               for discard in discards)
    for discards, group in pairs:
        check_cut_shows(scene.build, discards, group)


@pytest.mark.parametrize("build", BUILDS, ids=lambda b: b.tag())
@pytest.mark.parametrize("name", SMALL)
def test_stray_and_lost_hits_change_the_next_frame(name, build):
    scene = scene_of(name, build)
    runs = {"cut_run": len(cut.RUN_CUTS),
            "cut_chain_end_starts": build.group // 2 + 1}
    check_next_frames(scene, runs.get(name, 1))


@pytest.mark.parametrize("name", LONG)
def test_stray_and_lost_hits_change_every_next_frame(name):
    scene = scene_of(name, DEFAULT)
    cuts = len(expected_cuts(name, DEFAULT))
    if name == "cut_shots":
        cuts -= 1
    check_next_frames(scene, cuts)


@pytest.mark.parametrize("build", BUILDS, ids=lambda b: b.tag())
def test_reference_case_timing(build):
    scene = scene_of("cut_reference", build)
    first, cut_start, last = [frame.start for frame in frames_of(scene)]
    ends = group_ends(scene)
    interval = group_interval(build, scene_config(scene))
    assert interval == build.group * 58
    assert ends[0] - first == 58 * build.group - 1
    assert cut_start - ends[0] == 10
    assert last - cut_start == 6 * build.group
    assert ends[1] - last == 58 * build.group - 1
    if build == DEFAULT:
        assert 1020 <= ends[1] - ends[0] <= 1040

    # Nine lanes in ten hit, all within 40 to 400
    beats = [beat for _, beat in head_beats(scene)]
    hits = [beat.tdata & 0x3FFF for beat in beats if beat.tdata & HIT]
    assert 0.85 < len(hits) / len(beats) < 0.95
    assert 40 <= min(hits) and max(hits) <= 400
    lines = scene.stats[0][0]
    assert lines[1][2] == sum(1 for cycle, beat in head_beats(scene)
                              if cut_start <= cycle < last
                              and beat.tdata & HIT)
    assert scene.unpolled == [(0, 0, 0)]


@pytest.mark.parametrize("build", BUILDS, ids=lambda b: b.tag())
def test_dense_case_timing(build):
    scene = scene_of("cut_dense", build)
    beats = head_beats(scene)
    first, cut_start, last = [frame.start for frame in frames_of(scene)]
    ends = group_ends(scene)
    b_hits = [cycle for cycle, beat in beats
              if cut_start <= cycle < last and beat.tdata & HIT]
    assert len(b_hits) == 4
    assert last - b_hits[-1] == 100
    assert ends[0] - first == 4 * build.group - 1
    assert ends[1] - last == 30 * build.group - 1
    c_hits = sum(1 for cycle, beat in beats
                 if cycle >= last and beat.tdata & HIT)
    assert c_hits == 30 * build.group
    assert scene.stats[0][0][2][2] == c_hits


@pytest.mark.parametrize("build", BUILDS, ids=lambda b: b.tag())
def test_every_shot_count_is_cut(build):
    shots = cut.rule_shots(build, scene_config(scene_of("cut_shots", build)))
    for name, sealed in (("cut_shots", 0), ("cut_shots_later", 1)):
        scene = scene_of(name, build)
        whole = [group.shots for group in sealed_groups(scene)
                 if not group.discard]
        assert set(whole) == {shots}
        counts = [count for done, count in cuts_of(scene) if done == sealed]
        assert counts[:shots + 1] == list(range(shots + 1))

    # Right after the group end of group 0, and after the last shot of
    # group 1 where its group end would come
    frames = frames_of(scene_of("cut_shots_later", build))
    cut_frames = [frame for frame in frames if frame.sealed == 1]
    after_end, last_shot = cut_frames[0], cut_frames[-1]
    assert frames[frames.index(after_end) + 1].start == after_end.ends[0] + 1
    assert last_shot.shots == shots
    assert last_shot.last - last_shot.ends[0] == shots * build.group


@pytest.mark.parametrize("build", BUILDS, ids=lambda b: b.tag())
def test_end_starts_on_the_next_two_cycles(build):
    for name, between in (("cut_end_starts", 0),
                          ("cut_chain_end_starts", build.group)):
        frames = frames_of(scene_of(name, build))
        end = frames[-3].ends[-1]
        assert frames[-3].sealed == 1
        assert frames[-2].start == end + between + 1
        assert frames[-2].beats == 1
        assert frames[-1].start == end + between + 2


@pytest.mark.parametrize("build", BUILDS, ids=lambda b: b.tag())
def test_chain_has_a_hit_every_cycle(build):
    scene = scene_of("cut_chain", build)
    beats = head_beats(scene)
    cycles = [cycle for cycle, _ in beats]
    assert cycles == list(range(cycles[0], cycles[-1] + 1))
    assert all(beat.tdata & HIT for _, beat in beats)

    # Each cut frame is 80 beats at GROUP 16, and the group ends across it
    # are 80 cycles further apart than within a frame
    ends = group_ends(scene)
    gaps = {after - before for before, after in zip(ends, ends[1:])}
    assert gaps == {38 * build.group, (38 + cut.CHAIN_SHOTS) * build.group}
    # One entry per cut would fill the hit FIFO
    assert len(cuts_of(scene)) > HIT_FIFO_DEPTH


@pytest.mark.parametrize("build", BUILDS, ids=lambda b: b.tag())
def test_run_follows_the_group_end_before_its_cuts(build):
    scene = scene_of("cut_run", build)
    interval = group_interval(build, scene_config(scene))
    frames = frames_of(scene)
    runs = []
    number = 1
    while number < len(frames):
        before = frames[number - 1].ends[-1]
        cuts = 0
        while frames[number + cuts].sealed == 0:
            cuts += 1
        assert frames[number].start == before + 1
        assert frames[number + cuts].ends[0] == before + interval
        runs.append(cuts)
        number += cuts + 1
    assert runs == list(cut.RUN_CUTS)
    assert min(runs[1:]) >= 3


@pytest.mark.parametrize("name", SMALL)
def test_scene_is_deterministic_and_round_trips(name, tmp_path):
    scene = scene_of(name, DEFAULT)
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
