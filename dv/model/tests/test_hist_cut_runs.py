"""Runs of frames cut between two group ends, read back from each scene."""

from dataclasses import dataclass, field
from functools import lru_cache

import pytest

from bsu_model.model import beat_cycles

from bsu_hist_model.build import Build
from bsu_hist_model.config import Config
from bsu_hist_model.fifo import Sink, group_interval, latency_bound
from bsu_hist_model.ingress import FRAME_START, GROUP_END, LINE_END, SHOT_END
from bsu_hist_model.model import EpochRun
from bsu_hist_model.regs import FRAME_COUNT, TRUNCATED, head_address
from bsu_hist_model.scene import read_scene, write_scene
from bsu_hist_model.scenes import build_scene, cut_runs
from bsu_hist_model.scenes.builder import HIT

from test_hist_cut import check_cut_shows, next_frame_groups

DEFAULT = Build()
BUILDS = [DEFAULT, Build(1, 8, 256, 1, 64), Build(4, 32, 1024, 4, 1024)]
MULTI_HEAD = [DEFAULT, BUILDS[2]]

REFERENCE = ["cut_runs_filed"] + list(cut_runs.REFERENCE_RUNS)
DENSE = ["cut_runs_gaps", "cut_runs_long", "cut_runs_two_heads"]
NAMES = REFERENCE + DENSE + ["cut_runs_stall"]

# Reset values of WINDOW and ECHO_LIMIT (ECHOES) that enter the rule
WINDOW = 4


def builds_of(name):
    return MULTI_HEAD if name == "cut_runs_two_heads" else BUILDS


def cases(names):
    return [pytest.param(name, build, id=f"{name}-{build.tag()}")
            for name in names for build in builds_of(name)]


@lru_cache(maxsize=None)
def scene_of(name, build):
    return build_scene(name, build, 1)


def rule(build, pixel_gap):
    """The group-interval rule of the Rates section."""
    echo_limit = build.echoes
    return max(build.bins + WINDOW + build.group * echo_limit + 32,
               build.group * max(pixel_gap, echo_limit))


def pixel_gap_of(name):
    return 58 if name in REFERENCE else 0


def cols_of(name, build):
    return 2 * build.group if name in DENSE else build.group


def heads_of(name):
    return 2 if name == "cut_runs_two_heads" else 1


@dataclass
class Frame:
    start: int
    cycles: list = field(default_factory=list)
    beats: list = field(default_factory=list)
    ends: list = field(default_factory=list)
    shots: int = 0

    @property
    def hits(self):
        return sum(1 for beat in self.beats if beat.tdata & HIT)


def frames_of(scene, head=0):
    """Frames of a head's stimulus, with the group ends that count and the
    shots ended since the last of them."""
    frames = []
    beats = scene.epochs[0].heads[head]
    for cycle, beat in zip(beat_cycles(beats), beats):
        if beat.tuser & FRAME_START:
            frames.append(Frame(cycle))
        frame = frames[-1]
        frame.cycles.append(cycle)
        frame.beats.append(beat)
        if beat.tuser & GROUP_END and not beat.tuser & FRAME_START:
            frame.ends.append(cycle)
            frame.shots = 0
        elif beat.tuser & SHOT_END:
            frame.shots += 1
    return frames


def groups_per_frame(name, build):
    return cols_of(name, build) // build.group


def runs_of(scene, name, head=0):
    """(last group end before, cut frames, frame after) of every run."""
    groups = groups_per_frame(name, scene.build)
    frames = frames_of(scene, head)
    assert len(frames[0].ends) == groups
    runs = []
    cuts = []
    before = frames[0]
    for frame in frames[1:]:
        if len(frame.ends) == groups:
            if cuts:
                runs.append((before.ends[-1], cuts, frame))
            cuts = []
            before = frame
        else:
            assert not frame.ends, "a cut frame sealed a group"
            cuts.append(frame)
    assert not cuts, "the scene ends in a cut frame"
    return runs


def kind_of(frame, build, whole_shots):
    """Where a frame was cut, from its beats."""
    length = len(frame.beats)
    if length == 1:
        return "hit" if frame.hits else "marker"
    if frame.shots == 0 and length == cut_runs.CUT_BEATS:
        return "beats"
    if frame.shots == cut_runs.CUT_SHOTS and \
            length == cut_runs.CUT_SHOTS * build.group:
        return "shots"
    if frame.shots == whole_shots - 1 and \
            length == whole_shots * build.group - 1:
        return "end"
    return f"{length} beats, {frame.shots} shots"


def declared_runs(name, build):
    if name == "cut_runs_filed":
        return [cut_runs.alternate(cut_runs.FILED_CUTS)]
    if name in cut_runs.REFERENCE_RUNS:
        return [cut_runs.alternate(cut_runs.REFERENCE_RUNS[name])]
    if name == "cut_runs_gaps":
        return cut_runs.gap_runs()
    if name == "cut_runs_long":
        return [cut_runs.mixed_run(cut_runs.LONG_RUN)]
    if name == "cut_runs_two_heads":
        return [cut_runs.mixed_run(count) for count in cut_runs.TWO_HEAD_RUNS]
    return [list(cut_runs.STALL_RUN)]


