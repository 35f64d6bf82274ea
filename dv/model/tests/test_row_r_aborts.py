"""Frames that start right after an abort in row R: the scenes' timing,
loads and cut points, and what the model expects of them."""

import functools
from dataclasses import dataclass, field

import pytest

from bsu_model import regs
from bsu_model.build import Build
from bsu_model.fields import FRAME_START, LINE_END, PIXEL_END, Echo
from bsu_model.ingress import (DISABLE, EXTRA_ECHO, LONG_LINE, SHORT_LINE,
                               TRUNCATED)
from bsu_model.model import beat_cycles
from bsu_model.scenes import SCENES, row_r_aborts

from beat_lists import valid

R1 = Build(1, 64, 1, 1)
R2 = Build(1, 512, 3, 2)
ONE_HEAD = [R1, R2]
MULTI_HEAD = [Build(2, 64, 1, 1), Build(2, 512, 3, 2), Build(4, 512, 3, 1),
              Build(4, 512, 3, 2)]
SEED = 161

# Cause of B's abort and B's accepted pixels beyond R x COLS, per round
CUTS = {
    "row_r_truncated_0": (TRUNCATED, [0]),
    "row_r_truncated_1": (TRUNCATED, [1]),
    "row_r_truncated_2": (TRUNCATED, [2]),
    "row_r_truncated_3": (TRUNCATED, [3]),
    "row_r_short_line_1": (SHORT_LINE, [1]),
    "row_r_short_line_2": (SHORT_LINE, [2]),
    "row_r_extra_echo_1": (EXTRA_ECHO, [1]),
    "row_r_extra_echo_2": (EXTRA_ECHO, [2]),
    "row_r_long_line": (LONG_LINE, ["last of row R - 1", "last of row R"]),
    "row_r_disable_1": (DISABLE, [1]),
    "row_r_disable_2": (DISABLE, [2]),
}
HEAD_CUTS = [(TRUNCATED, 1), (TRUNCATED, 2), (SHORT_LINE, 1),
             (SHORT_LINE, 2), (EXTRA_ECHO, 1), (EXTRA_ECHO, 2)]

ERROR_COUNTERS = {EXTRA_ECHO: 0, SHORT_LINE: 1, LONG_LINE: 2, TRUNCATED: 3,
                  DISABLE: 6}
OVERFLOW_COUNTER = 5

# Valid beats that each cause discards: the error beat, and the echoes of
# the partial pixel before it for an extra echo
DISCARDS = {TRUNCATED: lambda build: 0, SHORT_LINE: lambda build: 1,
            LONG_LINE: lambda build: 1, DISABLE: lambda build: 1,
            EXTRA_ECHO: lambda build: build.echoes + 1}


@functools.lru_cache(maxsize=None)
def scene_of(name, build):
    return SCENES[name](name, build, SEED)


def cols_of(build):
    return build.max_cols


def offset_of(build, offset):
    """Accepted pixels beyond R x COLS."""
    cols = cols_of(build)
    return {"last of row R - 1": -1, "last of row R": cols - 1}.get(offset,
                                                                      offset)


# The beats as the head sent them
@dataclass
class Pixel:
    first: int
    beats: list
    cycles: list
    tuser: int

    @property
    def valid(self):
        return valid(Echo.unpack(beat.tdata) for beat in self.beats)


@dataclass
class Sent:
    start: int
    pixels: list = field(default_factory=list)
    beat_numbers: list = field(default_factory=list)
    last: int = 0


def frames_sent(scene, head):
    """A head's beats cut into frames at frame starts, and each frame's
    beats grouped into pixels at pixel ends. Beats after the last pixel
    end form one more group without pixel end."""
    beats = scene.epochs[0].heads[head]
    cycles = beat_cycles(beats)
    frames = []
    group = []
    for number, (beat, cycle) in enumerate(zip(beats, cycles)):
        if beat.tuser & FRAME_START:
            if group:
                frames[-1].pixels.append(pixel_of(group))
            group = []
            frames.append(Sent(cycle))
        frames[-1].beat_numbers.append(number)
        frames[-1].last = cycle
        group.append((number, beat, cycle))
        if beat.tuser & PIXEL_END:
            frames[-1].pixels.append(pixel_of(group))
            group = []
    if group:
        frames[-1].pixels.append(pixel_of(group))
    return frames


def pixel_of(group):
    return Pixel(group[0][0], [beat for _, beat, _ in group],
                 [cycle for _, _, cycle in group], group[-1][1].tuser)


def disabled_beats(scene, head):
    ctrl = regs.head_address(head, regs.CTRL)
    return {access.anchor[1] for access in scene.epochs[0].apb
            if access.anchor is not None and access.addr == ctrl
            and access.data == 0}


def accepted(build, frame, disabled=()):
    """Pixels accepted before the first error, framed from the beats."""
    cols = cols_of(build)
    count = 0
    for pixel in frame.pixels:
        if len(pixel.beats) > build.echoes or not pixel.tuser & PIXEL_END:
            break
        if any(pixel.first + number in disabled
               for number in range(len(pixel.beats))):
            break
        last_col = count % cols == cols - 1
        line_end = bool(pixel.tuser & LINE_END) and count > 0
        if line_end != last_col:
            break
        count += 1
    return count


