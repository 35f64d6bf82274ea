"""Random multi-head scenes, the pixel FIFO overflow and the build range."""

import functools
import os
import statistics

import pytest

from bsu_model import regs
from bsu_model.build import Build
from bsu_model.config import MODE_FLAG, MODE_OFF, MODE_REMOVE
from bsu_model.fields import (FRAME_START, LINE_END, PIXEL_END, PLACEHOLDER,
                              Echo)
from bsu_model.ingress import (DISABLE, EXTRA_ECHO, LONG_FRAME, LONG_LINE,
                               OVERFLOW, SHORT_LINE, TRUNCATED, HeadIngress)
from bsu_model.model import run_scene
from bsu_model.regs import RegisterFile
from bsu_model.scene import SceneError, read_scene, write_scene
from bsu_model.scenes import build_scene, random_multihead

from beat_lists import pixel_starts

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..",
                                    ".."))
REGRESSION = os.path.join(ROOT, "dv", "tests", "regression.txt")

TWO = Build(2, 512, 3, 2)
FOUR = Build(4, 512, 3, 2)
CASES = [(TWO, 1), (FOUR, 4)]
CASE_IDS = ["two", "four"]


class Events:
    """What the model saw while it ran a scene."""

    def __init__(self):
        self.errors = []
        self.modes = set()
        self.unarmed_starts = 0
        self.enables = []


@functools.lru_cache(maxsize=None)
def scene_and_events(name, build, seed):
    events = Events()
    count_error = RegisterFile.count_error
    commit = RegisterFile.commit
    enable_written = HeadIngress.enable_written

    def counted(self, head, cause):
        events.errors.append((head, cause))
        count_error(self, head, cause)

    def committed(self, head):
        head_regs = self.heads[head]
        if not head_regs.arm and (regs.config_from_words(head_regs.shadow)
                                  != head_regs.committed):
            events.unarmed_starts += 1
        config = commit(self, head)
        events.modes.add(config.mode)
        return config

    def written(self, old, new):
        events.enables.append((self.head, old, new, self.state))
        enable_written(self, old, new)

    with pytest.MonkeyPatch.context() as patch:
        patch.setattr(RegisterFile, "count_error", counted)
        patch.setattr(RegisterFile, "commit", committed)
        patch.setattr(HeadIngress, "enable_written", written)
        scene = build_scene(name, build, seed)
    return scene, events


# Scenes
@pytest.mark.parametrize("build,seed", CASES, ids=CASE_IDS)
def test_every_error_cause_occurs(build, seed):
    scene, events = scene_and_events("random_multihead", build, seed)
    causes = {cause for _, cause in events.errors}
    assert causes == {EXTRA_ECHO, SHORT_LINE, LONG_LINE, TRUNCATED,
                      LONG_FRAME, OVERFLOW, DISABLE}
    published = {line[1] for stats in scene.stats for line in stats[0]
                 if line[0]}
    assert published == causes - {LONG_FRAME}
    # Every head publishes complete frames too.
    for stats in scene.stats:
        assert any(line[0] == 0 for line in stats[0])


@pytest.mark.parametrize("build,seed", CASES, ids=CASE_IDS)
def test_heads_stream_at_their_own_rate_and_phase(build, seed):
    scene, _ = scene_and_events("random_multihead", build, seed)
    beats = scene.epochs[0].heads
    spans = []
    rates = []
    for head_beats in beats:
        starts = pixel_starts(head_beats)
        spans.append((starts[0], starts[-1]))
        rates.append(statistics.median(
            second - first for first, second in zip(starts, starts[1:])))
    assert len({first for first, _ in spans}) == build.num_heads
    assert len(set(rates)) > 1
    for first in spans:
        for second in spans:
            assert first[0] < second[1] and second[0] < first[1]
    for rate in rates:
        assert rate >= 2 * build.num_heads


@pytest.mark.parametrize("build,seed", CASES, ids=CASE_IDS)
def test_modes_commits_and_enables(build, seed):
    scene, events = scene_and_events("random_multihead", build, seed)
    assert events.modes == {MODE_OFF, MODE_FLAG, MODE_REMOVE}
    assert events.unarmed_starts >= 1
    cleared_in_frame = [e for e in events.enables
                        if e[1:3] == (1, 0) and e[3] == "in frame"]
    cleared_between = [e for e in events.enables
                       if e[1:3] == (1, 0) and e[3] != "in frame"]
    assert cleared_in_frame and cleared_between
    writes = [access for access in scene.epochs[0].apb
              if access.kind == "W"]
    assert not any(access.err for access in writes)
    for head in range(build.num_heads):
        for offset in (regs.SCHED_WEIGHT, regs.EGRESS_WEIGHT):
            assert any(access.addr == regs.head_address(head, offset)
                       for access in writes)


