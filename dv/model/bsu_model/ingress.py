"""Framing of one head's beat stream into frames, errors and discards."""

from dataclasses import astuple, dataclass, field

from .build import PIXEL_FIFO_DEPTH
from .fields import FRAME_START, LINE_END, PIXEL_END, Echo
from .questions import SpecQuestion
from .scene import SceneError
from .scoring import score_frame

EXTRA_ECHO = 1
SHORT_LINE = 2
LONG_LINE = 3
TRUNCATED = 4
LONG_FRAME = 5
OVERFLOW = 6
DISABLE = 7

# Pixels the FIFO holds, counting the one in the classifier
FIFO_ROOM = PIXEL_FIFO_DEPTH + 1

# Pixels the former may hold beyond the FIFO. Overflow is only taken as
# certain once the lower bound of the fill passes the room by this much.
FORMER_HOLD = 6

# Head states
IDLE = "idle"
IN_FRAME = "in frame"
COMPLETE = "complete"
DISCARDING = "discarding"


class FifoFill:
    """Bounds on the fill of one head's pixel FIFO.

    The block keeps up with one pixel every 2 x NUM_HEADS cycles and absorbs
    a burst of FIFO_ROOM pixels, so below the upper bound no pixel can find
    the FIFO full. The line store serves a head once in NUM_HEADS cycles and
    every pixel needs at least one access, so the fill cannot fall faster
    than that, which gives the lower bound.
    """

    def __init__(self, build):
        self.fast = 1 / build.num_heads
        self.slow = 1 / (2 * build.num_heads)
        self.high = 0.0
        self.low = 0.0
        self.cycle = None

    def _drain(self, cycle):
        if self.cycle is not None:
            elapsed = cycle - self.cycle
            self.high = max(0.0, self.high - elapsed * self.slow)
            self.low = max(0.0, self.low - elapsed * self.fast)
        self.cycle = cycle

    def push(self, cycle):
        """Pixel in; returns (overflow possible, overflow certain)."""
        self._drain(cycle)
        self.high += 1
        self.low += 1
        return self.high > FIFO_ROOM, self.low > FIFO_ROOM + FORMER_HOLD

    def marker(self, cycle):
        """An abort marker may take an entry as well."""
        self._drain(cycle)
        self.high += 1

    def may_be_full(self, cycle):
        self._drain(cycle)
        return self.high + 1 > FIFO_ROOM

    def full(self, cycle):
        """After an overflow the former may hold pixels beyond the FIFO."""
        self._drain(cycle)
        self.high = float(FIFO_ROOM + FORMER_HOLD)
        self.low = float(FIFO_ROOM)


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
        self.admission = None
        self.fifo = FifoFill(build)
        self.cycle = None
        self.disabling = False
        # Pixel indices that may have found the FIFO full, while the overflow
        # is possible but not yet certain
        self.overflow = None

    def _uncertain(self, what):
        if self.overflow is not None:
            raise SceneError(f"head {self.head}: {what} while a pixel FIFO "
                             "overflow is possible but not certain")

    # Live enable, called after the CTRL write took effect
    def enable_written(self, old, new):
        if new and not old and self.beats_since_disable == 0:
            raise SpecQuestion("ENABLE cleared and set again in a frame with "
                               "no beat in between")
        if old and not new and self.state == IN_FRAME:
            self._uncertain("ENABLE cleared")
            self.disabling = True
            self._abort(DISABLE)
            self.disabling = False
            self.beats_since_disable = 0

    # Beats
    def beat(self, tdata, tuser, cycle=None):
        """One beat; without a cycle the pixel FIFO is not followed and
        counters change at once."""
        self.cycle = cycle
        if cycle is not None:
            self.regs.advance(cycle)
        echo = Echo.unpack(tdata)
        if self.beats_since_disable is not None:
            self.beats_since_disable += 1
        enabled = self.regs.heads[self.head].enable
        frame_start = bool(tuser & FRAME_START)

        if frame_start and enabled:
            self._uncertain("a frame start")
            if cycle is not None and self.fifo.may_be_full(cycle):
                raise SceneError(f"head {self.head}: frame start at {cycle} "
                                 "may find the pixel FIFO full")
            if self.state == IN_FRAME:
                # A one-beat frame-start pixel carries the marker in its
                # own entry
                self._abort(TRUNCATED, shared=bool(tuser & PIXEL_END))
            self._start_frame()
            # A line end on a frame-start beat is ignored
            self._frame_beat(echo, tuser & ~LINE_END)
            return

        if self.state == IN_FRAME:
            self._frame_beat(echo, tuser)
            return

        if self.state == COMPLETE:
            if enabled:
                self._count_error(LONG_FRAME)
                self._enter_discarding()
            else:
                # A disabled beat ends the long-frame check for this gap
                self.state = IDLE
        self._count_discarded(echo.valid)

    # Counter events
    def _event(self, action, *args):
        """Counts of an error or discard, at the end of its event cycle.

        That is the second cycle after the beat's transfer, or after the
        CTRL write for a disable abort.
        """
        if self.cycle is None:
            action(*args)
        elif self.disabling:
            self.regs.after_write(action, *args)
        else:
            self.regs.later(self.cycle + 2, action, *args)

    def _count_discarded(self, beats):
        if beats:
            self._event(self.regs.count_discarded, self.head, 0, beats)

    def _count_error(self, cause):
        self._event(self.regs.count_error, self.head, cause)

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
            self._uncertain("an extra echo")
            self._abort(EXTRA_ECHO, error_beat=echo)
            return
        if not tuser & PIXEL_END:
            frame.partial.append(echo)
            return

        if line_error:
            self._uncertain("a line error")
            self._abort(SHORT_LINE if tuser & LINE_END else LONG_LINE,
                        error_beat=echo)
            return

        certain = False
        if self.cycle is not None:
            possible, certain = self.fifo.push(self.cycle)
            if possible and self.overflow is None:
                self.overflow = []
            if self.overflow is not None:
                self.overflow.append(len(frame.pixels))
        frame.pixels.append(frame.partial + [echo])
        frame.partial = []
        if certain:
            self._overflow()
            return
        if not last_col:
            frame.col += 1
            return
        frame.col = 0
        frame.row += 1
        if frame.row == config.rows:
            self._uncertain("the frame's last line end")
            self._finish(cause=0)
            self.state = COMPLETE
            self.regs.heads[self.head].in_frame = 0

    # Frame ends
    def _abort(self, cause, error_beat=None, shared=False):
        """Abort the frame in progress; the partial pixel is lost."""
        lost = sum(echo.valid for echo in self.frame.partial)
        if error_beat is not None:
            lost += error_beat.valid
        self._count_discarded(lost)
        self._count_error(cause)
        self._finish(cause)
        self._enter_discarding()
        if self.cycle is not None and not shared:
            self.fifo.marker(self.cycle)

    def _overflow(self):
        """Abort at the pixel that found the FIFO full.

        That can be any pixel since the overflow became possible. The scene
        must make the outcome the same for every one of them.
        """
        frame = self.frame
        outcomes = set()
        for index in self.overflow:
            result = score_frame(self.build, self.head, frame.config,
                                 frame.pixels[:index], complete=False,
                                 vectorized=self.vectorized)
            lost = sum(echo.valid for pixel in frame.pixels[index:]
                       for echo in pixel)
            outcomes.add((tuple(result.records), astuple(result.stats), lost))
        if len(outcomes) > 1:
            raise SceneError(f"head {self.head}: the outcome of the pixel FIFO "
                             "overflow depends on the pixel that overflowed")
        lost = outcomes.pop()[2]
        frame.pixels = frame.pixels[:self.overflow[0]]
        self.overflow = None
        self._count_discarded(lost)
        self._count_error(OVERFLOW)
        self._finish(OVERFLOW)
        self._enter_discarding()
        self.fifo.full(self.cycle)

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
        if self.admission is not None:
            stats = result.stats
            stats.admitted, stats.drop_ghost, stats.drop_pixel = \
                self.admission.admit(self.head, result.records)
            self.regs.count_drops(self.head,
                                  stats.drop_ghost + stats.drop_pixel)
        self.records += result.records
        self.stats.append((int(cause != 0), cause, result.stats))
        self.regs.publish(self.head, result.stats, cause)

    def flush_unfinished(self):
        """Records a frame still in progress has sent by now, if any.

        Used when a reset cuts the traffic, where only a prefix is compared.
        """
        if self.state != IN_FRAME:
            return
        self._uncertain("a reset")
        frame = self.frame
        result = score_frame(self.build, self.head, frame.config, frame.pixels,
                             complete=False, vectorized=self.vectorized)
        self.records += result.records
