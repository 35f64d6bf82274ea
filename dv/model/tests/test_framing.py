"""Framing, errors, discards and configuration commit of one head."""

import pytest

from bsu_model import regs
from bsu_model.build import Build
from bsu_model.fields import (FRAME_START, LINE_END, PIXEL_END, PLACEHOLDER,
                              Echo)
from bsu_model.ingress import (DISABLE, EXTRA_ECHO, LONG_FRAME, LONG_LINE,
                               SHORT_LINE, TRUNCATED, HeadIngress)
from bsu_model.questions import SpecQuestion
from bsu_model.regs import RegisterFile

BUILD = Build(1, 64, 2, 2)
ROWS = 5
COLS = 16
ECHO = Echo(range=300, amp=40, width=4)


class Head:
    def __init__(self, build=BUILD):
        self.regs = RegisterFile(build)
        self.regs.write(regs.head_address(0, regs.GEOMETRY),
                        COLS | ROWS << 16)
        self.regs.write(regs.head_address(0, regs.ARM), 1)
        self.regs.write(regs.head_address(0, regs.CTRL), 1)
        self.ingress = HeadIngress(build, 0, self.regs)

    def beat(self, echo=ECHO, tuser=PIXEL_END):
        self.ingress.beat(echo.pack(), tuser)

    def pixels(self, count, row_start=0, col_start=0, first=False):
        """count single-echo pixels from (row_start, col_start)."""
        index = row_start * COLS + col_start
        for number in range(count):
            col = (index + number) % COLS
            tuser = PIXEL_END | (LINE_END if col == COLS - 1 else 0)
            if first and number == 0:
                tuser |= FRAME_START
            self.beat(ECHO, tuser)

    def frame(self):
        self.pixels(ROWS * COLS, first=True)

    def enable(self, value):
        old = self.regs.heads[0].enable
        self.regs.write(regs.head_address(0, regs.CTRL), value)
        self.ingress.enable_written(old, value)

    @property
    def errors(self):
        return self.regs.heads[0].errors

    def read(self, offset):
        return self.regs.read(regs.head_address(0, offset))[0]


def test_complete_frame():
    head = Head()
    head.frame()
    assert head.ingress.stats[0][:2] == (0, 0)
    assert head.ingress.stats[0][2].echoes_in == ROWS * COLS
    assert len(head.ingress.records) == ROWS * COLS
    assert head.read(regs.FRAME_COUNT) == 1
    assert head.regs.irq_status == 1


def test_beats_before_frame_start_are_discarded():
    head = Head()
    head.beat()
    head.beat(PLACEHOLDER)
    head.frame()
    assert head.read(regs.DISCARDED) == 1
    assert head.read(regs.FRAME_COUNT) == 1


def test_frame_start_while_disabled_is_discarded():
    head = Head()
    head.enable(0)
    head.pixels(3, first=True)
    assert head.read(regs.DISCARDED) == 3
    assert head.ingress.stats == []


def test_extra_echo():
    head = Head()
    head.pixels(2 * COLS, first=True)
    head.beat(PLACEHOLDER, 0)
    head.beat(PLACEHOLDER, 0)
    head.beat(PLACEHOLDER, 0)
    aborted, cause, stats = head.ingress.stats[0]
    assert (aborted, cause) == (1, EXTRA_ECHO)
    assert head.errors[EXTRA_ECHO - 1] == 1
    assert head.regs.irq_status & 0x10
    # R = 2 and two full rows: no center has its trigger pixel.
    assert head.ingress.records == []
    assert stats.drop_abort == 2 * COLS
    head.beat()
    assert head.read(regs.DISCARDED) == 1
    assert head.read(regs.STATUS) == 2


def test_short_line():
    head = Head()
    head.pixels(COLS * 2 + 3, first=True)
    head.beat(PLACEHOLDER, PIXEL_END | LINE_END)
    aborted, cause, stats = head.ingress.stats[0]
    assert (aborted, cause) == (1, SHORT_LINE)
    # Center (0, 0) is scored through pixel (2, 2); (0, 1) would need (2, 3).
    assert len(head.ingress.records) == 1
    assert stats.echoes_in == 2 * COLS + 3
    assert stats.drop_abort == 2 * COLS + 2


def test_long_line():
    head = Head()
    head.pixels(COLS - 1, first=True)
    head.beat(PLACEHOLDER, PIXEL_END)
    assert head.ingress.stats[0][:2] == (1, LONG_LINE)
    assert head.errors[LONG_LINE - 1] == 1


