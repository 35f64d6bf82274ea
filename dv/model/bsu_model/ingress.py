"""Framing of one head's beat stream into frames, errors and discards."""

from dataclasses import dataclass, field

from .fields import FRAME_START, LINE_END, PIXEL_END, Echo
from .questions import SpecQuestion
from .scoring import score_frame

EXTRA_ECHO = 1
SHORT_LINE = 2
LONG_LINE = 3
TRUNCATED = 4
LONG_FRAME = 5
OVERFLOW = 6
DISABLE = 7

# Head states
IDLE = "idle"
IN_FRAME = "in frame"
COMPLETE = "complete"
DISCARDING = "discarding"


@dataclass
class Frame:
    config: object
    pixels: list = field(default_factory=list)
    partial: list = field(default_factory=list)
    row: int = 0
    col: int = 0


class HeadIngress:
    """Ingress, classification and scoring of one head, beat by beat."""

    def __init__(self, build, head, regs, vectorized=True):
        self.build = build
        self.head = head
        self.regs = regs
        self.vectorized = vectorized
        self.state = IDLE
        self.frame = None
        self.records = []
        self.stats = []
        self.beats_since_disable = None

    # Live enable, called after the CTRL write took effect
    def enable_written(self, old, new):
        if new and not old and self.beats_since_disable == 0:
            raise SpecQuestion("ENABLE cleared and set again in a frame with "
                               "no beat in between")
        if old and not new and self.state == IN_FRAME:
            self._abort(DISABLE)
            self.beats_since_disable = 0

    # Beats
    def beat(self, tdata, tuser):
        echo = Echo.unpack(tdata)
        if self.beats_since_disable is not None:
            self.beats_since_disable += 1
        enabled = self.regs.heads[self.head].enable
        frame_start = bool(tuser & FRAME_START)

        if frame_start and enabled:
            if self.state == IN_FRAME:
                self._abort(TRUNCATED)
            self._start_frame()
            # A line end on a frame-start beat is ignored
            self._frame_beat(echo, tuser & ~LINE_END)
            return

        if self.state == IN_FRAME:
            self._frame_beat(echo, tuser)
            return

        if self.state == COMPLETE:
            if enabled:
                self.regs.count_error(self.head, LONG_FRAME)
                self._enter_discarding()
            else:
                # A disabled beat ends the long-frame check for this gap
                self.state = IDLE
        self.regs.count_discarded(self.head, echo.valid, 0)

    def _start_frame(self):
        config = self.regs.commit(self.head)
        self.frame = Frame(config)
        self.state = IN_FRAME
        regs = self.regs.heads[self.head]
        regs.in_frame = 1
        regs.discarding = 0
        self.beats_since_disable = None

    def _frame_beat(self, echo, tuser):
        frame = self.frame
        config = frame.config
        last_col = frame.col == config.cols - 1
        line_error = tuser & PIXEL_END and bool(tuser & LINE_END) != last_col
        if len(frame.partial) == self.build.echoes:
            self._abort(EXTRA_ECHO, error_beat=echo)
            return
        if not tuser & PIXEL_END:
            frame.partial.append(echo)
            return

        if line_error:
            self._abort(SHORT_LINE if tuser & LINE_END else LONG_LINE,
                        error_beat=echo)
            return

        frame.pixels.append(frame.partial + [echo])
        frame.partial = []
        if not last_col:
            frame.col += 1
            return
        frame.col = 0
        frame.row += 1
        if frame.row == config.rows:
            self._finish(cause=0)
            self.state = COMPLETE
            self.regs.heads[self.head].in_frame = 0

    # Frame ends
    def _abort(self, cause, error_beat=None):
        """Abort the frame in progress; the partial pixel is lost."""
        lost = sum(echo.valid for echo in self.frame.partial)
        if error_beat is not None:
            lost += error_beat.valid
        self.regs.count_discarded(self.head, 0, lost)
        self.regs.count_error(self.head, cause)
        self._finish(cause)
        self._enter_discarding()

    def _enter_discarding(self):
        self.state = DISCARDING
        self.frame = None
        regs = self.regs.heads[self.head]
        regs.in_frame = 0
        regs.discarding = 1

    def _finish(self, cause):
        frame = self.frame
        result = score_frame(self.build, self.head, frame.config, frame.pixels,
                             complete=cause == 0, vectorized=self.vectorized)
        self.records += result.records
        self.stats.append((int(cause != 0), cause, result.stats))
        self.regs.publish(self.head, result.stats, cause)

    def flush_unfinished(self):
        """Records a frame still in progress has sent by now, if any.

        Used when a reset cuts the traffic, where only a prefix is compared.
        """
        if self.state != IN_FRAME:
            return
        frame = self.frame
        result = score_frame(self.build, self.head, frame.config, frame.pixels,
                             complete=False, vectorized=self.vectorized)
        self.records += result.records
