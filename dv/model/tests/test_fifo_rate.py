"""Pixel FIFO room at rates inside the head timing model."""

import functools

import pytest

from bsu_model import regs
from bsu_model.build import Build
from bsu_model.fields import FRAME_START, PIXEL_END, Echo
from bsu_model.ingress import TRUNCATED, HeadIngress
from bsu_model.regs import RegisterFile
from bsu_model.scene import SceneError
from bsu_model.scenes import SCENES, fifo_rate

from apb_reads import final_reads
from beat_lists import frames_of, pixel_starts

SMALL = Build(1, 64, 1, 1)
SMALL_TWO = Build(2, 64, 1, 1)
ONE = Build(1, 512, 3, 2)
TWO = Build(2, 512, 3, 2)
FOUR = Build(4, 512, 3, 2)
FOUR_R1 = Build(4, 512, 3, 1)

ERR_TRUNCATED = regs.ERR_BASE + 12
ERR_OVERFLOW = regs.ERR_BASE + 20


@functools.lru_cache(maxsize=None)
def scene_of(name, build, seed=1):
    return SCENES[name](name, build, seed)


def causes(scene, head):
    return [line[1] for line in scene.stats[head][-1]]


def assert_no_overflow(scene):
    for head in range(scene.build.num_heads):
        assert 6 not in causes(scene, head)
        assert final_reads(scene, head)[ERR_OVERFLOW] == 0


def frame_starts(beats):
    starts = []
    cycle = -1
    for beat in beats:
        cycle += 1 + beat.gap
        if beat.tuser & FRAME_START:
            starts.append(cycle)
    return starts


def last_cycle(beats):
    return sum(beat.gap + 1 for beat in beats) - 1


# Wider frame right behind a narrower one
@pytest.mark.parametrize("name, narrow, wide", [
    ("wider_16_40", 16, 40), ("wider_16_32", 16, 32), ("wider_16_64", 16, 64),
    ("wider_40_64", 40, 64), ("wider_16_17", 16, 17)])
@pytest.mark.parametrize("build", [SMALL, SMALL_TWO, FOUR_R1])
def test_wider_frame_follows_at_once(name, narrow, wide, build):
    scene = scene_of(name, build)
    interval = 2 * build.num_heads
    for head in range(build.num_heads):
        beats = scene.epochs[0].heads[head]
        frames = frames_of(beats)
        assert [len(frame) for frame in frames] == [narrow * 5, wide * 5]
        starts = pixel_starts(beats)
        assert {b - a for a, b in zip(starts, starts[1:narrow * 5])} == \
            {interval}
        assert {b - a for a, b in zip(starts[narrow * 5:],
                                      starts[narrow * 5 + 1:])} == {interval}
        assert starts[narrow * 5] == starts[narrow * 5 - 1] + 2
        assert causes(scene, head) == [0, 0]
    assert_no_overflow(scene)


@pytest.mark.parametrize("name, share", [("wider_16_40", 1.0),
                                         ("wider_16_40_half", 0.5)])
def test_wider_echo_density(name, share):
    scene = scene_of(name, SMALL)
    pixels = [pixel for frame in frames_of(scene.epochs[0].heads[0])
              for pixel in frame]
    valid = sum(echo.valid for pixel in pixels for echo in pixel)
    assert max(len(pixel) for pixel in pixels) == 1
    assert valid == share * len(pixels)


def test_wider_frame_is_armed_before_it_starts():
    scene = scene_of("wider_16_40", SMALL)
    geometry = regs.head_address(0, regs.GEOMETRY)
    writes = [access for access in scene.epochs[0].apb
              if access.kind == "W" and access.addr == geometry]
    assert [access.data for access in writes] == [16 | 5 << 16, 40 | 5 << 16]
    second_start = frame_starts(scene.epochs[0].heads[0])[1]
    assert writes[1].cycle + 20 < second_start


# One-beat frames cut by the next
@pytest.mark.parametrize("build", [SMALL, ONE, TWO, FOUR])
def test_cut_frames_are_all_truncations(build):
    scene = scene_of("cut_frames", build)
    for head in range(build.num_heads):
        beats = scene.epochs[0].heads[head]
        starts = frame_starts(beats)
        assert len(starts) == fifo_rate.CUT_FRAMES + 1
        assert {b - a for a, b in zip(starts, starts[1:])} == \
            {fifo_rate.CUT_INTERVAL}
        for beat in beats[:fifo_rate.CUT_FRAMES]:
            assert beat.tuser == FRAME_START | PIXEL_END
        assert causes(scene, head) == [4] * fifo_rate.CUT_FRAMES + [0]
        reads = final_reads(scene, head)
        assert reads[ERR_TRUNCATED] == fifo_rate.CUT_FRAMES
        assert reads[regs.FRAME_COUNT] == fifo_rate.CUT_FRAMES + 1
    assert_no_overflow(scene)


def test_cut_frames_poll_after_the_last_beat():
    scene = scene_of("cut_frames", TWO)
    last = max(last_cycle(beats) for beats in scene.epochs[0].heads)
    assert scene.poll > last


def test_cut_frames_mix_valid_and_empty_pixels():
    scene = scene_of("cut_frames", SMALL)
    echoes_in = {line[2] for line in scene.stats[0][-1][:-1]}
    assert echoes_in == {0, 1}


