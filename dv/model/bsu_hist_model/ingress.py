"""Framing, hit judgement and errors of one head, beat by beat."""

from dataclasses import dataclass, field

import numpy as np

from .config import Config
from .fifo import NEVER, FifoBounds, Uncertain
from .regs import (DISABLE, LONG_FRAME, LONG_LINE, OVERFLOW, SHORT_LINE,
                   SHOTS, TRUNCATED)
from .scene import SceneError

SHOT_END = 1
GROUP_END = 2
LINE_END = 4
FRAME_START = 8

MAX_SHOTS = 255

IDLE = "idle"
IN_FRAME = "in frame"
COMPLETE = "complete"
DISCARDING = "discarding"


@dataclass
class Group:
    """A sealed group with its descriptor and histogram."""
    frame: int
    shots: int
    row: int
    col_base: int
    line_end: bool
    frame_start: bool
    frame_end: bool
    discard: bool
    cause: int
    config: Config
    stats: tuple
    counts: np.ndarray
    seal_cycle: int = 0
    # Cycle in which the group end was transferred
    end_cycle: int = 0


@dataclass
class FrameCounts:
    hits: int = 0
    out_of_range: int = 0
    double_hits: int = 0
    bad_lanes: int = 0

    def snapshot(self):
        return (self.hits, self.out_of_range, self.double_hits,
                self.bad_lanes)


@dataclass
class OpenGroup:
    counts: np.ndarray
    shots: int = 0
    lanes: set = field(default_factory=set)


