"""Scenes for the design review's framing and confidence cases."""

from bsu_model import regs
from bsu_model.arith import is_saturated
from bsu_model.build import Build
from bsu_model.fields import FRAME_START, LINE_END, PIXEL_END, Record
from bsu_model.model import beat_cycles
from bsu_model.scenes import build_scene, review
from bsu_model.scenes.builder import pixel_interval, scene_config
from bsu_model.scoring import score_frame

from beat_lists import frames_of

ONE = Build(1, 512, 3, 2)
FOUR = Build(4, 512, 3, 2)
SEED = 71


def records_by_frame(scene, head=0):
    words = scene.records[head][-1]
    split = []
    for _, _, echoes_in, _, _, removed, drop_abort in scene.stats[head][-1]:
        count = echoes_in - drop_abort - removed
        split.append([Record.unpack(word) for word in words[:count]])
        words = words[count:]
    assert not words
    return split


def read_value(scene, head, offset):
    addr = regs.head_address(head, offset)
    values = [access.data for epoch in scene.epochs for access in epoch.apb
              if access.kind == "R" and access.addr == addr]
    assert values
    return values[-1]


def writes_to(scene, addr):
    return [access for epoch in scene.epochs for access in epoch.apb
            if access.kind == "W" and access.addr == addr]


def error_count(scene, cause):
    return read_value(scene, 0, regs.ERRORS[cause - 1]) & 0xFFFF


def test_commit_rewind_keeps_the_second_set():
    first, second = review.rewind_settings()
    scene = build_scene("review_commit_rewind", ONE, SEED)
    stats = scene.stats[0][0]
    assert [line[:2] for line in stats] == [(0, 0), (1, 4), (0, 0), (0, 0)]

    # Every shadow field differs between the two sets
    for name in ("rows", "cols", "amp_sat", "width_sat", "t_min", "margin",
                 "range_gate", "w_shift", "kernel", "itable"):
        assert getattr(first, name) != getattr(second, name), name

    # F+1 runs row 0 past the first set's columns and classifies with B
    echo = review.borderline(3000)
    assert is_saturated(echo, second) and not is_saturated(echo, first)
    cut = len(range(0, review.REWIND_COLUMNS, 4))
    assert stats[1][2:] == (cut, cut, 0, 0, cut)
    assert error_count(scene, 4) == 1
    assert error_count(scene, 3) == 0

    # F+2 and F+3 score with B, and A's classification would not match
    frames = frames_of(scene.epochs[0].heads[0])
    records = records_by_frame(scene)
    old_rules = first.with_(rows=second.rows, cols=second.cols)
    for number in (2, 3):
        pixels = frames[number]
        assert len(pixels) == second.rows * second.cols
        expected = score_frame(ONE, 0, second, pixels, complete=True)
        assert [record.pack() for record in records[number]] == \
            expected.records
        assert max(record.row for record in records[number]) == \
            second.rows - 1
        assert max(record.col for record in records[number]) == \
            second.cols - 1
        other = score_frame(ONE, 0, old_rules, pixels, complete=True)
        assert other.records != expected.records
        assert other.stats.sat_pixels != stats[number][3]

    assert read_value(scene, 0, regs.ARM) == 0
    assert read_value(scene, 0, regs.FRAME_COUNT) == 4


def test_abort_load_head_0_does_not_depend_on_the_other_heads():
    alone = build_scene("review_abort_load", ONE, SEED)
    loaded = build_scene("review_abort_load", FOUR, SEED)
    assert alone.epochs[0].heads[0] == loaded.epochs[0].heads[0]
    assert alone.records[0] == loaded.records[0]
    assert alone.stats[0] == loaded.stats[0]

    # All four heads start in phase with full pixels
    starts = []
    for beats in loaded.epochs[0].heads:
        cycles = beat_cycles(beats)
        starts.append([cycle for beat, cycle in zip(beats, cycles)
                       if beat.tuser & FRAME_START][0])
        sizes = [len(pixel) for frame in frames_of(beats) for pixel in frame]
        assert set(sizes) == {FOUR.echoes}
    assert len(set(starts)) == 1


