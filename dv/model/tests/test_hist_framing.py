"""Framing, hit judgement and every error cause of the histogram model."""

import pytest

from bsu_hist_model.build import Build
from bsu_hist_model.config import Config
from bsu_hist_model.fifo import FifoBounds, Sink
from bsu_hist_model.ingress import (COMPLETE, DISCARDING, FRAME_START,
                                    GROUP_END, IN_FRAME, LINE_END, SHOT_END,
                                    HeadIngress)
from bsu_hist_model.output import head_output
from bsu_hist_model.regs import (DISABLE, LONG_FRAME, LONG_LINE, OVERFLOW,
                                 SHORT_LINE, SHOTS, STATUS, TRUNCATED,
                                 RegisterFile, head_address)
from bsu_hist_model.scene import SceneError
from bsu_hist_model.scenes.builder import hit_word

BUILD = Build(1, 16, 512, 3, 512)
GROUP_DONE = SHOT_END | GROUP_END


class EarliestPops(FifoBounds):
    """Fill as it is when every entry leaves as early as it can.

    The model itself only decides room where all timings agree. This fixes
    the fill so that the decisions taken on it can be checked one by one.
    """

    def room(self, cycle, descriptor, config, extra=0, group_end=False):
        _, hits, _, descriptors = self._fill(cycle)
        return hits + extra <= 62 and (not descriptor
                                       or descriptors + extra <= 2)


class Head:
    """One head fed beat by beat, far enough apart that room is certain."""

    def __init__(self, groups=2, rows=2, spacing=700, earliest=False,
                 **changes):
        self.regs = RegisterFile(BUILD)
        self.regs.heads[0].enable = 1
        self.regs.heads[0].arm = 1
        self.regs.heads[0].shadow = Config.reset(BUILD).with_(
            cols=groups * BUILD.group, rows=rows, **changes).words()
        self.ingress = HeadIngress(BUILD, 0, self.regs, Sink())
        if earliest:
            self.ingress.fifo = EarliestPops(BUILD, Sink())
        self.cycle = 0
        self.spacing = spacing

    def beat(self, tdata, tuser, gap=None):
        self.cycle += self.spacing if gap is None else gap
        self.ingress.beat(tdata, tuser, self.cycle)

    def frame(self, groups=2, rows=2):
        for row in range(rows):
            for number in range(groups):
                first = (row, number) == (0, 0)
                if first:
                    self.beat(hit_word(0, 10), FRAME_START | SHOT_END)
                line = LINE_END if number == groups - 1 else 0
                self.beat(hit_word(1, 20), GROUP_DONE | line)

    def settle(self):
        self.regs.settle()
        return self.regs.heads[0]

    @property
    def groups(self):
        return self.ingress.groups

    def status(self):
        return self.regs.read(head_address(0, STATUS))[0]


def test_complete_frame():
    head = Head()
    head.frame()
    regs = head.settle()
    assert head.ingress.state == COMPLETE
    assert [g.discard for g in head.groups] == [False] * 4
    assert [g.frame_end for g in head.groups] == [False] * 3 + [True]
    assert head.groups[0].frame_start and head.groups[0].shots == 2
    assert head.groups[1].line_end and head.groups[1].col_base == 16
    assert regs.errors == [0] * 7 and head.status() == 0
    beats, lines = head_output(BUILD, head.groups)
    assert len(beats) == 4 * BUILD.group
    assert lines == [(0, 0, 5, 0, 0, 0, 4, 64, 0, 0, 0)]


def test_frame_start_ignores_group_and_line_end():
    head = Head(groups=1, rows=1)
    head.beat(hit_word(0, 10), FRAME_START | GROUP_DONE | LINE_END)
    assert head.ingress.state == IN_FRAME and not head.groups
    head.beat(hit_word(1, 10), GROUP_DONE | LINE_END)
    assert head.ingress.state == COMPLETE
    assert head.groups[0].shots == 2


def cause_of(head):
    return head.groups[-1].cause if head.groups[-1].discard else None


def test_short_line_in_the_frame_start_group():
    head = Head()
    head.beat(hit_word(0, 10), FRAME_START | SHOT_END)
    head.beat(hit_word(1, 20), GROUP_DONE | LINE_END)
    regs = head.settle()
    assert cause_of(head) == SHORT_LINE
    assert head.groups[-1].stats == (1, 0, 0, 0)
    assert regs.errors[SHORT_LINE - 1] == 1
    assert head.status() == 0x12
    assert head.regs.irq_status == 0x10


def test_long_line():
    head = Head()
    head.beat(hit_word(0, 10), FRAME_START | SHOT_END)
    head.beat(hit_word(1, 20), GROUP_DONE)
    head.beat(hit_word(2, 20), GROUP_DONE)
    head.settle()
    assert cause_of(head) == LONG_LINE
    assert [g.discard for g in head.groups] == [False, True]
    beats, lines = head_output(BUILD, head.groups)
    assert len(beats) == BUILD.group
    assert lines == [(1, LONG_LINE, 2, 0, 0, 0, 1, 16, 0, 0, 0)]


def test_truncation_begins_the_new_frame():
    head = Head()
    head.beat(hit_word(0, 10), FRAME_START | SHOT_END)
    head.beat(hit_word(0, 11), FRAME_START)
    regs = head.settle()
    assert cause_of(head) == TRUNCATED
    assert head.ingress.state == IN_FRAME
    assert regs.errors[TRUNCATED - 1] == 1
    # The new frame's first hit is judged in the new frame
    assert head.ingress.frame.hits == 1
    assert head.status() == 0x31