# Frames cut during a flush
@pytest.mark.parametrize("cuts", fifo_rate.FLUSH_CUTS)
@pytest.mark.parametrize("build", [SMALL, TWO])
def test_flush_cuts_sit_between_two_complete_frames(cuts, build):
    scene = scene_of(f"flush_cuts_{cuts}", build)
    interval = 2 * build.num_heads
    cols = min(fifo_rate.FLUSH_COLS, build.max_cols)
    for head in range(build.num_heads):
        beats = scene.epochs[0].heads[head]
        frames = frames_of(beats)
        pixels = cols * build.min_rows
        assert [len(frame) for frame in frames] == \
            [pixels] + [1] * cuts + [pixels]
        starts = pixel_starts(beats)
        assert {b - a for a, b in zip(starts, starts[1:])} == {interval}
        assert causes(scene, head) == [0] + [4] * cuts + [0]
    assert_no_overflow(scene)


def test_flush_cuts_keep_the_engine_budget():
    for build in (SMALL, TWO):
        scene = scene_of("flush_cuts_3", build)
        interval = 2 * build.num_heads
        frame = frames_of(scene.epochs[0].heads[0])[0]
        echoes = sum(echo.valid for pixel in frame for echo in pixel)
        load = echoes / len(frame) * build.phases / interval
        # Twice over for the flushed centers, on every head
        assert 2 * build.num_heads * load <= fifo_rate.ENGINE_LIMIT


def test_too_many_cuts_are_refused():
    with pytest.raises(SceneError):
        fifo_rate.build_flush_cuts("flush_cuts_9", SMALL, 1, cuts=9)


# Bursty head beside steady heads
def engine_share(build, beats, cycles):
    echoes = sum(Echo.unpack(beat.tdata).valid for beat in beats)
    return echoes * build.phases / cycles


@pytest.mark.parametrize("name, bursty, build", [
    ("burst_starve", 0.25, TWO), ("burst_starve_equal", 0.4, TWO),
    ("burst_starve", 0.25, FOUR)])
def test_bursts_of_eight_at_the_fastest_interval(name, bursty, build):
    scene = scene_of(name, build)
    interval = 2 * build.num_heads
    beats = scene.epochs[0].heads[0]
    starts = pixel_starts(beats)
    gaps = [b - a for a, b in zip(starts, starts[1:])]
    for number, gap in enumerate(gaps):
        if number % fifo_rate.BURST_PIXELS == fifo_rate.BURST_PIXELS - 1:
            assert gap > interval
        else:
            assert gap == interval
    pixels = [pixel for frame in frames_of(beats) for pixel in frame]
    assert all(len(pixel) == build.echoes for pixel in pixels)
    assert all(echo.valid for pixel in pixels for echo in pixel)
    period = fifo_rate.BURST_PIXELS * build.echoes * build.phases / bursty
    assert engine_share(build, beats, len(pixels) / 8 * period) == \
        pytest.approx(bursty)
    assert_no_overflow(scene)


@pytest.mark.parametrize("name, build", [
    ("burst_starve", TWO), ("burst_starve_equal", TWO),
    ("burst_starve", FOUR)])
def test_steady_heads_and_total_load(name, build):
    scene = scene_of(name, build)
    interval = 2 * build.num_heads
    bursty = 0.25 if name == "burst_starve" else 0.4
    total = bursty
    for head in range(1, build.num_heads):
        beats = scene.epochs[0].heads[head]
        first = frames_of(beats)[0]
        assert all(len(pixel) == 1 for pixel in first)
        starts = pixel_starts(beats)[:len(first)]
        assert {b - a for a, b in zip(starts, starts[1:])} == {interval}
        share = engine_share(build, beats[:len(first)],
                             len(first) * interval)
        assert share == pytest.approx(min(bursty, (fifo_rate.BURST_TOTAL
                                                   - bursty)
                                          / (build.num_heads - 1)),
                                      abs=0.01)
        total += share
    assert total <= fifo_rate.ENGINE_LIMIT


@pytest.mark.parametrize("name, weights", [("burst_starve", (15, 1)),
                                           ("burst_starve_equal", (1, 1))])
def test_burst_weights(name, weights):
    scene = scene_of(name, TWO)
    written = {access.addr: access.data for access in scene.epochs[0].apb
               if access.kind == "W"}
    for head, weight in enumerate(weights):
        assert written[regs.head_address(head, regs.SCHED_WEIGHT)] == weight


# Marker of a truncation by a one-beat frame-start pixel
def ingress_at(build):
    registers = RegisterFile(build)
    registers.write(regs.head_address(0, regs.GEOMETRY), 16 | 5 << 16)
    registers.write(regs.head_address(0, regs.ARM), 1)
    registers.write(regs.head_address(0, regs.CTRL), 1)
    return HeadIngress(build, 0, registers)


def test_one_beat_truncation_shares_its_pixel_entry():
    head = ingress_at(FOUR)
    for number in range(40):
        head.beat(Echo(range=100).pack(), FRAME_START | PIXEL_END,
                  100 + 8 * number)
    assert head.fifo.high <= 1
    assert [line[1] for line in head.stats] == [TRUNCATED] * 39


def test_truncation_inside_a_pixel_takes_an_entry_of_its_own():
    echo = Echo(range=100).pack()
    shared = ingress_at(FOUR)
    shared.beat(echo, FRAME_START | PIXEL_END, 100)
    shared.beat(echo, FRAME_START | PIXEL_END, 101)
    own = ingress_at(FOUR)
    own.beat(echo, FRAME_START | PIXEL_END, 100)
    own.beat(echo, FRAME_START, 101)
    own.beat(echo, PIXEL_END, 102)
    # One cycle more of draining at one pixel per 2 x NUM_HEADS cycles
    assert own.fifo.high - shared.fifo.high == pytest.approx(1 - 1 / 8)