@pytest.mark.parametrize("build,seed", CASES, ids=CASE_IDS)
def test_counters_are_read_in_gaps(build, seed):
    scene, _ = scene_and_events("random_multihead", build, seed)
    accesses = scene.epochs[0].apb
    reads = [access for access in accesses if access.kind == "R"]
    # Final reads cover every counter of every head.
    for head in range(build.num_heads):
        for offset in regs.ERRORS + [regs.DISCARDED]:
            assert any(access.addr == regs.head_address(head, offset)
                       for access in reads)
    # Reads and clears in the gaps of the streams, besides the final ones
    status = [access for access in reads if access.addr >= 0x100
              and access.addr & 0xFF == regs.STATUS]
    assert status and {access.data for access in status} >= {0, 2}
    clears = [access for access in accesses if access.kind == "W"
              and access.addr >= 0x100 and access.addr & 0xFF in
              regs.ERRORS + [regs.DISCARDED]]
    assert clears
    assert any(access.data for access in reads if access.addr >= 0x100
               and access.addr & 0xFF in regs.ERRORS)


@pytest.mark.parametrize("build,seed", CASES, ids=CASE_IDS)
def test_no_drops_and_load_within_the_sink(build, seed):
    scene, _ = scene_and_events("random_multihead", build, seed)
    assert not scene.drops
    words = scene.sink.split()
    assert words[0] in ("always", "random")
    percent = 100 if words[0] == "always" else int(words[1])
    assert percent >= 60
    # Full pixels at every head's median rate stay within the engine and
    # half of what the sink takes.
    engine = records = 0.0
    for head_beats in scene.epochs[0].heads:
        starts = pixel_starts(head_beats)
        interval = statistics.median(
            second - first for first, second in zip(starts, starts[1:]))
        engine += build.echoes * build.phases / interval
        records += build.echoes / interval
    assert engine <= 0.9
    assert records <= random_multihead.SINK_SHARE * percent / 100 + 0.01
    final = scene.epochs[0].apb
    for head in range(build.num_heads):
        assert any(access.addr == regs.head_address(head, regs.DROP_TOTAL)
                   for access in final)


def test_drops_variant_throttles_hard():
    scene, events = scene_and_events("random_multihead_drops", TWO, 10)
    assert scene.drops and scene.lossless_heads == ()
    words = scene.sink.split()
    low, high = random_multihead.DROP_SINK
    assert words[0] == "random" and low <= int(words[1]) <= high
    assert not any(access.addr & 0xFF == regs.DROP_TOTAL
                   for access in scene.epochs[0].apb
                   if access.kind == "R" and access.addr >= 0x100)
    assert OVERFLOW in {cause for _, cause in events.errors}


def test_wide_variant_has_a_full_width_frame():
    build = Build(4, 1024, 4, 2)
    scene, _ = scene_and_events("random_multihead_wide", build, 9)
    widths = []
    for head_beats in scene.epochs[0].heads:
        counting = False
        for beat in head_beats:
            if beat.tuser & FRAME_START:
                counting = True
                pixels = 0
            if counting and beat.tuser & PIXEL_END:
                pixels += 1
                if beat.tuser & LINE_END:
                    widths.append(pixels)
                    counting = False
    assert build.max_cols in widths
    assert min(widths) < build.max_cols


def test_flush_narrow_expects_complete_frames():
    scene = build_scene("flush_narrow", TWO, 1)
    assert [line[:2] for line in scene.stats[0][0]] == [(0, 0), (0, 0)]
    assert all(not beats for beats in scene.epochs[0].heads[1:])


@pytest.mark.parametrize("build,seed", CASES, ids=CASE_IDS)
def test_scene_survives_its_files(build, seed, tmp_path):
    scene, _ = scene_and_events("random_multihead", build, seed)
    write_scene(scene, tmp_path)
    again = read_scene(tmp_path)
    run_scene(again)
    assert again.records == scene.records
    assert again.stats == scene.stats


def test_generation_is_repeatable():
    first, _ = scene_and_events("random_multihead", TWO, 1)
    second = build_scene("random_multihead", TWO, 1)
    assert first.records == second.records
    assert [a.line() for a in first.epochs[0].apb] == \
        [a.line() for a in second.epochs[0].apb]


def test_one_head_has_every_event_but_overflow():
    _, events = scene_and_events("random_multihead", Build(1, 512, 3, 2), 1)
    assert {cause for _, cause in events.errors} == {
        EXTRA_ECHO, SHORT_LINE, LONG_LINE, TRUNCATED, LONG_FRAME, DISABLE}