def scored_echoes(build, frame, count):
    """Echoes of B's centers that an abort after count pixels scores:
    center (r, c) when pixel (r + R, min(c + R, COLS - 1)) was accepted."""
    cols = cols_of(build)
    total = 0
    for index in range(count):
        row, col = divmod(index, cols)
        needed = (row + build.radius) * cols + min(col + build.radius,
                                                   cols - 1)
        if needed < count:
            total += frame.pixels[index].valid
    return total


def reads_of(scene):
    return {access.addr: access.data for access in scene.epochs[-1].apb
            if access.kind == "R"}


def rounds_of(scene, head=0):
    frames = frames_sent(scene, head)
    assert len(frames) % 3 == 0
    return [frames[number:number + 3] for number in range(0, len(frames), 3)]


# One head
@pytest.mark.parametrize("build", ONE_HEAD, ids=str)
@pytest.mark.parametrize("name", sorted(CUTS))
def test_cut_points(name, build):
    scene = scene_of(name, build)
    cause, offsets = CUTS[name]
    rounds = rounds_of(scene)
    loads = row_r_aborts.densities(build)
    assert len(rounds) == len(offsets) * len(loads)
    disabled = disabled_beats(scene, 0)
    cols = cols_of(build)
    for number, (a, b, c) in enumerate(rounds):
        offset = offset_of(build, offsets[number % len(offsets)])
        assert accepted(build, a) == build.min_rows * cols
        assert accepted(build, b, disabled) == build.radius * cols + offset
        assert accepted(build, c) == build.min_rows * cols
        if cause == DISABLE:
            assert b.beat_numbers[-1] in disabled
        else:
            assert not disabled


@pytest.mark.parametrize("build", ONE_HEAD, ids=str)
@pytest.mark.parametrize("name", sorted(CUTS))
def test_timing(name, build):
    """Pixels at P = 2, B two cycles after A's last beat and C two cycles
    after B's, or four after a disable, where ENABLE is set again by a
    write placed on C's frame-start beat."""
    scene = scene_of(name, build)
    cause, _ = CUTS[name]
    for a, b, c in rounds_of(scene):
        assert b.start == a.last + 2
        assert c.start == b.last + (4 if cause == DISABLE else 2)
        for frame in (a, b, c):
            firsts = [pixel.cycles[0] for pixel in frame.pixels]
            assert {later - earlier for earlier, later in
                    zip(firsts, firsts[1:])} == {2}
            beats = {len(pixel.beats) for pixel in frame.pixels}
            if frame is b and cause == EXTRA_ECHO:
                assert beats == {1, build.echoes + 1}
                error = frame.pixels[-1]
                assert error.cycles == list(range(error.cycles[0],
                                                  error.cycles[0]
                                                  + build.echoes + 1))
            else:
                assert beats == {1}
    if cause == DISABLE:
        ctrl = regs.head_address(0, regs.CTRL)
        sets = [access.anchor[1] for access in scene.epochs[0].apb
                if access.anchor is not None and access.addr == ctrl
                and access.data == 1]
        starts = [c.beat_numbers[0] for _, _, c in rounds_of(scene)]
        assert sets == starts


@pytest.mark.parametrize("build", ONE_HEAD, ids=str)
@pytest.mark.parametrize("name", ["row_r_truncated_1", "row_r_long_line"])
def test_loads(name, build):
    """Every pixel one valid echo at R = 1. At R = 2 the echoes are spread
    evenly at 1/3 and 0.57 a pixel, 50 and 85 % of the engine at P = 2."""
    scene = scene_of(name, build)
    shares = []
    for a, b, c in rounds_of(scene):
        for frame in (a, c):
            valid = [pixel.valid for pixel in frame.pixels]
            if build == R1:
                assert set(valid) == {1}
            else:
                assert set(valid) <= {0, 1}
            shares.append(sum(valid) / len(valid) * build.phases / 2)
    expected = [0.5] if build == R1 else [0.5, 0.85]
    for share in shares:
        assert min(abs(share - load) for load in expected) < 0.002
    assert max(shares) <= 0.9
    assert {round(share, 2) for share in shares} == set(expected)


@pytest.mark.parametrize("build", ONE_HEAD, ids=str)
@pytest.mark.parametrize("name", sorted(CUTS))
def test_model_expects_every_c_complete(name, build):
    """A and C complete with all their echoes scored, B aborted with its
    cause and only the centers whose windows it completed scored."""
    scene = scene_of(name, build)
    cause, _ = CUTS[name]
    stats = scene.stats[0][0]
    rounds = rounds_of(scene)
    disabled = disabled_beats(scene, 0)
    assert [line[:2] for line in stats] == \
        [(0, 0), (1, cause), (0, 0)] * len(rounds)
    records = 0
    for number, (a, b, c) in enumerate(rounds):
        lines = stats[3 * number:3 * number + 3]
        for frame, line in zip((a, c), (lines[0], lines[2])):
            echoes = sum(pixel.valid for pixel in frame.pixels)
            assert line[2] == echoes
            assert line[6] == 0
        count = accepted(build, b, disabled)
        echoes = sum(pixel.valid for pixel in b.pixels[:count])
        assert lines[1][2] == echoes
        assert lines[1][6] == echoes - scored_echoes(build, b, count)
        records += sum(line[2] - line[6] - line[5] for line in lines)
    assert len(scene.records[0][0]) == records


