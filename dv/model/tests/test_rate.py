"""Scenes of frames that change width back to back under the flush rate rule."""

import math
from functools import partial

import pytest

from bsu_model import regs
from bsu_model.build import Build
from bsu_model.fields import FRAME_START, PIXEL_END
from bsu_model.model import beat_cycles
from bsu_model.scene import SceneError
from bsu_model.scenes import rate

from apb_reads import final_reads

TWO = Build(2, 512, 3, 2)
FOUR = Build(4, 512, 3, 2)
FOUR_R1 = Build(4, 512, 3, 1)
WIDE = Build(4, 1024, 4, 2)


def frames_of(beats):
    """Per frame, the cycle of every pixel's first beat and of the frame's
    last beat."""
    frames = []
    first = None
    for cycle, beat in zip(beat_cycles(beats), beats):
        if beat.tuser & FRAME_START:
            frames.append(([], None))
        if first is None:
            first = cycle
        if beat.tuser & PIXEL_END:
            if frames:
                frames[-1][0].append(first)
                frames[-1] = (frames[-1][0], cycle)
            first = None
    return frames


def rows_of(pixels, cols):
    return [pixels[start:start + cols] for start in range(0, len(pixels),
                                                          cols)]


def intervals(pixels):
    return {later - earlier for earlier, later in zip(pixels, pixels[1:])}


def assert_clean(scene):
    """No head aborts a frame or counts an error."""
    for head in range(scene.build.num_heads):
        for line in scene.stats[head][-1]:
            assert line[:2] == (0, 0)
        reads = final_reads(scene, head)
        for offset in regs.ERRORS:
            if offset in reads:
                assert reads[offset] == 0


def widths(scene, head, steps):
    frames = frames_of(scene.epochs[0].heads[head])
    assert len(frames) == len(steps)
    for (pixels, _), step in zip(frames, steps):
        assert len(pixels) == step.rows * step.cols
    return frames


@pytest.mark.parametrize("build, previous, cols, interval", [
    (TWO, 512, 200, 8), (FOUR, 512, 200, 15), (TWO, 512, 64, 18),
    (FOUR, 512, 64, 36), (TWO, 512, 16, 66), (FOUR, 512, 16, 132),
    (WIDE, 1024, 400, 15), (WIDE, 1024, 32, 132), (TWO, 200, 512, 4),
    (FOUR, 64, 64, 8)])
def test_rule_interval(build, previous, cols, interval):
    assert rate.rule_interval(build, previous, cols) == interval
    assert build.num_heads * (1 + previous / cols) <= interval
    assert (interval == 2 * build.num_heads
            or build.num_heads * (1 + previous / cols) > interval - 1)


def test_narrow_widths():
    assert rate.narrow_widths(TWO) == [200, 64, 16]
    assert rate.narrow_widths(WIDE) == [400, 128, 32]


def test_chains_outside_the_rule_are_refused():
    wide = rate.Step(512, 5, 4, 4)
    line = rate.line_time_blank(TWO, wide, TWO.radius)
    assert line == 2 * 512 * 4
    for step in (rate.Step(200, 5, 4, 4), rate.Step(200, 5, 7, 4),
                 rate.Step(200, 5, 4, 4, delay=line - 1),
                 rate.Step(200, 5, 8, 3)):
        with pytest.raises(SceneError):
            rate.check_chain(TWO, [wide, step])
    rate.check_chain(TWO, [wide, rate.Step(200, 5, 8, 4)])
    rate.check_chain(TWO, [wide, rate.Step(200, 5, 4, 4, delay=line)])


def plan_of(build, builder, seed, name=None):
    """The scene and the steps its head under test was planned with."""
    planned = {}
    original = rate.Rate.plan

    def plan(self, head, steps):
        planned[head] = steps
        original(self, head, steps)

    rate.Rate.plan = plan
    try:
        scene = builder(name or builder.__name__[6:], build, seed)
    finally:
        rate.Rate.plan = original
    return scene, planned


@pytest.mark.parametrize("build, spare", [(TWO, False), (FOUR_R1, False),
                                          (TWO, True), (WIDE, True)])