class HeadIngress:
    def __init__(self, build, head, regs, sink, cut=None):
        self.build = build
        self.head = head
        self.regs = regs
        self.state = IDLE
        self.config = Config.reset(build)
        self.fifo = FifoBounds(build, sink)
        self.sink = sink
        # A reset ends the epoch at cut, where only a prefix is compared
        self.cut = cut
        # First cycle in which an overflow may have happened, while the
        # model follows the outcome in which it happens as late as it can
        self.band = None
        # Spans in which register changes happen at a cycle the model does
        # not know
        self.loose = []
        self.groups = []
        self.frames = 0
        self.frame = None
        self.open = None
        self.row = 0
        self.group_index = 0
        self.errors = []

    # Register changes, at the end of the cycle after the check cycle
    def _event(self, cycle, action, *args):
        self.regs.at(cycle + 1, action, self.head, *args)

    def _status(self, cycle, in_frame, discarding):
        self._event(cycle, self.regs.set_status, in_frame, discarding)

    def _error(self, cycle, cause):
        self.errors.append((cycle, cause))
        self._event(cycle, self.regs.count_error, cause)
        if self.band is not None and self.loose[-1][1] == NEVER:
            self.loose[-1][1] = cycle + 1

    def _room(self, cycle, descriptor, extra=0, frame_start=False):
        try:
            room = self.fifo.room(cycle, descriptor, self.config, extra,
                                  descriptor and not frame_start)
        except Uncertain as error:
            if self.cut is None or frame_start:
                raise SceneError(f"head {self.head}: at cycle {cycle} the "
                                 "model cannot tell whether a beat finds "
                                 f"room ({error})") from None
            # Before a reset the outputs are compared as a prefix, so we
            # follow the outcome with the most groups sealed.
            if self.band is None:
                self.band = cycle
                self.loose.append([cycle + 1, NEVER])
            return True
        if self.band is not None and frame_start:
            raise SceneError(f"head {self.head}: a frame start at cycle "
                             f"{cycle} follows an overflow that may have "
                             f"happened from cycle {self.band} on")
        return room

    # Live ENABLE, seen clear in cycle
    def disabled(self, cycle):
        if self.state == IN_FRAME:
            self._abort(cycle, DISABLE)

    def beat(self, tdata, tuser, cycle):
        """Beat checked in cycle, the cycle after its transfer."""
        enabled = self.regs.heads[self.head].enable
        if tuser & FRAME_START and enabled:
            self._frame_start(tdata, tuser, cycle)
            return
        if self.state == IN_FRAME:
            self._frame_beat(tdata, tuser, cycle)
            return
        if self.state == COMPLETE:
            if enabled:
                self._error(cycle, LONG_FRAME)
                self._status(cycle, 0, 1)
                self.state = DISCARDING
            else:
                self.state = IDLE

    def _frame_start(self, tdata, tuser, cycle):
        in_frame = self.state == IN_FRAME
        # The old frame's abort seal takes its place before the room count
        room = self._room(cycle, True, int(in_frame), frame_start=True)
        if not room:
            if in_frame:
                self._abort(cycle, OVERFLOW)
            else:
                self._error(cycle, OVERFLOW)
                self._status(cycle, 0, 1)
                self.state = DISCARDING
            return
        if in_frame:
            self._abort(cycle, TRUNCATED)

        committed = self.regs.take_commit(self.head)
        if committed is not None:
            self.config = committed
        self.frames += 1
        self.frame = FrameCounts()
        self.row = 0
        self.group_index = 0
        self.open = OpenGroup(self._empty_counts())
        self.state = IN_FRAME
        self._status(cycle, 1, 0)

        accepted = self._judge(tdata)
        if accepted is not None:
            self._take_hit(accepted, cycle, seal=False)
        if tuser & SHOT_END:
            self.open.shots += 1
            self.open.lanes.clear()

    def _frame_beat(self, tdata, tuser, cycle):
        open_group = self.open
        ends_shot = bool(tuser & (SHOT_END | GROUP_END))
        group_end = bool(tuser & GROUP_END)
        if ends_shot and open_group.shots == MAX_SHOTS:
            self._abort(cycle, SHOTS)
            return
        row_groups = self.config.cols // self.build.group
        last_in_row = self.group_index == row_groups - 1
        if group_end and tuser & LINE_END and not last_in_row:
            self._abort(cycle, SHORT_LINE)
            return
        if group_end and not tuser & LINE_END and last_in_row:
            self._abort(cycle, LONG_LINE)
            return

        verdict = self._verdict(tdata)
        accepted = verdict[0] == "accepted"
        if (accepted or group_end) and not self._room(cycle, group_end):
            self._abort(cycle, OVERFLOW)
            return
        accepted = self._judge(tdata)
        if accepted is not None or group_end:
            self._take_hit(accepted, cycle, seal=group_end)
        if ends_shot:
            open_group.shots += 1
            open_group.lanes.clear()
        if group_end:
            self._seal(cycle, last_in_row)

    # Hits
    def _verdict(self, tdata):
        if not tdata >> 19 & 1:
            return ("none",)
        lane = tdata >> 14 & 0x1F
        if lane >= self.build.group:
            return ("bad lane",)
        if lane in self.open.lanes:
            return ("double",)
        time_bin = (tdata & 0x3FFF) >> self.config.bin_shift
        if time_bin >= self.build.bins:
            return ("out of range", lane)
        return ("accepted", lane, time_bin)

    def _judge(self, tdata):
        """Count a judged hit; returns (lane, bin) when it is accepted."""
        verdict = self._verdict(tdata)
        frame = self.frame
        if verdict[0] == "bad lane":
            frame.bad_lanes += 1
        elif verdict[0] == "double":
            frame.double_hits += 1
        elif verdict[0] == "out of range":
            frame.out_of_range += 1
            self.open.lanes.add(verdict[1])
        elif verdict[0] == "accepted":
            frame.hits += 1
            self.open.lanes.add(verdict[1])
            return verdict[1], verdict[2]
        return None

    def _take_hit(self, accepted, cycle, seal):
        if accepted is not None:
            lane, time_bin = accepted
            self.open.counts[lane, time_bin] += 1
        self.fifo.add(cycle, seal, self.config)

    def _empty_counts(self):
        return np.zeros((self.build.group, self.build.bins), dtype=np.int64)

    # Groups and frames
    def _descriptor(self, cycle, frame_end, discard, cause, line_end):
        return Group(frame=self.frames, shots=self.open.shots, row=self.row,
                     col_base=self.group_index * self.build.group,
                     line_end=line_end,
                     frame_start=self.row == 0 and self.group_index == 0,
                     frame_end=frame_end, discard=discard, cause=cause,
                     config=self.config, stats=self.frame.snapshot(),
                     counts=self.open.counts, seal_cycle=cycle,
                     end_cycle=cycle - 1)

    def _seal(self, cycle, line_end):
        frame_end = line_end and self.row == self.config.rows - 1
        self.groups.append(self._descriptor(cycle, frame_end, False, 0,
                                            line_end))
        self.open = OpenGroup(self._empty_counts())
        if not line_end:
            self.group_index += 1
            return
        self.group_index = 0
        self.row += 1
        if frame_end:
            self.state = COMPLETE
            self._status(cycle, 0, 0)

    def _abort(self, cycle, cause):
        self.fifo.add(cycle, True, self.config, truncated=cause == TRUNCATED)
        self.groups.append(self._descriptor(cycle, True, True, cause, False))
        self.open = None
        self._error(cycle, cause)
        self._status(cycle, 0, 1)
        self.state = DISCARDING
