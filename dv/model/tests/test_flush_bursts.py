"""Runs of one-echo flushed centers at the second bound, from the beats."""

import functools
import os

import numpy as np
import pytest

from bsu_model.build import Build
from bsu_model.scene import SceneError
from bsu_model.scenes import SCENES, flush_bursts
from bsu_model.scenes.flush_bursts import (K_ONE_ROW, K_REPEATED,
                                           NARROW_COLS, NARROW_ROWS,
                                           WIDE_ROWS, Case)
from bsu_model.scenes.flush_echoes import rule_bound

from apb_reads import assert_two_frames_complete
from beat_lists import frames_of, pixel_starts, valid

ONE = Build(1, 512, 3, 2)
TWO = Build(2, 512, 3, 2)
THREE = Build(3, 512, 3, 2)
FOUR = Build(4, 512, 3, 2)
FOUR_WIDE = Build(4, 1024, 4, 2)
SEED = 151

REGRESSION = os.path.join(os.path.dirname(__file__), "..", "..", "tests",
                          "regression.txt")


def regression_runs():
    names = {case.name for case in flush_bursts.CASES}
    runs = []
    with open(REGRESSION, encoding="ascii") as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words and words[0] in names:
                heads, cols, echoes, radius, seed = map(int, words[1:6])
                runs.append((words[0], Build(heads, cols, echoes, radius),
                             seed))
    return runs


RUNS = regression_runs()

ENGINE_SHARE = 0.9
BURST_PIXELS = 8

# Stretches of up to this many events are checked with their bursts taken
# out, longer ones with every pixel counted
HORIZON = 3000


def run_id(run):
    name, build, seed = run
    return f"{name}-{build.line().replace(' ', '_')}-s{seed}"


def case_of(name):
    case, = [case for case in flush_bursts.CASES if case.name == name]
    return case


@functools.lru_cache(maxsize=None)
def scene_of(name, build, seed=SEED):
    return SCENES[name](name, build, seed)


# Timing read back from one head's beats
class HeadFrames:
    def __init__(self, build, beats):
        self.build = build
        self.frames = frames_of(beats)
        starts = pixel_starts(beats)
        self.starts = []
        first = 0
        for frame in self.frames:
            self.starts.append(starts[first:first + len(frame)])
            first += len(frame)
        self.last_beat = sum(beat.gap + 1 for beat in beats) - 1
        self.beats = beats

    def cols(self, number):
        return len(self.frames[number]) // self.rows(number)

    def rows(self, number):
        return WIDE_ROWS if number == 0 else NARROW_ROWS

    def row_interval(self, number, row):
        cols = self.cols(number)
        starts = self.starts[number][row * cols:(row + 1) * cols]
        return (starts[-1] - starts[0]) / (cols - 1)

    def opening_interval(self, number):
        """Mean pixel interval of the first R rows, up to row R's start."""
        count = self.build.radius * self.cols(number)
        starts = self.starts[number]
        return (starts[count] - starts[0]) / count


def head_frames(scene, head):
    return HeadFrames(scene.build, scene.epochs[0].heads[head])


def release_events(frames):
    """(cycle, engine cycles) of every pixel of the head, in time order.

    A pixel counts where it arrives, except the centers of the wide frame's
    last R rows, which count where the narrow frame's first R rows release
    them, COLS_prev / COLS of them spread evenly over each pixel interval.
    """
    build = frames.build
    phases = build.phases
    wide, narrow = frames.frames
    wide_starts, narrow_starts = frames.starts
    wide_cols = frames.cols(0)
    flushed = (WIDE_ROWS - build.radius) * wide_cols
    events = [(start, valid(pixel) * phases)
              for start, pixel in zip(wide_starts[:flushed], wide[:flushed])]
    ratio = wide_cols // frames.cols(1)
    for number, pixel in enumerate(wide[flushed:]):
        index, part = divmod(number, ratio)
        begin, end = narrow_starts[index], narrow_starts[index + 1]
        events.append((begin + (end - begin) * part / ratio,
                       valid(pixel) * phases))
    events += [(start, valid(pixel) * phases)
               for start, pixel in zip(narrow_starts, narrow)]
    return sorted(events, key=lambda event: event[0])