def test_narrower_frames_at_the_rule_interval(build, spare):
    scene, planned = plan_of(
        build, partial(rate.build_rate_narrower, spare=spare), 91,
        "rate_narrower_spare" if spare else "rate_narrower")
    (head, steps), = planned.items()
    fast = 2 * build.num_heads
    frames = widths(scene, head, steps)
    narrower = 0
    for number in range(1, len(steps)):
        step, previous = steps[number], steps[number - 1]
        pixels, _ = frames[number]
        assert pixels[0] == frames[number - 1][1] + 1
        rows = rows_of(pixels, step.cols)
        if step.cols < previous.cols:
            narrower += 1
            low = [cycle for row in rows[:build.radius] for cycle in row]
            assert intervals(low) == {rate.rule_interval(
                build, previous.cols, step.cols, spare)}
            assert intervals(rows[build.radius]) == {fast}
        else:
            assert intervals(pixels) == {fast}
    assert narrower == 3
    assert_clean(scene)


def test_backgrounds_stream_beside_and_change_shape():
    scene, planned = plan_of(FOUR, rate.build_rate_narrower, 92)
    (test, _), = planned.items()
    span = frames_of(scene.epochs[0].heads[test])
    begin, end = span[0][0][0], span[-1][1]
    rates = set()
    for head in range(FOUR.num_heads):
        if head == test:
            continue
        frames = frames_of(scene.epochs[0].heads[head])
        assert frames[0][0][0] < begin + 2000 and frames[-1][1] > end
        assert len({len(pixels) for pixels, _ in frames}) > 1
        rates.add(min(intervals(frames[1][0])))
    assert len(rates) == FOUR.num_heads - 1
    assert_clean(scene)


