"""Physical scene generator and the masking-quality measurement."""

import importlib.util
import os
import random
import statistics

import pytest

from bsu_model.arith import summarize
from bsu_model.build import Build, kernel_index
from bsu_model.fields import Echo, Record
from bsu_model.scene import Label
from bsu_model.scenes.builder import scene_config
from bsu_model.scenes.physical import (HALO, TRUE, LabelError, label_shares,
                                       masked_shares, physical_frame,
                                       poisson)

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..",
                                    ".."))
DEFAULT = Build(2, 512, 3, 2)


def load_quality():
    spec = importlib.util.spec_from_file_location(
        "quality", os.path.join(ROOT, "dv", "quality.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


quality = load_quality()


def labelled_frame(seed, build=DEFAULT, **changes):
    config = scene_config(48, 96, **changes)
    rng = random.Random(seed)
    grid, labels = physical_frame(rng, build, config)
    return config, grid, labels


def aggressors_of(grid, config):
    found = {}
    for row, line in enumerate(grid):
        for col, pixel in enumerate(line):
            aggressor = summarize(pixel, config)
            if aggressor is not None:
                found[(row, col)] = aggressor
    return found


# Generator
@pytest.mark.parametrize("seed", [1, 2, 3, 4])
def test_true_echoes_are_out_of_range_of_every_aggressor(seed):
    config, grid, labels = labelled_frame(seed)
    aggressors = aggressors_of(grid, config)
    assert aggressors
    for row, col, index, label in labels:
        echo = grid[row][col][index]
        if label != TRUE or summarize([echo], config) is not None:
            continue
        for _, dy, dx in DEFAULT.kernel_entries:
            aggressor = aggressors.get((row + dy, col + dx))
            if aggressor is not None:
                assert abs(echo.range - aggressor.range) > config.range_gate


@pytest.mark.parametrize("seed", [1, 2])
def test_halos_follow_the_programmed_kernel(seed):
    # Only the neighbour to the right throws flare, so every halo echo has
    # an aggressor there
    kernel = [0] * 24
    kernel[kernel_index(0, 1)] = 255
    config, grid, labels = labelled_frame(seed, kernel=tuple(kernel))
    aggressors = aggressors_of(grid, config)
    halos = [(row, col) for row, col, _, label in labels if label == HALO]
    assert len(halos) > 20
    for row, col in halos:
        assert (row, col + 1) in aggressors


def test_halos_grow_with_the_kernel():
    weak = [round(entry / 2) for entry in scene_config(8, 16).kernel]
    halos = []
    for kernel in (tuple(weak), scene_config(8, 16).kernel):
        _, _, labels = labelled_frame(5, kernel=kernel)
        halos.append(sum(label == HALO for _, _, _, label in labels))
    assert halos[0] < halos[1]


def test_halo_echoes_are_weak_and_labelled_per_beat():
    config, grid, labels = labelled_frame(7)
    assert {label for _, _, _, label in labels} == {HALO, TRUE}
    for row, col, index, label in labels:
        echo = grid[row][col][index]
        if label == HALO:
            assert summarize([echo], config) is None
            assert echo.amp >= 16 and echo.width <= 6
    counted = {(row, col) for row, col, _, _ in labels}
    for row, line in enumerate(grid):
        for col, pixel in enumerate(line):
            assert len(pixel) <= DEFAULT.echoes
            assert bool(pixel) == ((row, col) in counted)


@pytest.mark.parametrize("mean", [0.5, 4, 30, 500])
def test_poisson_noise_has_the_right_spread(mean):
    rng = random.Random(11)
    samples = [poisson(rng, mean) for _ in range(4000)]
    assert statistics.mean(samples) == pytest.approx(mean, rel=0.08, abs=0.05)
    assert statistics.variance(samples) == pytest.approx(mean, rel=0.15,
                                                         abs=0.05)


# Shares from records
def record(head, row, col, index, ghost=0):
    return Record(Echo(range=100, amp=20, width=3), ghost, 0, head, row, col,
                  index).pack()


LABELS = [Label(0, 0, 0, 1, 0, HALO), Label(0, 0, 0, 1, 1, TRUE),
          Label(0, 0, 2, 0, 0, TRUE), Label(1, 0, 0, 1, 0, HALO),
          Label(0, 1, 3, 3, 0, HALO)]


def test_flag_mode_pairs_every_record_with_its_label():
    records = [record(0, 0, 1, 0, 1), record(1, 3, 3, 0, 0),
               record(0, 0, 1, 1, 0), record(0, 2, 0, 0, 1),
               record(0, 0, 1, 0, 1)]
    shares = label_shares(records, LABELS, missing_masked=False)
    assert shares == {HALO: (2, 3), TRUE: (1, 2)}


def test_flag_mode_refuses_missing_extra_and_misplaced_records():
    complete = [record(0, 0, 1, 0), record(0, 0, 1, 1), record(0, 2, 0, 0),
                record(0, 0, 1, 0), record(1, 3, 3, 0)]
    with pytest.raises(LabelError):
        label_shares(complete[:-2] + complete[-1:], LABELS, False)
    with pytest.raises(LabelError):
        label_shares(complete + [record(0, 5, 5, 0)], LABELS, False)
    with pytest.raises(LabelError):
        label_shares([complete[1], complete[0]] + complete[2:], LABELS, False)
    with pytest.raises(LabelError):
        label_shares(complete + [record(2, 0, 0, 0)], LABELS, False)


def test_remove_mode_counts_missing_records_as_masked():
    records = [record(0, 0, 1, 1), record(0, 0, 1, 0), record(1, 3, 3, 0)]
    shares = label_shares(records, LABELS, missing_masked=True)
    assert shares == {HALO: (1, 3), TRUE: (1, 2)}


def test_model_shares_of_a_small_quality_scene():
    build = Build(2, 512, 2, 2)
    config = quality.quality_config(build, 16, 32, margin=quality.MARGIN,
                                    t_min=quality.T_MIN)
    scene = quality.build_quality("quality", build, quality.TUNING_SEEDS[0],
                                  config, frames=1)
    shares = masked_shares(scene)
    records = [word for parts in scene.records for part in parts
               for word in part]
    assert label_shares(records, scene.labels, False) == shares
    assert {label.head for label in scene.labels} == {0, 1}
    assert shares[HALO][1] > 20 and shares[TRUE][1] > 200
    assert quality.verdict(shares[HALO], shares[TRUE]) == []


# Measurement script
def test_seeds_are_named_and_disjoint():
    assert quality.TUNING_SEEDS and quality.MEASUREMENT_SEEDS
    assert not set(quality.TUNING_SEEDS) & set(quality.MEASUREMENT_SEEDS)
    readme = open(os.path.join(ROOT, "dv", "model", "README.rst"),
                  encoding="utf-8").read()
    for seed in quality.TUNING_SEEDS + quality.MEASUREMENT_SEEDS:
        assert str(seed) in readme


def test_verdict_holds_both_targets():
    assert quality.verdict((97, 100), (1, 100)) == []
    assert quality.verdict((96, 100), (0, 100))
    assert quality.verdict((100, 100), (2, 100))
    assert quality.verdict((0, 0), (0, 100))
    assert quality.verdict((10, 10), (0, 0))


def test_records_file_must_parse(tmp_path):
    path = tmp_path / "records.txt"
    with pytest.raises(quality.InputError):
        quality.parse_records(path)
    path.write_text("0123456789abcdef\nfedcba9876543210\n")
    assert quality.parse_records(path) == [0x0123456789ABCDEF,
                                           0xFEDCBA9876543210]
    for bad in ("0123456789abcde\n", "0123456789abcdeg\n", "x\n"):
        path.write_text(bad)
        with pytest.raises(quality.InputError):
            quality.parse_records(path)


def test_labels_file_must_parse(tmp_path):
    path = tmp_path / "labels.txt"
    with pytest.raises(quality.InputError):
        quality.parse_labels(path)
    path.write_text("# frame 0\n0 1 2 0 halo\n1 4 5 2 true\n# frame 1\n"
                    "0 1 2 0 true\n")
    assert quality.parse_labels(path) == [Label(0, 0, 1, 2, 0, HALO),
                                          Label(0, 1, 4, 5, 2, TRUE),
                                          Label(1, 0, 1, 2, 0, TRUE)]
    for bad in ("0 1 2 0 halo\n", "# frame 0\n0 1 2 halo\n",
                "# frame 0\n0 1 2 0 ghost\n", "# frame x\n0 1 2 0 true\n",
                "# frame 0\n"):
        path.write_text(bad)
        with pytest.raises(quality.InputError):
            quality.parse_labels(path)