def worst_stretch(heads_events, share=ENGINE_SHARE, burst=BURST_PIXELS,
                  horizon=HORIZON):
    """Largest excess over share of the engine cycles of any stretch of
    time, each head's heaviest burst of up to burst pixels left out.

    A stretch from event i to event j lasts t_j - t_i + 1 cycles and holds
    every event of those cycles. Returns (excess, first cycle, last cycle).
    """
    merged = sorted((time, head, work)
                    for head, events in enumerate(heads_events)
                    for time, work in events)
    times = np.array([event[0] for event in merged], dtype=float)
    owner = np.array([event[1] for event in merged])
    work = np.array([event[2] for event in merged], dtype=float)
    count = len(merged)
    total = np.concatenate(([0.0], np.cumsum(work)))

    # Stretches start at the first event of a cycle with work and end at
    # the last event of a cycle
    first = np.ones(count, bool)
    first[1:] = times[1:] != times[:-1]
    last = np.ones(count, bool)
    last[:-1] = times[:-1] != times[1:]
    group_work = np.zeros(count)
    group = np.cumsum(first) - 1
    np.add.at(group_work, group, work)
    starts = np.flatnonzero(first & (group_work[group] > 0))

    # Bursts of each head: windows of burst consecutive pixels
    heads = []
    for head in range(len(heads_events)):
        places = np.flatnonzero(owner == head)
        sums = np.convolve(work[places], np.ones(burst), "valid")
        heads.append((places, sums, places[:len(sums)],
                      places[burst - 1:],
                      np.concatenate(([0], np.cumsum(owner == head))),
                      np.concatenate(([0.0], np.cumsum(
                          np.where(owner == head, work, 0.0))))))

    worst = (-np.inf, 0.0, 0.0)
    for start in starts:
        stop = min(count, start + horizon)
        span = np.arange(start, stop)
        load = total[span + 1] - total[start]
        for places, sums, window_first, window_last, seen, own in heads:
            best = np.zeros(stop - start)
            low = np.searchsorted(window_first, start)
            high = np.searchsorted(window_last, stop)
            if high > low:
                np.maximum.at(best, window_last[low:high] - start,
                              sums[low:high])
            best = np.maximum.accumulate(best)
            few = seen[span + 1] - seen[start] < burst
            best[few] = (own[span + 1] - own[start])[few]
            load -= best
        excess = load - share * (times[span] - times[start] + 1)
        excess[~last[span]] = -np.inf
        pick = int(np.argmax(excess))
        if excess[pick] > worst[0]:
            worst = (excess[pick], times[start], times[span[pick]])

    # Longer stretches with every pixel counted
    if count > horizon:
        tail = total[1:] - share * times
        best_after = np.maximum.accumulate(
            np.where(last, tail, -np.inf)[::-1])[::-1]
        for start in starts[starts + horizon < count]:
            excess = best_after[start + horizon] - total[start] + \
                share * (times[start] - 1)
            if excess > worst[0]:
                worst = (excess, times[start], None)
    return worst


