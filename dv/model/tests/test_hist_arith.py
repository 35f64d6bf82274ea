"""Histogram engine arithmetic against examples worked by hand."""

import numpy as np
import pytest

from bsu_hist_model.arith import (LOG_TABLE, Candidate, echo_fields,
                                  echo_list, find_candidates, log_entry,
                                  offset_quotient, scan_lane, sub_bin_offset,
                                  survival)
from bsu_hist_model.build import Build
from bsu_hist_model.config import Config


def test_log_table_values():
    assert LOG_TABLE[0] == 0
    assert LOG_TABLE[1] == 2048
    assert LOG_TABLE[3] == 5294
    assert LOG_TABLE[10] == 8851
    assert LOG_TABLE[14] == 9845
    assert LOG_TABLE[255] == 18420
    assert LOG_TABLE.max() < 1 << 15


def test_log_table_doubling_is_exact():
    # Adding one to log2 n adds exactly 2048 whatever the rounding
    for n in range(1, 128):
        assert log_entry(2 * n) == log_entry(n) + 2048


def test_log_table_rounds_half_up():
    for n in range(1, 256):
        exact = 2048 * np.log2(n)
        assert abs(log_entry(n) - 2048 - exact) <= 0.5 + 1e-9


def test_offset_example_from_the_specification():
    assert sub_bin_offset(9000, 12000, 11000, 5) == 8


@pytest.mark.parametrize("left, peak, right, shift, offset", [
    (100, 100, 100, 5, 0),      # d = 0
    (500, 300, 100, 5, 0),      # d <= 0
    (0, 100, 150, 3, 4),        # m >= d: q = 32, half a bin at S = 3
    (150, 100, 0, 3, -4),
    (0, 300, 200, 3, 2),        # q = 16
    (1389, 1653, 659, 2, -1),   # q = 18
    (1000, 1000, 999, 0, 0),    # q = 0 at S = 0
])
def test_offset_cases(left, peak, right, shift, offset):
    assert sub_bin_offset(left, peak, right, shift) == offset


def test_survival_clamps_at_zero():
    counts = np.array([3, 0, 4, 5, 0])
    assert list(survival(counts, 8, 8)) == [8, 5, 5, 1, 0, 0, 0, 0]


def small_histogram():
    """N = 16, W = 2, A = 8: counts 2, 4, 2 in bins 20 to 22."""
    config = Config(cols=8, rows=1, bin_shift=2, window=2, amb_log2=3,
                    t_min=1024, count_min=2, survival_min=2, min_run=1,
                    width_level=512, pileup_level=4096, amp_shift=2,
                    echo_limit=2)
    counts = np.zeros(256, dtype=np.int64)
    counts[20:23] = [2, 4, 2]
    return counts, config


def test_small_histogram_by_hand():
    # n: 16 up to bin 20, then 14, 10, 8. T(16) = 10240, T(14) = 9845,
    # T(10) = 8851, T(8) = 8192. y[20] = 10240 - 8851 = 1389,
    # y[21] = 9845 - 8192 = 1653, y[22] = 8851 - 8192 = 659; only windows
    # 20 and 21 reach 1024. The rates of bins 20 and 21 are 395 and 994.
    counts, config = small_histogram()
    amb, candidates = find_candidates(counts, 16, config, 256)
    assert amb == 0
    assert candidates == [Candidate(pos=21, peak_bin=21, y_max=1653,
                                    y_left=1389, y_right=659, width=1,
                                    pileup=False)]
    # d = 1258, m = 730, q = 18, offset (18 << 2) >> 6 = 1 towards the left
    echo = scan_lane(counts, 16, config, 256).echoes[0]
    assert (echo.range, echo.amp, echo.width, echo.pileup) == \
        (84 + 4 - 1, 1653 >> 2, 1, False)
    assert echo.tdata() == 87 | 413 << 14 | 1 << 24 | 1 << 30


