"""Bursts of many-echo pixels on a steady head."""

import functools
import hashlib
import math
import os

import pytest

from bsu_model import regs
from bsu_model.build import Build
from bsu_model.fields import FRAME_START
from bsu_model.model import beat_cycles
from bsu_model.scene import SceneError, write_scene
from bsu_model.scenes import SCENES, burst_echoes
from bsu_model.scenes.burst_echoes import (BURST_COL, BURST_PIXELS, BURST_ROW,
                                           FRAME_SHAPE, MULTI_HEAD_SHAPES,
                                           ONE_HEAD_SHAPES, SHAPES, Shape)

from apb_reads import final_reads
from beat_lists import frames_of, pixel_starts, valid

ONE = Build(1, 64, 4, 2)
TWO = Build(2, 64, 4, 2)
FIRST_CASES = [(shape, ONE) for shape in ONE_HEAD_SHAPES] + \
    [(shape, TWO) for shape in ONE_HEAD_SHAPES if shape.interval == 4]
MULTI_HEAD_CASES = [(shape, Build(heads, 64, 4, 2))
                    for heads, shapes in MULTI_HEAD_SHAPES.items()
                    for shape in shapes]
CASES = FIRST_CASES + MULTI_HEAD_CASES
ERR_OVERFLOW = regs.ERR_BASE + 20
REGRESSION_SEED = 121
REGRESSION = os.path.join(os.path.dirname(__file__), "..", "..", "tests",
                          "regression.txt")

# Digest of every file of the first 90 scenes, which must stay byte for byte
# as they are, so that their regression rows and known issues still hold
FIRST_CASES_DIGEST = \
    "52680e76771dbbfa70fdc8dc85e40c31663e66799cf74d132fb5bb61b35ac5ee"


def case_id(case):
    shape, build = case
    return f"{shape.name}-h{build.num_heads}"


@functools.lru_cache(maxsize=None)
def scene_of(shape, build, seed=REGRESSION_SEED):
    return SCENES[shape.name](shape.name, build, seed)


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


# Existing scenes unchanged
def test_first_scenes_are_unchanged(tmp_path):
    digest = hashlib.sha256()
    for shape, build in FIRST_CASES:
        folder = tmp_path / f"{shape.name}_{build.num_heads}"
        write_scene(scene_of(shape, build), folder)
        for name in sorted(os.listdir(folder)):
            digest.update(f"{shape.name} {build.line()} {name}\n".encode())
            digest.update((folder / name).read_bytes())
    assert len(FIRST_CASES) == 90
    assert digest.hexdigest() == FIRST_CASES_DIGEST


def test_shape_list_keeps_its_order():
    assert SHAPES[:len(ONE_HEAD_SHAPES)] == ONE_HEAD_SHAPES
    assert len(ONE_HEAD_SHAPES) == 72
    assert ONE_HEAD_SHAPES[0].name == "burst_echoes_p2_l75_e2"
    assert ONE_HEAD_SHAPES[-1].name == "burst_echoes_p12_l25_e4_rows"


# Multi-head shapes
def work_intervals(shape, build):
    return BURST_PIXELS * shape.echoes * build.phases / shape.interval


@pytest.mark.parametrize("heads", [2, 3, 4])
def test_multi_head_shapes(heads):
    shapes = MULTI_HEAD_SHAPES[heads]
    assert len(set(shapes)) == len(shapes)
    assert all(shape.interval >= 2 * heads for shape in shapes)
    assert {shape.load for shape in shapes} >= {25, 75}

    # Every point runs in one row and in R + 1 rows
    points = {(shape.interval, shape.load, shape.echoes) for shape in shapes}
    assert {(shape.interval, shape.load, shape.echoes, shape.rows)
            for shape in shapes} == {point + (rows,) for point in points
                                     for rows in (False, True)}


def test_multi_head_names():
    names = {shape.name for shapes in MULTI_HEAD_SHAPES.values()
             for shape in shapes}
    assert "burst_echoes_p5_l75_e2_rows" in names
    assert "burst_echoes_p10_l25_e4" in names
    assert all(name in SCENES for name in names)
    assert names - {shape.name for shape in ONE_HEAD_SHAPES} == \
        {shape.name for shape in SHAPES[len(ONE_HEAD_SHAPES):]}
    assert Shape(6, 50, 3, rows=True) in ONE_HEAD_SHAPES
    assert Shape(6, 50, 3, rows=True) in MULTI_HEAD_SHAPES[3]


@pytest.mark.parametrize("case", MULTI_HEAD_CASES, ids=case_id)
def test_work_of_the_burst_row(case):
    shape, build = case
    beats = scene_of(shape, build).epochs[0].heads[0]
    pixels = frames_of(beats)[0]
    starts = pixel_starts(beats)
    last = burst_cells(build, shape)[-1][0]
    burst = [pixels[index_of((last, col))]
             for col in range(BURST_COL, BURST_COL + BURST_PIXELS)]
    work = sum(valid(pixel) for pixel in burst) * build.phases

    # Row R below the last burst row releases its centers at the steady P
    below = [starts[index_of((last + build.radius, col))]
             for col in range(BURST_COL, BURST_COL + BURST_PIXELS + 1)]
    interval = (below[-1] - below[0]) / BURST_PIXELS
    assert interval == pytest.approx(shape.interval, abs=0.5 / BURST_PIXELS)
    assert work / shape.interval == work_intervals(shape, build)


def test_multi_head_values():
    values = {heads: sorted({round(work_intervals(shape, Build(heads, 64, 4,
                                                               2)), 1)
                             for shape in shapes})
              for heads, shapes in MULTI_HEAD_SHAPES.items()}
    assert values == {2: [8.0, 9.6, 12.0, 14.4, 16.0],
                      3: [8.0, 10.3, 12.0, 13.7, 16.0],
                      4: [6.0, 7.2, 9.0, 9.6, 12.0]}


def test_regression_rows():
    rows = []
    with open(REGRESSION, encoding="ascii") as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words and words[0].startswith("burst_echoes_"):
                rows.append(tuple(words))
    expected = [(shape.name, str(build.num_heads), "64", "4", "2",
                 str(REGRESSION_SEED)) for shape, build in CASES]
    assert sorted(rows) == sorted(expected)
    assert len(set(rows)) == len(rows)


@pytest.mark.parametrize("build, shape, message", [
    (Build(3, 64, 4, 2), Shape(5, 25, 3), "2 x NUM_HEADS"),
    (Build(4, 64, 4, 2), Shape(6, 75, 2), "2 x NUM_HEADS"),
    (Build(3, 64, 4, 2), Shape(6, 160, 2), "one-echo pixels"),
    (Build(4, 64, 4, 2), Shape(8, 88, 4, rows=True), "engine"),
])
def test_multi_head_scenes_outside_the_rule_are_refused(build, shape,
                                                        message):
    with pytest.raises(SceneError, match=message):
        burst_echoes.build_burst_echoes(shape.name, build, 1, shape)