def test_truncated_frame_starts_the_next():
    head = Head()
    head.pixels(3 * COLS, first=True)
    head.regs.write(regs.head_address(0, regs.MODE), 2)
    head.regs.write(regs.head_address(0, regs.ARM), 1)
    head.frame()
    assert [line[:2] for line in head.ingress.stats] == [(1, TRUNCATED),
                                                        (0, 0)]
    assert head.errors[TRUNCATED - 1] == 1
    assert head.regs.heads[0].committed.mode == 2
    assert head.read(regs.ARM) == 0
    # Row 0 of the truncated frame is scored, then the whole new frame.
    assert len(head.ingress.records) == COLS + ROWS * COLS


def test_long_frame_is_counted_only():
    head = Head()
    head.frame()
    head.beat()
    head.beat()
    assert head.errors[LONG_FRAME - 1] == 1
    assert len(head.ingress.stats) == 1
    assert head.read(regs.DISCARDED) == 2
    head.frame()
    assert len(head.ingress.stats) == 2


def test_disable_in_frame():
    head = Head()
    head.pixels(3 * COLS + 4, first=True)
    head.beat(ECHO, 0)
    head.enable(0)
    head.beat()
    head.enable(1)
    head.beat()
    head.frame()
    assert [line[:2] for line in head.ingress.stats] == [(1, DISABLE),
                                                        (0, 0)]
    assert head.errors[DISABLE - 1] == 1
    assert head.regs.irq_status & 0x10 == 0
    # Row 0 and (1, 0), (1, 1) of the aborted frame are scored.
    assert len(head.ingress.records) == COLS + 2 + ROWS * COLS
    # The partial pixel's echo and the two beats outside a frame
    assert head.read(regs.DISCARDED) == 3


def test_line_end_on_frame_start_is_ignored():
    head = Head()
    head.beat(ECHO, FRAME_START | PIXEL_END | LINE_END)
    head.pixels(ROWS * COLS - 1, col_start=1)
    assert [line[:2] for line in head.ingress.stats] == [(0, 0)]
    assert head.errors[SHORT_LINE - 1] == 0


def test_extra_echo_wins_over_a_line_error():
    head = Head()
    head.beat(ECHO, FRAME_START)
    head.beat(ECHO, 0)
    head.beat(ECHO, PIXEL_END | LINE_END)
    assert head.errors[EXTRA_ECHO - 1] == 1
    assert head.errors[SHORT_LINE - 1] == 0
    assert head.read(regs.DISCARDED) == 3


def test_frame_start_on_extra_echo_beat_truncates():
    head = Head()
    head.pixels(COLS, first=True)
    head.beat(ECHO, 0)
    head.beat(ECHO, 0)
    head.frame()
    assert [line[:2] for line in head.ingress.stats] == [(1, TRUNCATED), (0, 0)]
    assert head.errors[EXTRA_ECHO - 1] == 0


def test_disabled_beat_after_frame_ends_long_frame_check():
    head = Head()
    head.frame()
    head.enable(0)
    head.beat()
    head.enable(1)
    head.beat()
    assert head.errors[LONG_FRAME - 1] == 0
    assert head.read(regs.DISCARDED) == 2
    assert head.read(regs.STATUS) & 2 == 0


def test_enable_toggle_without_beat_is_a_question():
    head = Head()
    head.pixels(4, first=True)
    head.enable(0)
    with pytest.raises(SpecQuestion):
        head.enable(1)


def test_commit_only_when_armed():
    head = Head()
    head.frame()
    head.regs.write(regs.head_address(0, regs.MODE), 1)
    head.frame()
    assert head.regs.heads[0].committed.mode == 0
    head.regs.write(regs.head_address(0, regs.ARM), 1)
    assert head.read(regs.ARM) == 1
    head.frame()
    assert head.regs.heads[0].committed.mode == 1
    assert head.read(regs.ARM) == 0


def test_register_errors():
    registers = RegisterFile(Build(2, 128, 3, 2))
    geometry = regs.head_address(0, regs.GEOMETRY)
    assert registers.write(geometry, 15 | 8 << 16) == 1
    assert registers.write(geometry, 129 | 8 << 16) == 1
    assert registers.write(geometry, 16 | 4 << 16) == 1
    assert registers.write(geometry, 128 | 1024 << 16) == 0
    assert registers.read(geometry) == (128 | 1024 << 16, 0)
    assert registers.write(regs.head_address(0, regs.MODE), 3) == 1
    assert registers.write(regs.head_address(0, regs.W_SHIFT), 14) == 1
    assert registers.write(regs.head_address(1, regs.POOL_SHARE), 193) == 1
    assert registers.write(regs.head_address(1, regs.POOL_SHARE), 192) == 0
    assert registers.write(regs.ID, 1) == 1
    assert registers.read(regs.head_address(2, regs.CTRL)) == (0, 1)
    assert registers.read(regs.head_address(0, 0x3C)) == (0, 1)
    assert registers.read(regs.PARAMS) == (0x00800232, 0)
    assert registers.read(regs.head_address(0, regs.POOL_SHARE)) == (96, 0)