def whole_shots(name, build):
    """Shots of a whole group at one beat a cycle that span the rule."""
    return -(-rule(build, pixel_gap_of(name)) // build.group)


def final_read(scene, head, offset):
    address = head_address(head, offset)
    reads = [access.data for access in scene.epochs[-1].apb
             if access.kind == "R" and access.addr == address]
    assert reads, f"no read of {address:03x}"
    return reads[-1]


def test_rule_figures():
    # Reference pace: the send term, GROUP x 58
    for build, interval in zip(BUILDS, (928, 464, 1856)):
        assert rule(build, 58) == interval == build.group * 58
        config = cut_runs.reference_config(build)
        assert group_interval(build, config) == interval
    # A beat every cycle with PIXEL_GAP 0: the scan term
    for build, interval in zip(BUILDS, (596, 300, 1188)):
        assert rule(build, 0) == interval
        assert group_interval(build, cut_runs.dense_config(build)) == interval


@pytest.mark.parametrize("name, build", cases(NAMES))
def test_runs_are_the_declared_cuts(name, build):
    scene = scene_of(name, build)
    shots = whole_shots(name, build)
    for head in range(heads_of(name)):
        runs = runs_of(scene, name, head)
        kinds = [[kind_of(frame, build, shots) for frame in cuts]
                 for _, cuts, _ in runs]
        assert kinds == declared_runs(name, build)
        assert all(len(run) >= 4 for run in kinds)


@pytest.mark.parametrize("name, build", cases(NAMES))
def test_group_ends_keep_the_rule(name, build):
    scene = scene_of(name, build)
    interval = rule(build, pixel_gap_of(name))
    for head in range(heads_of(name)):
        ends = [end for frame in frames_of(scene, head) for end in frame.ends]
        assert min(after - before for before, after in zip(ends, ends[1:])) \
            >= interval
        for before, cuts, after in runs_of(scene, name, head):
            assert after.ends[0] - before >= interval
            assert all(before < frame.start < after.start for frame in cuts)


@pytest.mark.parametrize("name, build", cases(REFERENCE))
def test_reference_pace(name, build):
    scene = scene_of(name, build)
    [(before, cuts, after)] = runs_of(scene, name)
    first = frames_of(scene)[0]
    shots = 58
    for frame in (first, after):
        # A frame-start beat without a hit, then 58 shots of GROUP lanes
        assert len(frame.beats) == 1 + shots * build.group
        assert frame.beats[0].tuser == FRAME_START
        assert not frame.beats[0].tdata & HIT
        lanes = [beat.tdata >> 14 & 0x1F for beat in frame.beats[1:]]
        assert lanes == list(range(build.group)) * shots
        for lane, beat in zip(lanes, frame.beats[1:-1]):
            assert beat.tuser == (SHOT_END if lane == build.group - 1 else 0)
        assert frame.beats[-1].tuser == SHOT_END | GROUP_END | LINE_END
        assert 0.85 < frame.hits / (shots * build.group) < 0.95

    # One-beat cuts in the cycles right after the group end, every other
    # one with a hit, and the frame after them in the next cycle
    assert [frame.start - before for frame in cuts] == \
        list(range(1, len(cuts) + 1))
    assert all(len(frame.beats) == 1 for frame in cuts)
    assert [frame.hits for frame in cuts] == \
        [1 - number % 2 for number in range(len(cuts))]
    assert after.start == before + len(cuts) + 1
    assert after.ends[0] == before + len(cuts) + 1 + shots * build.group


def test_filed_case_at_the_default_build():
    scene = scene_of("cut_runs_filed", DEFAULT)
    [(before, cuts, after)] = runs_of(scene, "cut_runs_filed")
    assert [frame.start - before for frame in cuts] == [1, 2, 3, 4, 5, 6]
    assert after.start - before == 7
    assert after.ends[0] - before == 935
    assert rule(DEFAULT, 58) == 928
    assert final_read(scene, 0, FRAME_COUNT) == 8


@pytest.mark.parametrize("name, build", cases(REFERENCE + DENSE))
def test_a_beat_every_cycle(name, build):
    scene = scene_of(name, build)
    for head in range(heads_of(name)):
        beats = scene.epochs[0].heads[head]
        cycles = beat_cycles(beats)
        assert cycles == list(range(cycles[0], cycles[-1] + 1))


@pytest.mark.parametrize("name, build", cases(DENSE))
def test_whole_frames_hit_every_cycle(name, build):
    scene = scene_of(name, build)
    groups = groups_per_frame(name, build)
    for head in range(heads_of(name)):
        frames = frames_of(scene, head)
        whole = [frame for frame in frames if len(frame.ends) == groups]
        assert len(whole) == len(declared_runs(name, build)) + 1
        assert all(beat.tdata & HIT for frame in whole
                   for beat in frame.beats)


@pytest.mark.parametrize("name, build", cases(DENSE))
def test_cuts_at_every_point_of_a_group(name, build):
    scene = scene_of(name, build)
    shots = whole_shots(name, build)
    kinds = {kind_of(frame, build, shots) for _, cuts, _ in
             runs_of(scene, name) for frame in cuts}
    expected = {"hit", "marker", "beats", "shots"}
    if name == "cut_runs_gaps":
        expected.add("end")
    assert kinds == expected

    # An end cut holds every beat of its group but the group end, and the
    # next frame starts in the cycle where that group end would be
    for _, cuts, _ in runs_of(scene, name):
        for frame in cuts:
            if kind_of(frame, build, shots) == "end":
                assert frame.beats[-1].tuser == 0
                assert frame.cycles[-1] - frame.start == \
                    shots * build.group - 2


def test_two_heads_cut_in_the_same_cycles():
    for build in MULTI_HEAD:
        scene = scene_of("cut_runs_two_heads", build)
        heads = scene.epochs[0].heads
        assert beat_cycles(heads[0]) == beat_cycles(heads[1])
        assert [beat.tuser for beat in heads[0]] == \
            [beat.tuser for beat in heads[1]]
        assert all(not beats for beats in heads[2:])


@pytest.mark.parametrize("build", BUILDS, ids=lambda b: b.tag())
def test_stall_holds_the_output_across_a_cut(build):
    scene = scene_of("cut_runs_stall", build)
    config = Config.reset(build).with_(cols=build.group, rows=1)
    [(before, cuts, after)] = runs_of(scene, "cut_runs_stall")
    sink = Sink.parse(scene.sink(0, 0))
    assert sink.kind == "stall"

    # Ready is low from the cycle after the group end until after the scan
    # of its group can end, and the first cut comes in that cycle
    assert sink.first == before + 1 == cuts[0].start
    assert sink.last >= before + build.bins + WINDOW
    assert sink.last - sink.first + 1 >= latency_bound(build, config)

    # Light groups that keep the model certain of the room
    for frame in frames_of(scene):
        assert frame.hits <= cut_runs.LIGHT_SHOTS * cut_runs.LIGHT_LANES


@pytest.mark.parametrize("name, build", cases(NAMES))
def test_cuts_count_as_truncations(name, build):
    scene = scene_of(name, build)
    groups = groups_per_frame(name, build)
    for head in range(heads_of(name)):
        frames = frames_of(scene, head)
        cut_numbers = {number for number, frame in enumerate(frames)
                       if len(frame.ends) < groups}
        lines = scene.stats[head][0]
        assert len(lines) == len(frames)
        for number, (frame, line) in enumerate(zip(frames, lines)):
            assert line[2] == frame.hits
            if number in cut_numbers:
                assert line[:2] == (1, TRUNCATED)
                assert line[6:8] == (0, 0)
            else:
                assert line[:2] == (0, 0)
                assert line[6:8] == (groups, groups * build.group)
        assert scene.errors[head] == (0, 0, len(cut_numbers), 0, 0, 0, 0)
        assert final_read(scene, head, FRAME_COUNT) == len(frames)
    assert not scene.bands


@pytest.mark.parametrize("name, build", cases(NAMES))
def test_unpolled_frames_are_the_ones_before_a_cut(name, build):
    scene = scene_of(name, build)
    groups = groups_per_frame(name, build)
    expected = set()
    for head in range(heads_of(name)):
        frames = frames_of(scene, head)
        expected |= {(0, head, number)
                     for number, frame in enumerate(frames[1:])
                     if len(frame.ends) < groups}
    assert set(scene.unpolled) == expected


@pytest.mark.parametrize("name", REFERENCE + DENSE)
def test_stray_and_lost_hits_change_the_frame_after(name):
    scene = scene_of(name, DEFAULT)
    run = EpochRun(scene, 0)
    run.run()
    pairs = next_frame_groups(run.heads[0].groups)
    assert len(pairs) == len(declared_runs(name, DEFAULT))
    assert any(discard.counts.any() for discards, _ in pairs
               for discard in discards)
    for discards, group in pairs:
        check_cut_shows(DEFAULT, discards, group)


@pytest.mark.parametrize("name", NAMES)
def test_scene_is_deterministic_and_round_trips(name, tmp_path):
    scene = scene_of(name, DEFAULT)
    again = build_scene(name, DEFAULT, 1)
    assert again.epochs[0].heads == scene.epochs[0].heads
    assert again.expect == scene.expect and again.stats == scene.stats
    folder = tmp_path / name
    write_scene(scene, folder)
    loaded = read_scene(folder)
    assert loaded.unpolled == scene.unpolled
    assert loaded.expect == scene.expect and loaded.stats == scene.stats
    assert loaded.errors == scene.errors


def test_two_heads_needs_two_heads():
    with pytest.raises(Exception, match="needs two heads"):
        build_scene("cut_runs_two_heads", BUILDS[1], 1)
