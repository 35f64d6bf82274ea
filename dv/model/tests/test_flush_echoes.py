"""Narrow frames right behind a wide frame whose flushed rows carry echoes."""

import functools
import math

import pytest

from bsu_model import regs
from bsu_model.build import Build
from bsu_model.scene import SceneError
from bsu_model.scenes import SCENES, flush_echoes
from bsu_model.scenes.flush_echoes import (CLUSTER_PIXELS, NARROW_ROWS,
                                           WIDE_ROWS, Case)

from apb_reads import assert_two_frames_complete
from beat_lists import frames_of, pixel_starts, valid

ONE = Build(1, 512, 3, 2)
TWO_ECHOES = Build(1, 512, 2, 2)
ONE_ECHO = Build(1, 512, 1, 2)
TWO = Build(2, 512, 3, 2)
ONE_R1 = Build(1, 512, 3, 1)
SEED = 131

RUNS = [(case.name, ONE) for case in flush_echoes.CASES
        if case.name != "flush_echoes_budget"] + [
    ("flush_echoes", TWO_ECHOES), ("flush_echoes_95", TWO_ECHOES),
    ("flush_echoes", ONE_ECHO), ("flush_echoes_95", ONE_ECHO),
    ("flush_echoes", TWO), ("flush_echoes_95", TWO),
    ("flush_echoes_budget", ONE_R1), ("flush_echoes_full", ONE_R1)]


def run_id(run):
    name, build = run
    return f"{name}-{build.line().replace(' ', '_')}"


def case_of(name):
    case, = [case for case in flush_echoes.CASES if case.name == name]
    return case


@functools.lru_cache(maxsize=None)
def scene_of(name, build):
    return SCENES[name](name, build, SEED)


def rows_of(pixels, cols):
    return [pixels[start:start + cols]
            for start in range(0, len(pixels), cols)]


def last_beat(beats, count):
    return sum(beat.gap + 1 for beat in beats[:count]) - 1


# Bound arithmetic of the specification
@pytest.mark.parametrize("build, previous, cols, bound", [
    (Build(2, 512, 3, 2), 512, 200, 9.12),
    (Build(2, 512, 3, 2), 512, 16, 2 * (1 + 1024 / 31)),
    (ONE, 512, 16, 1 + 1024 / 31),
    (ONE, 512, 200, 4.56),
    (ONE, 512, 257, 2 + 512 / 257),
    (ONE_R1, 512, 16, 1 + 512 / 15),
    (Build(4, 512, 3, 1), 512, 16, 4 * (1 + 512 / 15)),
    (ONE, 512, 500, 3.024),
])
def test_rule_bound(build, previous, cols, bound):
    assert flush_echoes.rule_bound(build, previous, cols) == \
        pytest.approx(bound)


def test_bound_examples_of_the_specification():
    # 16 columns after 512 needs P >= 69 at two heads instead of 68
    two = Build(2, 512, 3, 2)
    assert math.ceil(flush_echoes.rule_bound(two, 512, 16)) == 69
    assert two.num_heads * (2 + 512 / 16) == 68
    assert round(flush_echoes.rule_bound(ONE, 512, 16), 2) == 34.03
    assert round(flush_echoes.rule_bound(Build(4, 512, 3, 1), 512, 16),
                 2) == 140.53


def test_intervals_of_the_cases():
    def interval(name, build=ONE):
        return flush_echoes.narrow_interval(build, case_of(name))

    bound = 1 + 2 * 512 / 31
    assert interval("flush_echoes") == pytest.approx(bound)
    assert interval("flush_echoes_95") == pytest.approx(bound)
    assert interval("flush_echoes_slow") == pytest.approx(1.1 * bound)
    assert interval("flush_echoes_200") == pytest.approx(4.56)
    assert interval("flush_echoes_257") == pytest.approx(2 + 512 / 257)
    assert interval("flush_echoes_full") == pytest.approx(32 * 3 / 0.9)
    assert interval("flush_echoes", TWO) == pytest.approx(2 * bound)
    assert interval("flush_echoes_full", ONE_R1) == pytest.approx(32 / 0.9)
    assert interval("flush_echoes_full", ONE_R1) > \
        flush_echoes.rule_bound(ONE_R1, 512, 16)


