"""Arithmetic against examples worked by hand from the specification."""

import pytest

from bsu_model.arith import (Aggressor, apply_mode, confidence, flare,
                             flare_term, is_saturated, judge, log2_eighths,
                             summarize)
from bsu_model.config import MODE_FLAG, MODE_OFF, MODE_REMOVE, Config
from bsu_model.fields import Echo


def config(**changes):
    kernel = [0] * 24
    kernel[11] = 20
    itable = [0] * 32
    itable[25] = 3000
    itable[26] = 3000
    itable[28] = 3500
    wtable = [255, 128] + [0] * 14
    base = Config(rows=5, cols=16, amp_sat=1000, width_sat=20, t_min=0x100,
                  margin=0x18, range_gate=8, w_shift=2, kernel=tuple(kernel),
                  wtable=tuple(wtable), itable=tuple(itable))
    return base.with_(**changes)


def test_log2_eighths():
    assert log2_eighths(100) == 52
    assert log2_eighths(1) == 0
    assert log2_eighths(2) == 8
    assert log2_eighths(3) == 12
    assert log2_eighths(8) == 24
    assert log2_eighths(15) == 31
    assert log2_eighths(184_320_000) == 218
    with pytest.raises(ValueError):
        log2_eighths(0)


def test_saturation():
    cfg = config()
    assert is_saturated(Echo(amp=10, width=1, pileup=1), cfg)
    assert is_saturated(Echo(amp=1000, width=20), cfg)
    assert not is_saturated(Echo(amp=999, width=31), cfg)
    assert not is_saturated(Echo(amp=1023, width=19), cfg)
    assert not is_saturated(Echo(amp=1023, width=31, pileup=1, valid=0), cfg)


def test_summary_tie_keeps_earlier_beat():
    cfg = config()
    first = Echo(range=100, amp=1010, width=25)
    second = Echo(range=200, amp=1023, width=26, pileup=1)
    assert summarize([first, second], cfg) == Aggressor(100, 3000, 0)
    stronger = Echo(range=300, amp=1000, width=28)
    assert summarize([first, stronger], cfg) == Aggressor(300, 3500, 0)
    assert summarize([second], cfg) == Aggressor(200, 3000, 1)
    assert summarize([Echo(range=5, amp=50, width=3)], cfg) is None


def test_single_aggressor_term():
    # KERNEL[11] = 20, I = 3000, dr = 5 gives j = 1 and w = 128.
    cfg = config()
    aggressor = Aggressor(1000, 3000, 1)
    assert flare_term(1005, 11, aggressor, cfg) == 7_680_000
    assert flare(1005, [(11, aggressor)], cfg) == 7_680_000


def test_range_gate_and_weight_index():
    cfg = config(range_gate=8, w_shift=0, wtable=tuple(range(100, 116)))
    aggressor = Aggressor(1000, 3000, 0)
    assert flare_term(1008, 11, aggressor, cfg) == 20 * 3000 * 108
    assert flare_term(1009, 11, aggressor, cfg) == 0
    assert flare_term(992, 11, aggressor, cfg) == 20 * 3000 * 108
    wide = cfg.with_(range_gate=16383)
    assert flare_term(1100, 11, aggressor, wide) == 20 * 3000 * 115


def test_largest_flare_fits_33_bits():
    cfg = config(kernel=(255,) * 24, wtable=(255,) * 16, range_gate=16383)
    aggressor = Aggressor(0, 4095, 0)
    total = flare(0, [(k, aggressor) for k in range(24)], cfg)
    assert total == 24 * 255 * 4095 * 255
    assert total < 1 << 33


def test_ghost_boundary():
    cfg = config()
    flare_sum = 7_680_000
    # 175 x 2^20 = 183_500_800 <= 7_680_000 x 24 = 184_320_000
    assert judge(Echo(range=1005, amp=175, width=3), False, flare_sum,
                 cfg) == (1, 128)
    assert judge(Echo(range=1005, amp=176, width=3), False, flare_sum,
                 cfg) == (0, 127)


def test_confidence_zero_cases():
    cfg = config()
    assert confidence(0, 7_650_000, cfg) == 255
    assert confidence(0, 0, cfg) == 128
    assert confidence(5, 0, cfg) == 0
    no_margin = cfg.with_(margin=0)
    assert confidence(0, 7_650_000, no_margin) == 128
    assert confidence(175, 7_650_000, no_margin) == 0
    # Amplitude 0 with margin 0 is still a ghost, since 0 <= 0.
    assert judge(Echo(amp=0), False, 7_650_000, no_margin) == (1, 128)


def test_confidence_zero_for_saturated_or_below_floor():
    cfg = config()
    assert judge(Echo(amp=5), True, 1 << 30, cfg) == (0, 0)
    floor = cfg.t_min << 8
    assert judge(Echo(amp=0), False, floor - 1, cfg) == (0, 0)
    assert judge(Echo(amp=0), False, floor, cfg) == (1, 255)


def test_confidence_clamps():
    cfg = config(margin=0xFF)
    assert confidence(1, (1 << 33) - 1, cfg) == 255
    assert confidence(1023, 1, config(margin=1)) == 0


def test_modes():
    assert apply_mode(1, 140, MODE_OFF) == (0, 0, True)
    assert apply_mode(1, 140, MODE_FLAG) == (1, 140, True)
    assert apply_mode(1, 140, MODE_REMOVE) == (0, 140, False)
    assert apply_mode(0, 90, MODE_REMOVE) == (0, 90, True)