def burst_limits(frames):
    """(engine cycles, K x P, pixel) of every window of 8 consecutive
    pixels of each frame in raster order, with P the interval at which the
    window's centers are released."""
    build = frames.build
    found = []
    for number, frame in enumerate(frames.frames):
        cols, rows = frames.cols(number), frames.rows(number)
        counts = [valid(pixel) for pixel in frame]
        released = []
        for row in range(rows):
            if row + build.radius < rows:
                released.append(frames.row_interval(number,
                                                    row + build.radius))
            elif number + 1 < len(frames.frames):
                released.append(frames.opening_interval(number + 1)
                                * frames.cols(number + 1) / cols)
            else:
                released.append(frames.row_interval(number, rows - 1))
        for first in range(len(frame) - BURST_PIXELS + 1):
            places = range(first, first + BURST_PIXELS)
            interval = min(released[place // cols] for place in places)
            repeated = any(
                counts[place] and counts[below * cols + place % cols]
                for place in places
                for below in range(place // cols + 1,
                                   min(place // cols + build.radius + 1,
                                       rows)))
            limit = (K_REPEATED if repeated else K_ONE_ROW)[build.num_heads]
            work = sum(counts[place] for place in places) * build.phases
            found.append((work, limit * interval, divmod(first, cols)))
    return found


def test_every_case_has_a_row():
    assert {name for name, _, _ in RUNS} == \
        {case.name for case in flush_bursts.CASES}


# Bound arithmetic
def test_filed_figures():
    case = case_of("flush_bursts_48_16")
    assert round(rule_bound(ONE, 512, 16), 2) == 34.03
    assert round(flush_bursts.narrow_interval(ONE, case), 2) == 34.20
    assert round(flush_bursts.narrow_interval(TWO, case), 1) == 68.4
    release = flush_bursts.release_interval(ONE, case)
    assert round(release, 2) == 1.07
    assert round(22.6 * release, 1) == 24.2
    assert 7 * ONE.phases == 21

    # Seven one-echo centers in every 48 take 45 % of the budget
    share = 7 * ONE.phases / (48 * release) / ENGINE_SHARE
    assert share == pytest.approx(0.455, abs=0.005)


def test_spread_figures():
    case = Case("spread", run=8, period=128, spread=0.8)
    release = flush_bursts.release_interval(ONE, case)
    density = flush_bursts.spread_density(ONE, case)
    assert density == pytest.approx(0.2565, abs=0.0005)
    total = (8 + 120 * density) * ONE.phases / (128 * release)
    assert total / ENGINE_SHARE == pytest.approx(0.945, abs=0.005)
    assert 8 * ONE.phases <= 22.6 * release


@pytest.mark.parametrize("build, bound", [
    (ONE, 1 + 1024 / 31), (TWO, 2 * (1 + 1024 / 31)),
    (THREE, 3 * (1 + 1024 / 31)), (FOUR, 4 * (1 + 1024 / 31)),
    (FOUR_WIDE, 4 * (1 + 2048 / 31)),
])
def test_second_bound_of_the_builds(build, bound):
    assert rule_bound(build, build.max_cols, NARROW_COLS) == \
        pytest.approx(bound)
    assert build.max_cols > NARROW_COLS * (build.radius * NARROW_COLS - 1)


# The rule, measured on every run's beats
@pytest.mark.parametrize("run", RUNS, ids=run_id)
def test_second_bound(run):
    name, build, seed = run
    scene = scene_of(name, build, seed)
    bound = rule_bound(build, build.max_cols, NARROW_COLS)
    opening = build.radius * NARROW_COLS
    for head in range(build.num_heads):
        frames = head_frames(scene, head)
        assert [len(frame) for frame in frames.frames] == \
            [WIDE_ROWS * build.max_cols, NARROW_ROWS * NARROW_COLS]
        assert frames.opening_interval(1) >= bound
        starts = frames.starts[1][:opening + 1]
        for first in range(len(starts)):
            for last in range(first + 1, len(starts)):
                pixels = last - first + 1
                assert starts[last] - starts[first] >= \
                    (pixels - BURST_PIXELS) * bound

        # Narrow frame one cycle after the wide frame's last beat
        wide_beats = sum(len(pixel) for pixel in frames.frames[0])
        last = sum(beat.gap + 1 for beat in frames.beats[:wide_beats]) - 1
        assert frames.starts[1][0] == last + 1


@pytest.mark.parametrize("run", RUNS, ids=run_id)
def test_burst_limit(run):
    name, build, seed = run
    scene = scene_of(name, build, seed)
    for head in range(build.num_heads):
        for work, limit, pixel in burst_limits(head_frames(scene, head)):
            assert work <= limit, f"head {head} pixel {pixel}"


@pytest.mark.parametrize("run", RUNS, ids=run_id)
def test_engine_budget_of_every_stretch(run):
    name, build, seed = run
    scene = scene_of(name, build, seed)
    events = [release_events(head_frames(scene, head))
              for head in range(build.num_heads)]
    excess, first, last = worst_stretch(events)
    assert excess <= 1e-9, f"cycles {first} to {last}"


@pytest.mark.parametrize("run", RUNS, ids=run_id)
def test_runs_and_spread(run):
    name, build, seed = run
    case = case_of(name)
    scene = scene_of(name, build, seed)
    cols = build.max_cols
    firsts = set()
    for head in range(build.num_heads):
        wide = frames_of(scene.epochs[0].heads[head])[0]
        flushed = wide[(WIDE_ROWS - build.radius) * cols:]
        counts = [valid(pixel) for pixel in flushed]
        assert all(len(pixel) == max(count, 1)
                   for pixel, count in zip(flushed, counts))
        starts = flush_bursts.run_starts(build, case, head)
        firsts.add(starts[0])
        assert 16 <= starts[0] <= 40
        for start in starts:
            assert counts[start:start + case.run] == case.run_counts()
        if not case.spread:
            assert sum(counts) == sum(case.run_counts()) * len(starts)
    if case.stagger and build.num_heads > 1:
        assert len(firsts) == build.num_heads


# What the model expects
@pytest.mark.parametrize("run", RUNS, ids=run_id)
def test_model_expects_both_frames_complete(run):
    name, build, seed = run
    scene = scene_of(name, build, seed)
    assert_two_frames_complete(scene, build.num_heads)


# The checks catch a scene outside the rule
def test_stretch_check_finds_an_excess():
    # Sixteen one-echo centers in 16 cycles: one burst of 8 may go, the
    # other 8 need 24 engine cycles
    events = [(cycle, 3) for cycle in range(16)]
    excess, _, _ = worst_stretch([events])
    assert excess == pytest.approx(24 - 0.9 * 16)
    assert worst_stretch([events[:8]])[0] < 0

    # One burst per head
    assert worst_stretch([events[:8], events[:8]])[0] < 0
    assert worst_stretch([events, events[:8]])[0] > 0


def test_stretch_check_counts_long_stretches():
    # 92.5 % of the engine, which only stretches of over 278 pixels show
    events = [(2 * number, 1.85) for number in range(5000)]
    assert worst_stretch([events[:100]], horizon=100)[0] < 0
    assert worst_stretch([events], horizon=100)[0] > 0
    events = [(2 * number, 1.7) for number in range(5000)]
    assert worst_stretch([events], horizon=100)[0] < 0


def test_repeated_runs_break_the_burst_limit():
    # Runs of 8 every 128 sit at the same columns in both flushed rows, so
    # at two heads their limit is 9.6 x 2.14 = 20.5 cycles, not 24
    case = Case("repeated", run=8, period=128, spread=0.8)
    scene = flush_bursts.build_flush_bursts(case.name, TWO, SEED, case)
    over = [pixel for work, limit, pixel in
            burst_limits(head_frames(scene, 0)) if work > limit]
    assert over
    assert all(row == WIDE_ROWS - TWO.radius for row, _ in over)


@pytest.mark.parametrize("case, message", [
    (Case("early", factor=0.99), "rule"),
    (Case("long", run=9, factor=1.0), "burst"),
])
def test_cases_outside_the_rule_are_refused(case, message):
    with pytest.raises(SceneError, match=message):
        flush_bursts.build_flush_bursts(case.name, ONE, 1, case)