def test_filed_flush_load():
    # Each narrow pixel releases 32 centers of 0.16 echoes, 15 engine
    # cycles in 34, about half of the budget
    case = case_of("flush_echoes")
    interval = flush_echoes.narrow_interval(ONE, case)
    cycles = 32 * 0.16 * ONE.phases
    assert cycles == pytest.approx(15.36)
    share = flush_echoes.flush_share(ONE, 512, 16, 0.16, interval)
    assert share == pytest.approx(cycles / interval)
    assert share / 0.9 == pytest.approx(0.5, abs=0.01)
    high = flush_echoes.flush_share(ONE, 512, 16, 0.30, interval)
    assert high / 0.9 == pytest.approx(0.95, abs=0.01)
    assert flush_echoes.dense_density(ONE) == pytest.approx(0.54)


# Timing of every run
@pytest.mark.parametrize("run", RUNS, ids=run_id)
def test_frames_and_intervals(run):
    name, build = run
    case = case_of(name)
    scene = scene_of(name, build)
    fast = 2 * build.num_heads
    interval = flush_echoes.narrow_interval(build, case)
    first_starts = []
    for head in range(build.num_heads):
        beats = scene.epochs[0].heads[head]
        wide, narrow = frames_of(beats)
        assert len(wide) == WIDE_ROWS * 512
        assert len(narrow) == NARROW_ROWS * case.cols
        starts = pixel_starts(beats)
        first_starts.append(starts[0])
        split = (WIDE_ROWS - build.radius) * 512
        assert {b - a for a, b in zip(starts, starts[1:split])} == {fast}
        flushed = flush_echoes.flushed_rows_interval(build, case)
        for number, start in enumerate(starts[split:len(wide)]):
            assert number * flushed - 1e-6 <= start - starts[split] \
                < number * flushed + 1 + 1e-6

        # Narrow frame start one cycle after the wide frame's last beat
        wide_beats = sum(len(pixel) for pixel in wide)
        assert starts[len(wide)] == last_beat(beats, wide_beats) + 1

        # First R rows at the interval on average, each pixel at the first
        # whole cycle, and the rest at 2 x NUM_HEADS. The builder adds the
        # interval up in floating point, so a start may come a cycle late.
        split = len(wide) + build.radius * case.cols
        low = starts[len(wide):split + 1]
        for number, start in enumerate(low):
            assert number * interval - 1e-6 <= start - low[0] \
                < number * interval + 1 + 1e-6
        row_r = starts[split:]
        assert {b - a for a, b in zip(row_r, row_r[1:])} == {fast}
    assert first_starts == [first_starts[0] + head
                            for head in range(build.num_heads)]


@pytest.mark.parametrize("run", RUNS, ids=run_id)
def test_echo_densities(run):
    name, build = run
    case = case_of(name)
    scene = scene_of(name, build)
    dense = flush_echoes.dense_density(build)
    flushed = flush_echoes.flush_density(build, case)
    for head in range(build.num_heads):
        wide, narrow = frames_of(scene.epochs[0].heads[head])
        for pixel in wide + narrow:
            assert 1 <= len(pixel) <= min(2, build.echoes)
        for number, row in enumerate(rows_of(wide, 512)):
            echoes = sum(valid(pixel) for pixel in row)
            if number < WIDE_ROWS - build.radius:
                assert abs(echoes - dense * 512) <= 1
                continue
            assert abs(echoes - flushed * 512) <= 1
            if case.pattern != "cluster":
                counts = {valid(pixel) for pixel in row}
                assert counts <= {math.floor(flushed), math.ceil(flushed)}
        for row in rows_of(narrow, case.cols):
            assert abs(sum(valid(pixel) for pixel in row)
                       - dense * case.cols) <= 1


def test_clusters_come_in_runs():
    scene = scene_of("flush_echoes_cluster", ONE)
    wide, _ = frames_of(scene.epochs[0].heads[0])
    for row in rows_of(wide, 512)[WIDE_ROWS - ONE.radius:]:
        counts = [valid(pixel) for pixel in row]
        firsts = [col for col in range(512)
                  if counts[col] and (col == 0 or not counts[col - 1])]
        runs = [counts[col:col + CLUSTER_PIXELS] for col in firsts]
        assert len(runs) > 4
        assert all(run == [2] * CLUSTER_PIXELS for run in runs[:-1])
        assert sum(counts) == sum(map(sum, runs))
        gaps = {b - a for a, b in zip(firsts, firsts[1:])}
        assert max(gaps) - min(gaps) <= 1


