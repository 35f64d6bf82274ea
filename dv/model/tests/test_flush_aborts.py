"""Aborts during a flush, one head back to back at the fastest rate, the
ingress event cycle, and the model's counters that follow it."""

import functools

import pytest

from bsu_model import regs
from bsu_model.build import Build
from bsu_model.fields import FRAME_START, LINE_END, PIXEL_END, PLACEHOLDER
from bsu_model.ingress import DISABLE, SHORT_LINE, TRUNCATED, HeadIngress
from bsu_model.model import beat_cycles, run_scene
from bsu_model.regs import RegisterFile
from bsu_model.scene import Access, Beat, Epoch, Scene, SceneError
from bsu_model.scenes import flush_aborts
from bsu_model.scenes.directed import true_echo

ONE = Build(1, 512, 3, 2)
TWO = Build(2, 512, 3, 2)
FOUR_ECHOES = Build(1, 512, 4, 2)
ECHO = true_echo(300, 40)

DISCARDED = regs.head_address(0, regs.DISCARDED)
ERR_EXTRA_ECHO = regs.head_address(0, regs.ERR_BASE)
ERR_SHORT_LINE = regs.head_address(0, regs.ERR_BASE + 4)
ERR_TRUNCATED = regs.head_address(0, regs.ERR_BASE + 12)
ERR_OVERFLOW = regs.head_address(0, regs.ERR_BASE + 20)
ABORT_DISABLE = regs.head_address(0, regs.ERR_BASE + 24)


# The builders by scene name, so the tests do not depend on the catalogue
BUILDERS = {
    "flush_aborts": flush_aborts.build_flush_aborts,
    "flush_aborts_narrow": functools.partial(flush_aborts.build_flush_aborts,
                                             narrow=True),
    "b2b_fastest": flush_aborts.build_b2b_fastest,
    "b2b_fastest_dense": functools.partial(flush_aborts.build_b2b_fastest,
                                           dense=True),
    "event_cycle": flush_aborts.build_event_cycle,
    "ingress_framing": flush_aborts.build_ingress_framing,
}


@functools.lru_cache(maxsize=None)
def scene_of(name, build, seed):
    return BUILDERS[name](name, build, seed)


def reads_of(scene, epoch=-1):
    return [(access.addr, access.data) for access in scene.epochs[epoch].apb
            if access.kind == "R"]


def last_read(scene, addr):
    return [data for where, data in reads_of(scene) if where == addr][-1]


# Counters at the end of the event cycle
class TimedHead:
    """One head of 5 x 16 pixels with beats at chosen cycles."""

    def __init__(self, build=ONE):
        self.regs = RegisterFile(build)
        self.regs.write(regs.head_address(0, regs.GEOMETRY), 16 | 5 << 16)
        self.regs.write(regs.head_address(0, regs.ARM), 1)
        self.regs.write(regs.head_address(0, regs.CTRL), 1)
        self.ingress = HeadIngress(build, 0, self.regs)
        self.cycle = 100

    def beat(self, echo=ECHO, tuser=PIXEL_END, gap=0):
        self.cycle += 1 + gap
        self.ingress.beat(echo.pack(), tuser, self.cycle)
        return self.cycle

    def short_line(self):
        self.beat(tuser=PIXEL_END | FRAME_START, gap=20)
        self.beat(gap=5)
        self.beat(tuser=0, gap=5)
        return self.beat(tuser=PIXEL_END | LINE_END)

    def read(self, addr):
        return self.regs.read(addr)[0]


@pytest.mark.parametrize("offset, left", [(1, 2), (2, 2), (3, 0)])
def test_discarded_clear_around_the_event_cycle(offset, left):
    head = TimedHead()
    head.short_line()
    head.beat(PLACEHOLDER, gap=40)
    head.short_line()
    for number in range(1, 4):
        if number == offset:
            head.regs.write(DISCARDED, 0)
        head.beat(PLACEHOLDER)
    assert head.read(DISCARDED) == left


@pytest.mark.parametrize("offset, left", [(1, 1), (2, 1), (3, 0)])
def test_error_clear_around_the_event_cycle(offset, left):
    head = TimedHead()
    head.short_line()
    head.short_line()
    for number in range(1, 4):
        if number == offset:
            head.regs.write(ERR_SHORT_LINE, 0)
        head.beat(PLACEHOLDER)
    assert head.read(ERR_SHORT_LINE) == left


@pytest.mark.parametrize("offset, left", [(1, 1), (2, 1), (3, 0)])
def test_w1c_around_the_event_cycle(offset, left):
    head = TimedHead()
    head.short_line()
    head.short_line()
    for number in range(1, 4):
        if number == offset:
            head.regs.write(regs.IRQ_STATUS, 1 << 4)
        head.beat(PLACEHOLDER)
    assert head.read(regs.IRQ_STATUS) >> 4 & 1 == left