def test_saturated_pixel_reports_its_peak_bin():
    # Every one of 20 shots hits bin 200: n falls from 20 to 0 there
    config = Config.reset(Build())
    counts = np.zeros(512, dtype=np.int64)
    counts[200] = 20
    result = scan_lane(counts, 20, config, 512)
    assert result.ambient == 0
    (echo,) = result.echoes
    assert (echo.range, echo.amp, echo.width, echo.pileup) == \
        (200, 10899 >> 4, 1, True)
    assert echo.tdata() == 0x61AA40C8


def test_pileup_range_is_bin_center():
    config = Config.reset(Build()).with_(bin_shift=3)
    candidate = Candidate(pos=97, peak_bin=100, y_max=5000, y_left=0,
                          y_right=5000, width=3, pileup=True)
    assert echo_fields(candidate, 0, config).range == (100 << 3) + 4


def test_amplitude_below_ambient_and_saturation():
    config = Config.reset(Build()).with_(amp_shift=0)
    weak = Candidate(40, 40, 1000, 0, 0, 1, False)
    strong = Candidate(40, 40, 20000, 0, 0, 1, False)
    assert echo_fields(weak, 1200, config).amp == 0
    assert echo_fields(strong, 0, config).amp == 1023


def test_range_saturates():
    config = Config.reset(Build()).with_(bin_shift=5, window=8)
    far = Candidate(511, 511, 9000, 8000, 8999, 1, False)
    assert echo_fields(far, 0, config).range == 16383


def test_width_saturates_at_31():
    config = Config.reset(Build()).with_(window=1, amb_log2=3, t_min=10,
                                         count_min=1, survival_min=1,
                                         min_run=1, width_level=1,
                                         pileup_level=0x7FFF)
    counts = np.zeros(512, dtype=np.int64)
    counts[100:140] = 2
    (echo,) = scan_lane(counts, 80, config, 512).echoes
    assert echo.width == 31


def test_runs_shorter_than_min_run_are_dropped():
    counts, config = small_histogram()
    assert find_candidates(counts, 16, config.with_(min_run=3), 256)[1] == []


def test_window_below_blind_zone_never_passes():
    counts, config = small_histogram()
    assert find_candidates(counts, 16, config.with_(amb_log2=5), 256)[1] == []


def candidates(*y_values):
    return [Candidate(pos=10 * (i + 1), peak_bin=10 * (i + 1), y_max=y,
                      y_left=0, y_right=0, width=1, pileup=False)
            for i, y in enumerate(y_values)]


def positions(kept):
    return [c.pos for c in kept]


def test_list_ties_keep_the_nearer_echo():
    kept, evicted = echo_list(candidates(5, 5, 5), 2)
    assert positions(kept) == [10, 20] and evicted == 1
    kept, evicted = echo_list(candidates(5, 5), 1)
    assert positions(kept) == [10] and evicted == 1


def test_list_replaces_the_weakest():
    kept, evicted = echo_list(candidates(5, 3, 4), 2)
    assert positions(kept) == [10, 30] and evicted == 1


def test_list_replaces_the_farthest_of_equal_weakest():
    kept, evicted = echo_list(candidates(3, 3, 4), 2)
    assert positions(kept) == [10, 30] and evicted == 1
    kept, evicted = echo_list(candidates(6, 3, 3, 9, 1), 3)
    assert positions(kept) == [10, 20, 40] and evicted == 2


def test_halving_surfaces_tie():
    # Each surface takes half the survivors, so every y_max is 2048
    config = Config.reset(Build()).with_(echo_limit=1)
    counts = np.zeros(512, dtype=np.int64)
    counts[[60, 120, 180]] = [32, 16, 8]
    amb, found = find_candidates(counts, 64, config, 512)
    assert [c.y_max for c in found] == [2048, 2048, 2048]
    result = scan_lane(counts, 64, config, 512)
    assert result.evicted == 2
    # Windows 57 to 60 hold bin 60 and tie, so p = 57: y_left = 0 and
    # y_right = 2048 give d = 2048 = m, an offset of half a bin (0 at S = 0)
    assert result.echoes[0].range == 57 + 2


def test_divider_matches_floor_division():
    rng = np.random.default_rng(5)
    for _ in range(2000):
        d = int(rng.integers(1, 1 << 17))
        m = int(rng.integers(0, d))
        assert offset_quotient(d, m) == 32 * m // d