def test_full_flush_has_one_echo_in_every_center():
    for build in (ONE, ONE_R1):
        scene = scene_of("flush_echoes_full", build)
        wide, _ = frames_of(scene.epochs[0].heads[0])
        flushed = wide[(WIDE_ROWS - build.radius) * 512:]
        assert {valid(pixel) for pixel in flushed} == {1}


def test_full_case_slows_the_flushed_rows():
    assert flush_echoes.flushed_rows_interval(
        ONE, case_of("flush_echoes_full")) == 4
    assert flush_echoes.flushed_rows_interval(
        ONE_R1, case_of("flush_echoes_full")) == 2
    assert flush_echoes.flushed_rows_interval(
        ONE, case_of("flush_echoes_95")) == 2


# Engine share of each row's own echoes, and of the flushed centers, both
# measured on the beats
@pytest.mark.parametrize("run", RUNS, ids=run_id)
def test_every_row_keeps_the_general_rule(run):
    name, build = run
    case = case_of(name)
    scene = scene_of(name, build)
    loads = {}
    for head in range(build.num_heads):
        beats = scene.epochs[0].heads[head]
        starts = pixel_starts(beats)
        pixels = [pixel for frame in frames_of(beats) for pixel in frame]
        cols = [512] * WIDE_ROWS + [case.cols] * NARROW_ROWS
        first = 0
        for row, width in enumerate(cols):
            line = pixels[first:first + width]
            span = (starts[first + width - 1] - starts[first]) * width \
                / (width - 1)
            loads[row] = loads.get(row, 0.0) + \
                sum(valid(pixel) for pixel in line) * build.phases / span
            first += width
    assert max(loads.values()) <= 0.9


# Engine share of the flushed centers, measured on the beats
@pytest.mark.parametrize("run", RUNS, ids=run_id)
def test_engine_share_of_the_flushed_centers(run):
    name, build = run
    case = case_of(name)
    scene = scene_of(name, build)
    interval = flush_echoes.narrow_interval(build, case)
    fast = 2 * build.num_heads
    flushed_load = 0.0
    dense_load = 0.0
    for head in range(build.num_heads):
        wide, _ = frames_of(scene.epochs[0].heads[head])
        split = (WIDE_ROWS - build.radius) * 512
        centers = sum(valid(pixel) for pixel in wide[split:])
        per_pixel = centers / (build.radius * case.cols)
        flushed_load += per_pixel * build.phases / interval
        dense_load += sum(valid(pixel) for pixel in wide[:split]) / split \
            * build.phases / fast
    assert flushed_load <= 0.9 + 1e-9
    assert dense_load == pytest.approx(0.81, abs=0.005)
    if case.share is not None:
        assert flushed_load == pytest.approx(case.share * 0.9, abs=0.01)
    elif case.pattern == "full":
        assert flushed_load == pytest.approx(0.9)
    else:
        expected = build.num_heads * 32 * case.density * build.phases / \
            interval
        assert flushed_load == pytest.approx(expected, abs=0.01)


# What the model expects
@pytest.mark.parametrize("run", RUNS, ids=run_id)
def test_model_expects_both_frames_complete(run):
    name, build = run
    scene = scene_of(name, build)
    assert_two_frames_complete(scene, build.num_heads)


@pytest.mark.parametrize("build", [ONE, TWO])
def test_narrow_frame_is_armed_during_the_wide_one(build):
    scene = scene_of("flush_echoes", build)
    for head in range(build.num_heads):
        geometry = regs.head_address(head, regs.GEOMETRY)
        writes = [access for access in scene.epochs[0].apb
                  if access.kind == "W" and access.addr == geometry]
        assert [access.data for access in writes] == \
            [512 | WIDE_ROWS << 16, 16 | NARROW_ROWS << 16]
        starts = pixel_starts(scene.epochs[0].heads[head])
        assert starts[0] < writes[1].cycle
        assert writes[1].cycle + 40 < starts[WIDE_ROWS * 512]


@pytest.mark.parametrize("case, message", [
    (Case("early", factor=0.99), "rule"),
    (Case("dense", share=1.01), "engine"),
    (Case("heavy", density=0.35), "engine"),
    (Case("wider", cols=512), "narrower"),
])
def test_cases_outside_the_rule_are_refused(case, message):
    with pytest.raises(SceneError, match=message):
        flush_echoes.build_flush_echoes(case.name, ONE, 1, case)