@pytest.mark.parametrize("build", ONE_HEAD, ids=str)
@pytest.mark.parametrize("name", sorted(CUTS))
def test_counters(name, build):
    scene = scene_of(name, build)
    cause, _ = CUTS[name]
    rounds = len(rounds_of(scene))
    reads = reads_of(scene)
    errors = [reads[regs.head_address(0, offset)] for offset in regs.ERRORS]
    expected = [0] * len(regs.ERRORS)
    expected[ERROR_COUNTERS[cause]] = rounds
    assert errors == expected
    assert errors[OVERFLOW_COUNTER] == 0
    assert reads[regs.head_address(0, regs.FRAME_COUNT)] == 3 * rounds
    head_error = int(cause != DISABLE)
    assert reads[regs.IRQ_STATUS] == 1 | head_error << 4
    discarded = regs.head_address(0, regs.DISCARDED)
    if discarded in reads:
        assert reads[discarded] == rounds * DISCARDS[cause](build)
    assert reads[regs.head_address(0, regs.DROP_TOTAL)] == 0


def test_r1_b_scores_one_center_after_two_pixels_of_row_r():
    # Center (0, 0) needs pixel (1, 1), so only the later cut scores it
    for name, scored in (("row_r_truncated_1", 0), ("row_r_truncated_2", 1)):
        scene = scene_of(name, R1)
        line = scene.stats[0][0][1]
        assert line[2] - line[6] == scored


# Every head in turn
@pytest.mark.parametrize("build", MULTI_HEAD, ids=str)
def test_heads_pattern(build):
    scene = scene_of("row_r_heads", build)
    interval = 2 * build.num_heads
    cols = cols_of(build)
    cuts = {}
    for head in range(build.num_heads):
        rounds = rounds_of(scene, head)
        assert len(rounds) == len(HEAD_CUTS)
        stats = scene.stats[head][0]
        assert [line[:2] for line in stats] == \
            [line for cause, _ in HEAD_CUTS
             for line in ((0, 0), (1, cause), (0, 0))]
        for (cause, offset), (a, b, c) in zip(HEAD_CUTS, rounds):
            assert b.start == a.last + 2
            assert c.start == b.last + 2
            assert accepted(build, b) == build.radius * cols + offset
            assert accepted(build, c) == build.min_rows * cols
            for frame in (a, b, c):
                firsts = [pixel.cycles[0] for pixel in frame.pixels]
                assert {later - earlier for earlier, later in
                        zip(firsts, firsts[1:])} == {interval}
            cuts.setdefault(head, []).append(c.start)

    # The cuts of different heads lie a quarter frame or more apart, and
    # every other head streams meanwhile
    frame_time = build.min_rows * cols * interval
    every = sorted(cycle for cycles in cuts.values() for cycle in cycles)
    assert min(later - earlier for earlier, later in zip(every, every[1:])) \
        >= frame_time // 4 - interval
    for head, cycles in cuts.items():
        for other in range(build.num_heads):
            if other == head:
                continue
            others = beat_cycles(scene.epochs[0].heads[other])
            for cycle in cycles:
                assert others[0] < cycle < others[-1]
                nearest = min(abs(beat - cycle) for beat in others)
                assert nearest <= (row_r_aborts.DRAIN_PIXELS + 1) * interval


@pytest.mark.parametrize("build", MULTI_HEAD, ids=str)
def test_heads_load_and_counters(build):
    scene = scene_of("row_r_heads", build)
    interval = 2 * build.num_heads
    reads = reads_of(scene)
    load = 0.0
    for head in range(build.num_heads):
        frames = frames_sent(scene, head)
        pixels = [pixel for frame in frames for pixel in frame.pixels]
        valid = sum(pixel.valid for pixel in pixels)
        load += valid / len(pixels) * build.phases / interval
        errors = [reads[regs.head_address(head, offset)]
                  for offset in regs.ERRORS]
        assert errors == [2, 2, 0, 2, 0, 0, 0]
        assert reads[regs.head_address(head, regs.FRAME_COUNT)] == \
            3 * len(HEAD_CUTS)
        assert reads[regs.head_address(head, regs.DROP_TOTAL)] == 0
    expected = 0.5 if build.echoes == 1 else (0.5 + 0.85) / 2
    assert abs(load - expected) < 0.01
    assert load <= 0.9
    every_head = (1 << build.num_heads) - 1
    assert reads[regs.IRQ_STATUS] == every_head | every_head << 4
