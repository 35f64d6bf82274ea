"""Bursts of many-echo pixels on a steady head."""

import functools
import math

import pytest

from bsu_model import regs
from bsu_model.build import Build
from bsu_model.fields import FRAME_START
from bsu_model.model import beat_cycles
from bsu_model.scene import SceneError
from bsu_model.scenes import SCENES, burst_echoes
from bsu_model.scenes.burst_echoes import (BURST_COL, BURST_PIXELS, BURST_ROW,
                                           FRAME_SHAPE, SHAPES, Shape)

from apb_reads import final_reads
from beat_lists import frames_of, pixel_starts

ONE = Build(1, 64, 4, 2)
TWO = Build(2, 64, 4, 2)
CASES = [(shape, ONE) for shape in SHAPES] + \
    [(shape, TWO) for shape in SHAPES if shape.interval == 4]
ERR_OVERFLOW = regs.ERR_BASE + 20
REGRESSION_SEED = 121


def case_id(case):
    shape, build = case
    return f"{shape.name}-h{build.num_heads}"


@functools.lru_cache(maxsize=None)
def scene_of(shape, build, seed=REGRESSION_SEED):
    return SCENES[shape.name](shape.name, build, seed)


def valid(pixel):
    return sum(echo.valid for echo in pixel)


def burst_cells(build, shape):
    rows = build.radius + 1 if shape.rows else 1
    return [(row, col) for row in range(BURST_ROW, BURST_ROW + rows)
            for col in range(BURST_COL, BURST_COL + BURST_PIXELS)]


def index_of(cell):
    return cell[0] * FRAME_SHAPE[1] + cell[1]


# Head timing model over the frame
@pytest.mark.parametrize("case", CASES, ids=case_id)
def test_frame_keeps_the_rate_rule(case):
    shape, build = case
    scene = scene_of(shape, build)
    load = 0.0
    steady = 0.0
    cells = {index_of(cell) for cell in burst_cells(build, shape)}
    for head, beats in enumerate(scene.epochs[0].heads):
        starts = pixel_starts(beats)
        pixels = frames_of(beats)[0]
        assert len(pixels) == len(starts) == FRAME_SHAPE[0] * FRAME_SHAPE[1]
        span = starts[-1] + shape.interval - starts[0]
        assert span / len(starts) >= 2 * build.num_heads
        load += sum(valid(pixel) for pixel in pixels) * build.phases / span
        if head > 0:
            cells = set()
        quiet = [pixel for number, pixel in enumerate(pixels)
                 if number not in cells]
        steady += sum(valid(pixel) for pixel in quiet) * build.phases / (
            len(quiet) * shape.interval)
    assert load <= 0.9
    assert steady == pytest.approx(shape.load / 100, abs=0.005)


@pytest.mark.parametrize("case", CASES, ids=case_id)
def test_burst_pixels_and_steady_pixels(case):
    shape, build = case
    scene = scene_of(shape, build)
    cells = {index_of(cell) for cell in burst_cells(build, shape)}
    for head, beats in enumerate(scene.epochs[0].heads):
        for number, pixel in enumerate(frames_of(beats)[0]):
            if head == 0 and number in cells:
                assert len(pixel) == valid(pixel) == shape.echoes
            else:
                assert len(pixel) == 1 and valid(pixel) <= 1


@pytest.mark.parametrize("case", CASES, ids=case_id)
def test_burst_timing(case):
    shape, build = case
    scene = scene_of(shape, build)
    beats = scene.epochs[0].heads[0]
    starts = pixel_starts(beats)
    cells = burst_cells(build, shape)
    for first in cells[::BURST_PIXELS]:
        begin = index_of(first)
        burst = starts[begin:begin + BURST_PIXELS]
        assert [b - a for a, b in zip(burst, burst[1:])] == \
            [shape.echoes] * (BURST_PIXELS - 1)
        after = max(burst[-1] + shape.interval,
                    burst[0] + BURST_PIXELS * 2 * build.num_heads)
        assert starts[begin + BURST_PIXELS] == \
            max(math.ceil(after), burst[-1] + shape.echoes)

    # Beats of a burst come back to back
    assert beats[0].tuser & FRAME_START
    cycles = beat_cycles(beats)
    pixels = frames_of(beats)[0]
    first_beat = sum(len(pixel) for pixel in pixels[:index_of(cells[0])])
    run = cycles[first_beat:first_beat + BURST_PIXELS * shape.echoes]
    assert run == list(range(run[0], run[0] + len(run)))

    # Elsewhere the steady interval, rounded up to whole cycles
    bursts = {index_of(cell) for cell in cells}
    gaps = [b - a for number, (a, b) in enumerate(zip(starts, starts[1:]))
            if number not in bursts and number + 1 not in bursts]
    assert set(gaps) <= {math.floor(shape.interval),
                         math.ceil(shape.interval)}
    assert sum(gaps) / len(gaps) == pytest.approx(shape.interval, abs=0.01)


@pytest.mark.parametrize("case", CASES, ids=case_id)
def test_model_expects_no_overflow(case):
    shape, build = case
    scene = scene_of(shape, build)
    for head in range(build.num_heads):
        assert [line[:2] for line in scene.stats[head][-1]] == [(0, 0)]
        reads = final_reads(scene, head)
        assert reads[ERR_OVERFLOW] == 0
        assert reads[regs.FRAME_COUNT] == 1
        echoes = sum(valid(pixel)
                     for pixel in frames_of(scene.epochs[0].heads[head])[0])
        assert len(scene.records[head][-1]) == echoes


def test_other_heads_keep_the_steady_interval():
    shape = Shape(4, 75, 2, rows=True)
    scene = scene_of(shape, TWO)
    starts = pixel_starts(scene.epochs[0].heads[1])
    assert {b - a for a, b in zip(starts, starts[1:])} == {4}
    bursty = pixel_starts(scene.epochs[0].heads[0])
    assert bursty[-1] == starts[-1]


def test_example_of_the_specification():
    shape = Shape(4, 75, 4)
    assert shape.name == "burst_echoes_p4_l75_e4"
    assert shape in SHAPES
    assert Shape(4, 75, 4, rows=True) in SHAPES
    pixels = frames_of(scene_of(shape, ONE).epochs[0].heads[0])[0]
    echoes = sum(valid(pixels[index_of(cell)])
                 for cell in burst_cells(ONE, shape))
    assert echoes * ONE.phases == 96


def test_names_are_unique():
    names = [shape.name for shape in SHAPES]
    assert len(set(names)) == len(names)
    assert "burst_echoes_p4_25_l60_e4_rows" in names
    assert all(name in SCENES for name in names)


@pytest.mark.parametrize("build, shape, message", [
    (ONE, Shape(2, 88, 4, rows=True), "engine"),
    (TWO, Shape(4, 88, 4, rows=True), "engine"),
    (TWO, Shape(3, 50, 2), "2 x NUM_HEADS"),
    (ONE, Shape(4, 90, 2), "one-echo pixels"),
    (Build(1, 64, 3, 2), Shape(4, 75, 4), "ECHOES"),
])
def test_scenes_outside_the_rule_are_refused(build, shape, message):
    with pytest.raises(SceneError, match=message):
        burst_echoes.build_burst_echoes(shape.name, build, 1, shape)