def test_discards_every_cycle_count_in_their_own_cycle():
    head = TimedHead(FOUR_ECHOES)
    head.beat(tuser=PIXEL_END | FRAME_START, gap=20)
    for _ in range(4):
        head.beat(tuser=0)
    error = head.beat(tuser=0)
    while head.cycle < error + 12:
        if head.cycle == error + 6:
            head.regs.write(DISCARDED, 0)
        head.beat(tuser=0)
    # The clear acts with the beat at error + 7, so the beats from error + 5
    # to error + 12 are left
    assert head.read(DISCARDED) == 8
    assert head.read(ERR_EXTRA_ECHO) == 1


def disabled_head():
    """A frame start, then ENABLE cleared by a write placed on the next
    beat, so the disable abort counts two cycles after that beat."""
    head = TimedHead()
    head.beat(tuser=FRAME_START, gap=20)
    head.regs.write(regs.head_address(0, regs.CTRL), 0)
    head.ingress.enable_written(1, 0)
    head.beat(tuser=0)
    head.beat(PLACEHOLDER)
    return head


def test_disable_abort_counts_two_cycles_after_its_write():
    head = disabled_head()
    head.beat(PLACEHOLDER)
    head.regs.write(ABORT_DISABLE, 0)
    head.beat(PLACEHOLDER)
    assert head.read(ABORT_DISABLE) == 0
    assert head.read(DISCARDED) == 2


def test_clear_near_an_estimated_disable_is_refused():
    head = disabled_head()
    head.regs.write(ABORT_DISABLE, 0)
    with pytest.raises(SceneError):
        head.beat(PLACEHOLDER)


def test_untimed_counters_change_at_once():
    regs_file = RegisterFile(ONE)
    ingress = HeadIngress(ONE, 0, regs_file)
    ingress.beat(ECHO.pack(), PIXEL_END)
    assert regs_file.heads[0].discarded == 1


def test_scene_with_writes_on_beats_around_an_error():
    def discarded_after(anchor_offset):
        build = Build(1, 512, 3, 2)
        beats = [Beat(400, ECHO.pack(), PIXEL_END | FRAME_START),
                 Beat(4, ECHO.pack(), 0),
                 Beat(0, ECHO.pack(), PIXEL_END | LINE_END)]
        beats += [Beat(0, ECHO.pack(), PIXEL_END) for _ in range(6)]
        base = regs.head_address(0, 0)
        apb = [Access("W", 0, base + regs.GEOMETRY, 16 | 5 << 16),
               Access("W", 0, base + regs.ARM, 1),
               Access("W", 0, base + regs.CTRL, 1),
               Access("W", 0, base + regs.DISCARDED, 0,
                      anchor=(0, 2 + anchor_offset)),
               Access("R", 600, base + regs.DISCARDED)]
        scene = Scene("anchor", build, [Epoch([beats], apb)])
        run_scene(scene)
        return apb[-1].data

    # Two beats lost at the error, then one valid beat discarded per cycle
    assert [discarded_after(offset) for offset in (1, 2, 3, 4)] == \
        [2 + 6, 2 + 6, 6, 5]


# Flush aborts
@pytest.mark.parametrize("build", [ONE, TWO])
def test_flush_aborts_wide(build):
    scene = scene_of("flush_aborts", build, 101)
    stats = scene.stats[0][0]
    cuts = sum(len(run) for run in flush_aborts.WIDE_CUTS)
    assert [line[:2] for line in stats].count((1, TRUNCATED)) == cuts
    assert [line[:2] for line in stats].count((0, 0)) == \
        len(flush_aborts.WIDE_CUTS) + 1
    assert all(line[1] in (0, TRUNCATED) for line in stats)
    assert last_read(scene, ERR_TRUNCATED) == cuts
    assert last_read(scene, ERR_OVERFLOW) == 0

    beats = scene.epochs[0].heads[0]
    cycles = beat_cycles(beats)
    starts = [number for number, beat in enumerate(beats)
              if beat.tuser & FRAME_START]
    for start in starts[1:]:
        assert cycles[start] - cycles[start - 1] <= \
            flush_aborts.REFERENCE_INTERVAL
    if build.num_heads > 1:
        other = beat_cycles(scene.epochs[0].heads[1])
        assert other[-1] >= cycles[-1]
        assert all(line[:2] == (0, 0) for line in scene.stats[1][0])


@pytest.mark.parametrize("build", [ONE, TWO])
def test_flush_aborts_narrow(build):
    scene = scene_of("flush_aborts_narrow", build, 101)
    stats = scene.stats[0][0]
    causes = [line[1] for line in stats]
    assert causes.count(TRUNCATED) == \
        sum(len(run) for run in flush_aborts.NARROW_CUTS)
    assert set(causes) == {0, TRUNCATED}
    assert causes.count(0) == 2 * len(flush_aborts.NARROW_CUTS)
    # Two, three and four aborts in a row
    runs = []
    for cause in causes:
        if cause == TRUNCATED and runs and runs[-1][0] == TRUNCATED:
            runs[-1][1] += 1
        else:
            runs.append([cause, 1])
    assert {count for cause, count in runs if cause} >= {2, 3, 4}
    assert last_read(scene, ERR_OVERFLOW) == 0

    beats = scene.epochs[0].heads[0]
    cycles = beat_cycles(beats)
    gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
    assert gaps.count(2 * build.num_heads) > len(gaps) // 2