def test_long_frame_is_counted_only():
    head = Head(groups=1, rows=1)
    head.frame(groups=1, rows=1)
    head.beat(hit_word(0, 10), SHOT_END)
    head.beat(hit_word(0, 10), FRAME_START | SHOT_END)
    regs = head.settle()
    assert regs.errors[LONG_FRAME - 1] == 1
    assert not any(g.discard for g in head.groups)
    assert head.ingress.state == IN_FRAME


def test_stray_beat_while_disabled_ends_the_long_frame_check():
    head = Head(groups=1, rows=1)
    head.frame(groups=1, rows=1)
    head.regs.heads[0].enable = 0
    head.beat(hit_word(0, 10), SHOT_END)
    head.regs.heads[0].enable = 1
    head.beat(hit_word(0, 10), SHOT_END)
    regs = head.settle()
    assert regs.errors == [0] * 7


def test_too_many_shots_on_a_shot_end():
    head = Head()
    head.beat(hit_word(0, 10), FRAME_START | SHOT_END)
    for _ in range(254):
        head.beat(0, SHOT_END, gap=1)
    head.beat(hit_word(3, 10), 0, gap=1)
    head.beat(hit_word(4, 10), SHOT_END, gap=1)
    regs = head.settle()
    assert cause_of(head) == SHOTS
    # The hit of shot 256's first beat counts, the error beat's does not
    assert head.groups[-1].stats == (2, 0, 0, 0)
    assert regs.errors[SHOTS - 1] == 1


def test_too_many_shots_wins_over_a_line_error():
    head = Head()
    head.beat(0, FRAME_START | SHOT_END)
    for _ in range(254):
        head.beat(0, SHOT_END, gap=1)
    head.beat(0, GROUP_DONE | LINE_END, gap=1)
    regs = head.settle()
    assert cause_of(head) == SHOTS and regs.errors[SHORT_LINE - 1] == 0


def test_disable_aborts_without_interrupt():
    head = Head()
    head.beat(hit_word(0, 10), FRAME_START | SHOT_END)
    head.beat(hit_word(1, 20), GROUP_DONE)
    head.regs.heads[0].enable = 0
    head.ingress.disabled(head.cycle + 5)
    regs = head.settle()
    assert cause_of(head) == DISABLE
    assert regs.errors[DISABLE - 1] == 1
    assert head.regs.irq_status == 0
    assert head.ingress.state == DISCARDING


def test_overflow_of_the_descriptor_fifo():
    head = Head(groups=1, rows=8, earliest=True)
    head.beat(0, FRAME_START | SHOT_END)
    for _ in range(6):
        head.beat(0, GROUP_DONE | LINE_END, gap=20)
    regs = head.settle()
    assert cause_of(head) == OVERFLOW
    assert regs.errors[OVERFLOW - 1] == 1
    assert sum(not g.discard for g in head.groups) == 5


def test_refused_frame_start_begins_no_frame():
    head = Head(groups=1, rows=8, earliest=True)
    head.beat(0, FRAME_START | SHOT_END)
    for _ in range(6):
        head.beat(0, GROUP_DONE | LINE_END, gap=20)
    groups = len(head.groups)
    head.beat(hit_word(0, 10), FRAME_START | SHOT_END, gap=20)
    regs = head.settle()
    assert len(head.groups) == groups
    assert regs.errors[OVERFLOW - 1] == 2
    assert head.ingress.state == DISCARDING


@pytest.mark.parametrize("waiting, cause", [(1, TRUNCATED), (2, OVERFLOW)])
def test_frame_start_counts_the_abort_seal(waiting, cause):
    head = Head(groups=1, rows=8, earliest=True)
    head.beat(0, FRAME_START | SHOT_END)
    for _ in range(2 + waiting):
        head.beat(0, GROUP_DONE | LINE_END, gap=20)
    head.beat(hit_word(0, 10), FRAME_START | SHOT_END, gap=20)
    regs = head.settle()
    assert cause_of(head) == cause
    assert regs.errors[TRUNCATED - 1] == int(cause == TRUNCATED)


def test_hit_judgement_order():
    head = Head(bin_shift=1)
    beyond = 512 << 1
    head.beat(hit_word(0, beyond), FRAME_START)
    head.beat(hit_word(0, 10), 0, gap=1)
    head.beat(hit_word(16, 10), 0, gap=1)
    head.beat(hit_word(2, 10), 0, gap=1)
    head.beat(hit_word(2, 12), SHOT_END, gap=1)
    # The shot end cleared the record, so lane 0 may hit again
    head.beat(hit_word(0, 10), 0, gap=1)
    head.beat(0x80000 ^ hit_word(5, 10), GROUP_DONE, gap=1)
    frame = head.ingress.frame
    assert (frame.hits, frame.out_of_range, frame.double_hits,
            frame.bad_lanes) == (2, 1, 2, 1)
    assert head.groups[0].counts[0, 5] == 1
    assert head.groups[0].counts[2, 5] == 1


def test_uncertain_room_is_refused_without_a_reset():
    head = Head(groups=1, rows=8)
    head.beat(0, FRAME_START | SHOT_END)
    with pytest.raises(SceneError):
        for _ in range(6):
            head.beat(0, GROUP_DONE | LINE_END, gap=20)


def test_uncertain_room_follows_the_latest_overflow_before_a_reset():
    head = Head(groups=1, rows=8)
    head.ingress.cut = 10 ** 6
    head.beat(0, FRAME_START | SHOT_END)
    for _ in range(6):
        head.beat(0, GROUP_DONE | LINE_END, gap=20)
    assert head.ingress.band is not None
    assert cause_of(head) == OVERFLOW
    assert sum(not g.discard for g in head.groups) == 5
    with pytest.raises(SceneError):
        head.beat(0, FRAME_START | SHOT_END, gap=20)
