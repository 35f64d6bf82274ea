"""Kernel map, out-of-frame masking and the two flare paths."""

import random

from bsu_model.build import Build, kernel_index, kernel_offset
from bsu_model.config import MODE_FLAG, Config
from bsu_model.fields import Echo, Record
from bsu_model.scenes.randomized import random_config, random_grid
from bsu_model.scoring import (flare_frame, flare_scalar, score_frame,
                               scored_centers, summaries)


def test_kernel_map():
    assert kernel_index(-2, -2) == 0
    assert kernel_index(0, -1) == 11
    assert kernel_index(0, 1) == 12
    assert kernel_index(2, 2) == 23
    assert all(kernel_index(*kernel_offset(k)) == k for k in range(24))
    inner = [entry for entry, _, _ in Build(radius=1).kernel_entries]
    assert inner == [6, 7, 8, 11, 12, 15, 16, 17]
    assert len(Build(radius=2).kernel_entries) == 24


def corner_config(**changes):
    kernel = tuple(10 + k for k in range(24))
    itable = [0] * 32
    itable[30] = 1000
    return Config(rows=5, cols=16, mode=MODE_FLAG, amp_sat=1000,
                  width_sat=20, t_min=0, margin=0x10, range_gate=100,
                  w_shift=2, kernel=kernel, wtable=(255,) * 16,
                  itable=tuple(itable)).with_(**changes)


def frame_of(config, placed):
    pixels = [[] for _ in range(config.rows * config.cols)]
    for (row, col), echoes in placed.items():
        pixels[row * config.cols + col] = echoes
    return pixels


def test_corner_masking():
    # Aggressors fill the 3 x 3 corner block; the corner center sees only
    # the three of them inside the frame, nothing is mirrored from outside.
    build = Build(1, 64, 3, 2)
    config = corner_config()
    aggressor = Echo(range=500, amp=1023, width=30, pileup=1)
    placed = {(r, c): [aggressor] for r in range(3) for c in range(3)}
    placed[(0, 0)] = [Echo(range=500, amp=1, width=2)]
    pixels = frame_of(config, placed)
    aggressors = summaries(pixels, config)
    expected = sum(config.kernel[kernel_index(dy, dx)] * 1000 * 255
                   for dy in range(3) for dx in range(3) if (dy, dx) != (0, 0))
    assert flare_scalar(build, config, pixels, aggressors, 0) == [expected]
    assert flare_frame(build, config, pixels, aggressors)[0, 0, 0] == expected


def test_far_corner_and_radius_one():
    build = Build(1, 64, 3, 1)
    config = corner_config()
    aggressor = Echo(range=500, amp=1023, width=30, pileup=1)
    corner = (config.rows - 1, config.cols - 1)
    placed = {corner: [aggressor],
              (config.rows - 2, config.cols - 2): [Echo(range=501, amp=3)],
              (config.rows - 3, config.cols - 3): [Echo(range=501, amp=3)]}
    pixels = frame_of(config, placed)
    aggressors = summaries(pixels, config)
    near = (config.rows - 2) * config.cols + config.cols - 2
    far = (config.rows - 3) * config.cols + config.cols - 3
    # 3 x 3 build: (dy, dx) = (1, 1) is entry 17; two steps away is outside.
    assert flare_scalar(build, config, pixels, aggressors, near) == [
        config.kernel[17] * 1000 * 255]
    assert flare_scalar(build, config, pixels, aggressors, far) == [0]
    wide = Build(1, 64, 3, 2)
    assert flare_scalar(wide, config, pixels, aggressors, far) == [
        config.kernel[23] * 1000 * 255]


def test_numpy_and_scalar_paths_agree():
    rng = random.Random(7)
    for radius in (1, 2):
        for echoes in (1, 3, 4):
            build = Build(1, 64, echoes, radius)
            for _ in range(4):
                config = random_config(rng, build, rng.randint(5, 9),
                                       rng.randint(16, 24))
                grid = random_grid(rng, build, config)
                pixels = [pixel for line in grid for pixel in line]
                fast = score_frame(build, 0, config, pixels, True)
                slow = score_frame(build, 0, config, pixels, True,
                                   vectorized=False)
                assert fast.records == slow.records
                assert fast.stats == slow.stats


def test_scored_centers_of_aborted_frame():
    # 16 columns, R = 2, two rows and three pixels accepted: only (0, 0),
    # whose trigger (2, 2) has index 34, is scored.
    assert list(scored_centers(8, 16, 35, 2, False)) == [0]
    assert list(scored_centers(8, 16, 34, 2, False)) == []
    # Last columns clamp their trigger to the last column.
    assert 15 in scored_centers(8, 16, 48, 2, False)
    assert 14 in scored_centers(8, 16, 48, 2, False)
    # Last R rows are never scored in an aborted frame.
    assert max(scored_centers(8, 16, 127, 2, False)) < 6 * 16
    assert len(scored_centers(8, 16, 128, 2, True)) == 128


def test_last_flag_follows_removal():
    build = Build(1, 64, 3, 2)
    config = corner_config(mode=2, t_min=0)
    aggressor = Echo(range=500, amp=1023, width=30, pileup=1)
    placed = {(2, 2): [aggressor],
              (2, 3): [Echo(range=2000, amp=400, width=5),
                       Echo(range=500, amp=1, width=2)]}
    pixels = frame_of(config, placed)
    result = score_frame(build, 0, config, pixels, True)
    victim = [Record.unpack(word) for word in result.records
              if Record.unpack(word).col == 3]
    # The ghost (second echo) is removed, so the first record takes last.
    assert [(r.echo_index, r.last, r.ghost) for r in victim] == [(0, 1, 0)]
    assert result.stats.ghosts_removed == 1