def test_abort_load_truncation_and_scored_centers():
    scene = build_scene("review_abort_load", FOUR, SEED)
    beats = scene.epochs[0].heads[0]
    cycles = beat_cycles(beats)
    rows, cols = 12, 32
    radius = FOUR.radius

    # The frame start comes one pixel interval after row 9's last pixel
    starts = [cycle for beat, cycle in zip(beats, cycles)
              if beat.tuser & FRAME_START]
    pixel_starts = [cycle for number, cycle in enumerate(cycles)
                    if number == 0 or beats[number - 1].tuser & PIXEL_END]
    last_pixel = pixel_starts[review.ABORT_ROWS * cols - 1]
    interval = pixel_interval(FOUR, 4)
    assert starts[1] - last_pixel == interval

    stats = scene.stats[0][0]
    assert stats[0][:2] == (1, 4)
    assert stats[1][:2] == (0, 0)
    scored_rows = review.ABORT_ROWS - radius
    assert stats[0][2] == review.ABORT_ROWS * cols * FOUR.echoes
    assert stats[0][6] == radius * cols * FOUR.echoes

    records = records_by_frame(scene)
    assert {(record.row, record.col) for record in records[0]} == \
        {(row, col) for row in range(scored_rows) for col in range(cols)}
    assert len(records[1]) == rows * cols * FOUR.echoes


def test_after_complete_changes_nothing():
    scene = build_scene("review_after_complete", ONE, SEED)
    stats = scene.stats[0][0]
    assert [line[:2] for line in stats] == [(0, 0)] * 3
    assert error_count(scene, 5) == 1
    assert error_count(scene, 4) == 0
    assert error_count(scene, 7) == 0
    assert read_value(scene, 0, regs.FRAME_COUNT) == 3

    beats = scene.epochs[0].heads[0]
    cycles = beat_cycles(beats)
    config = scene_config(8, 16)
    line_ends = [number for number, beat in enumerate(beats)
                 if beat.tuser & PIXEL_END and beat.tuser & LINE_END]
    frame_beats = line_ends[config.rows - 1] + 1
    last_line_end = cycles[frame_beats - 1]
    stray = beats[frame_beats:frame_beats + config.cols]
    assert cycles[frame_beats] - last_line_end == review.STRAY_LINE_DELAY
    assert not any(beat.tuser & FRAME_START for beat in stray)
    assert beats[frame_beats + config.cols].tuser & FRAME_START
    assert read_value(scene, 0, regs.DISCARDED) == config.cols

    # The first frame scores as if nothing followed it
    frames = frames_of(beats)
    records = records_by_frame(scene)
    pixels = config.rows * config.cols
    assert len(frames[0]) == pixels + config.cols
    expected = score_frame(ONE, 0, config, frames[0][:pixels],
                           complete=True)
    assert [record.pack() for record in records[0]] == expected.records
    for record in records[0]:
        if record.row >= config.rows - 2 and record.col < 5:
            assert (record.ghost, record.confidence) == (0, 0)

    # ENABLE goes low and high between the last two frames
    ctrl = [access.data for access in
            writes_to(scene, regs.head_address(0, regs.CTRL))]
    assert ctrl == [1, 0, 1]


def test_zero_amplitude_confidence():
    scene = build_scene("review_zero_amp", ONE, SEED)
    assert [line[:2] for line in scene.stats[0][0]] == [(0, 0)] * 2
    frames = []
    for records in records_by_frame(scene):
        frames.append({(record.row, record.col, record.echo_index):
                       (record.ghost, record.confidence)
                       for record in records})
    without_margin, with_margin = frames

    # Lit amplitude 0: 128 when F x M is 0, 255 once it is not
    for key in ((2, 5, 0), (3, 4, 0), (4, 11, 0), (1, 3, 1)):
        assert without_margin[key] == (1, 128)
        assert with_margin[key] == (1, 255)
    assert (1, 3, 0) not in without_margin

    # Lit amplitude above 0 with MARGIN 0 is neither ghost nor confident
    for key in ((1, 4, 0), (5, 10, 1)):
        assert without_margin[key] == (0, 0)
        assert with_margin[key][1] > 0

    # Saturated, gated off or out of reach: 0 whatever the margin
    for key in ((6, 12, 0), (2, 6, 0), (7, 0, 0), (0, 15, 0)):
        assert without_margin[key] == (0, 0)
        assert with_margin[key] == (0, 0)

    margins = [access.data for access in
               writes_to(scene, regs.head_address(0, regs.MARGIN))]
    assert margins == [0, 0x18]