def test_blanked_frames_start_r_line_times_late():
    scene, planned = plan_of(TWO, rate.build_rate_blanked, 91)
    (head, steps), = planned.items()
    frames = widths(scene, head, steps)
    line = 512 * 4
    delays = [frames[number][0][0] - frames[number - 1][1]
              for number in range(1, len(steps))
              if steps[number].cols < steps[number - 1].cols]
    assert delays == [2 * line, 3 * line // 2] * 3
    assert_clean(scene)


def test_wider_and_equal_frames_follow_without_blanking():
    for builder, seed in ((rate.build_rate_wider, 91),
                          (rate.build_rate_equal, 92)):
        scene, planned = plan_of(TWO, builder, seed)
        (head, steps), = planned.items()
        frames = widths(scene, head, steps)
        tight = 0
        for number in range(1, len(steps)):
            if steps[number].cols >= steps[number - 1].cols:
                assert frames[number][0][0] == frames[number - 1][1] + 1
                tight += 1
        assert tight >= 5
        assert_clean(scene)


@pytest.mark.parametrize("early", [False, True])
def test_row_r_placed_around_the_last_sweep(early):
    def builder(name, build, seed):
        return rate.build_rate_row_r(name, build, seed, early=early)

    builder.__name__ = "build_rate_row_r"
    scene, planned = plan_of(TWO, builder, 91)
    (head, steps), = planned.items()
    frames = widths(scene, head, steps)
    gaps = {}
    for step, (pixels, _) in zip(steps, frames):
        if step.gap is None:
            continue
        rows = rows_of(pixels, step.cols)
        last = rows[TWO.radius - 1][-1]
        gaps.setdefault(step.cols, []).append(rows[TWO.radius][0] - last)
    for previous, cols in rate.ROW_R_WIDTHS:
        expected = rate.row_r_gaps(TWO, previous, cols, early)
        assert gaps[cols] == expected
        last_sweep = previous / cols * TWO.num_heads
        if early:
            assert max(expected) < last_sweep / 2
        else:
            assert min(expected) <= last_sweep - TWO.num_heads
            assert max(expected) >= last_sweep + TWO.num_heads
            assert expected == list(range(min(expected), max(expected) + 1))
    assert_clean(scene)


@pytest.mark.parametrize("build", [FOUR, TWO])
def test_all_heads_change_width_in_one_cycle(build):
    scene, planned = plan_of(build, rate.build_rate_all_heads, 92)
    heads = range(build.num_heads)
    frames = {head: widths(scene, head, planned[head]) for head in heads}
    assert len({frames[head][1][0][0] for head in heads}) == 1
    assert len({len(frames[head][1][0]) for head in heads}) == \
        build.num_heads
    for number in range(3, len(planned[0])):
        starts = [frames[head][number][0][0] for head in heads]
        assert starts == [starts[0] + head for head in heads]
    for head in heads:
        for number in range(4, len(planned[head])):
            assert frames[head][number][0][0] == \
                frames[head][number - 1][1] + 1
    assert_clean(scene)


def test_isolation_with_a_width_change():
    scene = rate.build_rate_isolation("rate_isolation", TWO, 91)
    assert scene.drops and scene.lossless_heads == (1,)
    assert scene.sink.startswith("random 5 ")
    for head in (0, 1):
        frames = frames_of(scene.epochs[0].heads[head])
        sizes = [len(pixels) for pixels, _ in frames]
        assert sizes == [16 * 512, 16 * 200, TWO.radius * 512]
        for number in (1, 2):
            assert frames[number][0][0] <= frames[number - 1][1] + 59
    counts = [sum(len(part) for part in scene.records[head])
              for head in (0, 1)]
    assert counts[0] > 2 * counts[1]
    assert_clean(scene)


def test_isolation_refuses_one_head():
    with pytest.raises(SceneError):
        rate.build_rate_isolation("rate_isolation", Build(1, 512, 3, 2), 1)


def test_row_r_gap_range():
    assert rate.row_r_gaps(FOUR, 160, 20) == list(range(28, 41))
    assert rate.row_r_gaps(TWO, 128, 50) == list(range(3, 11))
    assert rate.row_r_gaps(FOUR, 512, 16, early=True) == [1, 2, 4]


@pytest.mark.parametrize("build, previous, cols, interval", [
    (TWO, 512, 200, 10), (FOUR, 512, 200, 19), (TWO, 512, 64, 20),
    (FOUR, 512, 64, 40), (TWO, 512, 16, 68), (FOUR, 512, 16, 136),
    (WIDE, 1024, 400, 19), (WIDE, 1024, 32, 136), (TWO, 128, 50, 10),
    (FOUR, 160, 20, 40), (TWO, 200, 512, 4), (FOUR, 64, 64, 8),
    (FOUR_R1, 512, 511, 13)])
def test_amended_rule_interval(build, previous, cols, interval):
    assert rate.rule_interval(build, previous, cols, spare=True) == interval
    if cols < previous:
        edge = build.num_heads * (2 + previous / cols)
        assert edge <= interval < edge + 1
    else:
        assert interval == 2 * build.num_heads


def test_amended_rule_refuses_the_first_edge():
    wide = rate.Step(512, 5, 4, 4)
    line = rate.line_time_blank(TWO, wide, TWO.radius)
    first_edge = rate.Step(200, 5, 8, 4)
    rate.check_chain(TWO, [wide, first_edge])
    for step in (first_edge, rate.Step(200, 5, 9, 4),
                 rate.Step(200, 5, 9.5, 4, delay=line - 1)):
        with pytest.raises(SceneError):
            rate.check_chain(TWO, [wide, step], spare=True)
    for step in (rate.Step(200, 5, 10, 4), rate.Step(200, 5, 4, 4,
                                                     delay=line),
                 rate.Step(512, 5, 4, 4), rate.Step(600, 5, 4, 4)):
        rate.check_chain(TWO, [wide, step], spare=True)


def test_backgrounds_keep_the_amended_rule():
    scene, planned = plan_of(FOUR, partial(rate.build_rate_narrower,
                                           spare=True), 92,
                             "rate_narrower_spare")
    (test, _), = planned.items()
    narrower = 0
    for head in range(FOUR.num_heads):
        if head == test:
            continue
        frames = frames_of(scene.epochs[0].heads[head])
        cols = {rows * width: width for _, _, shapes in rate.BACKGROUND
                for rows, width in shapes}
        for (before, end), (pixels, _) in zip(frames, frames[1:]):
            previous, current = cols[len(before)], cols[len(pixels)]
            if current >= previous:
                continue
            narrower += 1
            line = before[-1] - before[-1 - previous]
            low = pixels[:FOUR.radius * current]
            assert (min(intervals(low)) >= rate.rule_interval(
                        FOUR, previous, current, spare=True)
                    or pixels[0] - end >= FOUR.radius * line)
    assert narrower > 0
    assert_clean(scene)


def test_row_r_parts_cover_every_gap():
    for build in (TWO, FOUR, FOUR_R1):
        for previous, cols in rate.ROW_R_WIDTHS:
            gaps = rate.row_r_gaps(build, previous, cols, spare=True)
            last = math.ceil((previous / cols + 3) * build.num_heads)
            assert gaps == list(range(1, last + 1))
            parts = [gaps[part::rate.ROW_R_PARTS]
                     for part in range(rate.ROW_R_PARTS)]
            assert sorted(sum(parts, [])) == gaps
            assert all(parts)
    assert rate.row_r_gaps(FOUR, 512, 16, spare=True)[-1] == 140


@pytest.mark.parametrize("build, part", [(TWO, 0), (FOUR_R1, 7)])
def test_row_r_at_the_amended_edge(build, part):
    builder = partial(rate.build_rate_row_r, spare=True, part=part,
                      parts=rate.ROW_R_PARTS)
    scene, planned = plan_of(build, builder, 91,
                             f"rate_row_r_spare_{part + 1}")
    (head, steps), = planned.items()
    frames = widths(scene, head, steps)
    fast = 2 * build.num_heads
    gaps = {}
    for number, (step, (pixels, _)) in enumerate(zip(steps, frames)):
        if step.gap is None:
            assert intervals(pixels) == {fast}
            continue
        previous = steps[number - 1]
        assert pixels[0] == frames[number - 1][1] + 1
        rows = rows_of(pixels, step.cols)
        low = [cycle for row in rows[:build.radius] for cycle in row]
        assert intervals(low) == {rate.rule_interval(
            build, previous.cols, step.cols, spare=True)}
        assert intervals(rows[build.radius]) == {fast}
        last = rows[build.radius - 1][-1]
        gaps.setdefault(step.cols, []).append(rows[build.radius][0] - last)
    for previous, cols in rate.ROW_R_WIDTHS:
        expected = rate.row_r_gaps(build, previous, cols, spare=True)
        assert gaps[cols] == expected[part::rate.ROW_R_PARTS]
    assert_clean(scene)


def test_equal_chain_at_the_amended_edge():
    scene, planned = plan_of(FOUR, partial(rate.build_rate_equal,
                                           spare=True), 92,
                             "rate_equal_spare")
    (head, steps), = planned.items()
    frames = widths(scene, head, steps)
    fast = 2 * FOUR.num_heads
    edge = [number for number in range(1, len(steps))
            if steps[number].cols < steps[number - 1].cols]
    assert [(steps[number - 1].cols, steps[number].cols)
            for number in edge] == [(512, 16)]
    for number in range(1, len(steps)):
        pixels, _ = frames[number]
        assert pixels[0] == frames[number - 1][1] + 1
        rows = rows_of(pixels, steps[number].cols)
        low = [cycle for row in rows[:FOUR.radius] for cycle in row]
        assert intervals(low) == {136 if number in edge else fast}
    assert steps[-1].cols == steps[-2].cols == 16
    assert_clean(scene)


def test_all_heads_change_width_at_the_amended_edge():
    scene, planned = plan_of(FOUR, partial(rate.build_rate_all_heads,
                                           spare=True), 92,
                             "rate_all_heads_spare")
    heads = range(FOUR.num_heads)
    frames = {head: widths(scene, head, planned[head]) for head in heads}
    assert len({frames[head][1][0][0] for head in heads}) == 1
    for head in heads:
        steps = planned[head]
        for number in range(1, len(steps)):
            if steps[number].cols >= steps[number - 1].cols:
                continue
            pixels, _ = frames[head][number]
            rows = rows_of(pixels, steps[number].cols)
            low = [cycle for row in rows[:FOUR.radius] for cycle in row]
            assert intervals(low) == {rate.rule_interval(
                FOUR, steps[number - 1].cols, steps[number].cols,
                spare=True)}
    assert_clean(scene)


def test_isolation_through_the_narrowest_frame():
    scene = rate.build_rate_isolation("rate_isolation_spare", FOUR, 92,
                                      spare=True)
    assert scene.drops and scene.lossless_heads == (1,)
    edge = rate.rule_interval(FOUR, 512, 16, spare=True)
    assert edge > rate.REFERENCE_INTERVAL
    for head in (0, 1):
        frames = frames_of(scene.epochs[0].heads[head])
        sizes = [len(pixels) for pixels, _ in frames]
        assert sizes == [16 * 512, 16 * 200, FOUR.min_rows * 512, 16 * 16,
                         FOUR.radius * 512]
        for number in range(1, len(frames)):
            assert frames[number][0][0] <= frames[number - 1][1] + edge + 1
        assert intervals(frames[3][0][:FOUR.radius * 16]) == {edge}
    counts = [sum(len(part) for part in scene.records[head])
              for head in (0, 1)]
    assert counts[0] > 2 * counts[1]
    assert_clean(scene)