# Pixel FIFO overflow in the model
BUILD = Build(2, 64, 2, 2)
ROWS = 6
COLS = 32
ECHO = Echo(range=300, amp=40, width=4)


class TimedHead:
    def __init__(self):
        self.regs = RegisterFile(BUILD)
        self.regs.write(regs.head_address(0, regs.GEOMETRY),
                        COLS | ROWS << 16)
        self.regs.write(regs.head_address(0, regs.ARM), 1)
        self.regs.write(regs.head_address(0, regs.CTRL), 1)
        self.ingress = HeadIngress(BUILD, 0, self.regs)
        self.cycle = 0
        self.index = 0

    def pixel(self, echo=ECHO, gap=8):
        col = self.index % COLS
        tuser = PIXEL_END | (LINE_END if col == COLS - 1 else 0)
        if self.index % (ROWS * COLS) == 0:
            tuser |= FRAME_START
        self.cycle += gap
        self.ingress.beat(echo.pack(), tuser, self.cycle)
        self.index += 1

    def row(self, echo=ECHO, gap=8):
        for _ in range(COLS):
            self.pixel(echo, gap)


def test_pixels_at_the_spec_rate_never_overflow():
    head = TimedHead()
    for _ in range(2 * ROWS):
        head.row(gap=2 * BUILD.num_heads)
    assert [line[:2] for line in head.ingress.stats] == [(0, 0), (0, 0)]


def test_burst_without_echoes_overflows():
    head = TimedHead()
    head.row()
    head.row()
    head.row(PLACEHOLDER)
    head.row()
    head.row(PLACEHOLDER, gap=1)
    aborted, cause, stats = head.ingress.stats[0]
    assert (aborted, cause) == (1, OVERFLOW)
    # Rows 0 and 1 are scored, row 2 has no echo, row 3 is discarded.
    assert len(head.ingress.records) == 2 * COLS
    assert stats.echoes_in == 3 * COLS
    assert stats.drop_abort == COLS
    assert head.regs.heads[0].errors[OVERFLOW - 1] == 1
    assert head.regs.irq_status & 0x10
    assert head.regs.read(regs.head_address(0, regs.STATUS))[0] == 2


def test_overflow_whose_pixel_matters_is_refused():
    head = TimedHead()
    head.row()
    head.row()
    head.row()
    with pytest.raises(SceneError):
        head.row(gap=1)


def test_possible_overflow_that_is_not_certain_is_refused():
    head = TimedHead()
    head.row(PLACEHOLDER)
    head.row(PLACEHOLDER)
    for _ in range(12):
        head.pixel(PLACEHOLDER, gap=1)
    with pytest.raises(SceneError):
        while head.index < ROWS * COLS:
            head.pixel(ECHO, gap=500)


def test_frame_start_after_overflow_needs_room():
    head = TimedHead()
    head.row()
    head.row()
    head.row(PLACEHOLDER)
    head.row()
    head.row(PLACEHOLDER, gap=1)
    head.index = 0
    with pytest.raises(SceneError):
        head.pixel(gap=1)


def test_frame_start_after_recovery_is_accepted():
    head = TimedHead()
    head.row()
    head.row()
    head.row(PLACEHOLDER)
    head.row()
    head.row(PLACEHOLDER, gap=1)
    head.index = 0
    head.pixel(gap=random_multihead.OVERFLOW_RECOVERY)
    for _ in range(ROWS * COLS - 1):
        head.pixel()
    assert [line[:2] for line in head.ingress.stats] == [(1, OVERFLOW),
                                                        (0, 0)]


# Regression list
def regression_lines():
    lines = []
    with open(REGRESSION, encoding="ascii") as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words:
                lines.append(words)
    return lines


def test_regression_reaches_every_parameter_value():
    builds = {tuple(int(value) for value in words[1:5])
              for words in regression_lines()}
    assert {heads for heads, _, _, _ in builds} == {1, 2, 3, 4}
    assert {64, 1024} <= {cols for _, cols, _, _ in builds}
    assert {echoes for _, _, echoes, _ in builds} == {1, 2, 3, 4}
    assert {radius for _, _, _, radius in builds} == {1, 2}
    assert {(3, 256, 2, 1), (4, 1024, 4, 2)} <= builds


def test_regression_runs_random_multihead_at_two_and_four_heads():
    runs = [words for words in regression_lines()
            if words[0] == "random_multihead"]
    heads = [int(words[1]) for words in runs]
    assert heads.count(2) >= 3 and heads.count(4) >= 3
    assert len({tuple(words[1:6]) for words in runs}) == len(runs)