def test_flush_aborts_cut_in_row_three_scores_its_first_rows():
    scene = scene_of("flush_aborts_narrow", ONE, 101)
    stats = scene.stats[0][0]
    # The frame cut in row 3 is the last but one. Its rows 0 and 1 up to
    # column 2 are scored, the rest of its echoes are dropped.
    aborted = stats[-2]
    assert aborted[:2] == (1, TRUNCATED)
    assert aborted[2] > aborted[6] > 0


# One head back to back
@pytest.mark.parametrize("build", [Build(1, 512, 1, 2), Build(1, 512, 1, 1),
                                   ONE])
@pytest.mark.parametrize("dense", [False, True])
def test_b2b_fastest(build, dense):
    name = "b2b_fastest_dense" if dense else "b2b_fastest"
    scene = scene_of(name, build, 102)
    stats = scene.stats[0][0]
    assert len(stats) == flush_aborts.B2B_FRAMES
    assert all(line[:2] == (0, 0) for line in stats)
    assert last_read(scene, ERR_OVERFLOW) == 0

    beats = scene.epochs[0].heads[0]
    cycles = beat_cycles(beats)
    starts = [cycle for cycle, beat in zip(cycles, beats)
              if beat.tuser & FRAME_START]
    span = (starts[-1] - starts[0]) / (len(starts) - 1)
    assert span <= 80 * 2 * 1.1
    echoes = sum(line[2] for line in stats)
    pixels = 80 * flush_aborts.B2B_FRAMES
    if dense:
        assert echoes > pixels // 8
        # With the flushed centers, the engine load stays below 90 %
        assert 2 * echoes / pixels * build.phases / 2 < 0.9
    else:
        assert echoes == pixels // 8


# Event cycle
@pytest.mark.parametrize("build", [FOUR_ECHOES, TWO])
def test_event_cycle_reads(build):
    scene = scene_of("event_cycle", build, 103)
    # Epochs 0 to 2: W1C of the head-error bit before, in and after
    bits = [[data >> 4 & 1 for addr, data in reads_of(scene, epoch)
             if addr == regs.IRQ_STATUS][0] for epoch in range(3)]
    assert bits == [1, 1, 0]

    reads = reads_of(scene)
    by_case = []
    for addr, data in reads:
        if addr == DISCARDED:
            by_case.append({})
        if by_case:
            by_case[-1][addr] = data
    cases = by_case[1:]
    assert [case[DISCARDED] for case in cases[:3]] == [2, 2, 0]
    assert [case[ERR_SHORT_LINE] for case in cases[3:6]] == [1, 1, 0]
    assert [case[ERR_TRUNCATED] for case in cases[6:9]] == [1, 1, 0]
    partial = 1 if build.echoes > 1 else 0
    assert [case[DISCARDED] for case in cases[9:12]] == [partial, partial, 0]
    stream = flush_aborts.STREAM_BEATS
    lost = build.echoes + 1
    assert [case[DISCARDED] for case in cases[12:16]] == \
        [lost + stream, lost + stream, stream, stream - 4]


# Ingress framing
@pytest.mark.parametrize("build", [FOUR_ECHOES, TWO])
def test_ingress_framing(build):
    scene = scene_of("ingress_framing", build, 104)
    stats = scene.stats[0][0]
    causes = [line[1] for line in stats]
    assert causes == [0, 0, 0, 0, DISABLE, TRUNCATED, DISABLE, 0, SHORT_LINE,
                      0, TRUNCATED, 0, TRUNCATED, 0, 0]
    # The frame whose start beat saw ENABLE set by a write in its transfer
    # cycle ran in remove mode, from the armed set
    assert stats[1][5] > 0
    arms = [data for addr, data in reads_of(scene)
            if addr == regs.head_address(0, regs.ARM)]
    assert arms[:3] == [0, 1, 1]
    assert last_read(scene, ERR_TRUNCATED) == 3
    assert last_read(scene, ABORT_DISABLE) == 2
    assert last_read(scene, ERR_OVERFLOW) == 0

    # Bursts in back-to-back cycles after the aborts
    beats = scene.epochs[0].heads[0]
    cycles = beat_cycles(beats)
    runs = []
    run = 1
    for earlier, later, beat in zip(cycles, cycles[1:], beats[1:]):
        if later == earlier + 1 and beat.tuser & PIXEL_END:
            run += 1
        else:
            runs.append(run)
            run = 1
    assert max(runs) >= flush_aborts.BURST
