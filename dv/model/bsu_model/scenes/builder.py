"""Scene builder: beat timing, register programming and final checks."""

import math
import random

from .. import regs
from ..build import KERNEL_ENTRIES, kernel_offset
from ..config import Config
from ..fields import FRAME_START, LINE_END, PIXEL_END, PLACEHOLDER
from ..model import FOREVER, GUARD_CYCLES, apb_windows, beat_cycles, run_scene
from ..scene import Access, Beat, Epoch, Label, Scene, SceneError

ENGINE_LOAD = 0.85


def pixel_interval(build, streaming):
    """Smallest pixel interval of the head timing model, in cycles."""
    load = build.echoes * build.phases * streaming / ENGINE_LOAD
    return max(2 * build.num_heads, math.ceil(load), build.echoes + 1)


class HeadStream:
    """Beat list of one head with its own clock."""

    def __init__(self):
        self.beats = []
        self.last = -1
        self.next_pixel = 0.0
        self.no_frame_start_before = 0
        self.no_beat_before = 0
        self.interval = None

    def add(self, cycle, tdata, tuser):
        if cycle <= self.last:
            raise SceneError("beats must move forward in time")
        gap = cycle if self.last < 0 else cycle - self.last - 1
        self.beats.append(Beat(gap, tdata, tuser))
        self.last = cycle


class SceneBuilder:
    """Collects one or two epochs of stimulus for a scene."""

    def __init__(self, name, build, seed, heads=(0,), interval=None):
        self.name = name
        self.build = build
        self.rng = random.Random(f"{name}:{seed}")
        self.heads = tuple(heads)
        self.interval = interval or pixel_interval(build, len(self.heads))
        self.spread = 0
        self.sink = "always"
        self.drops = False
        self.lossless_heads = ()
        self.latency = False
        self.reset = None
        self.resets = []
        self.sinks = []
        self.poll = 0
        self.extra_reads = []
        self.labels = []
        self.finished_epochs = []
        self.frame_numbers = [0] * build.num_heads
        self._new_epoch()

    def _new_epoch(self):
        self.streams = [HeadStream() for _ in range(self.build.num_heads)]
        self.apb = []

    # APB
    def apb_cycle(self):
        return self.apb[-1].cycle if self.apb else 0

    def apb_end(self):
        """Latest cycle at which everything queued so far has finished."""
        windows = apb_windows(self.apb)
        return windows[-1][1] if windows else 0

    def _cycle(self, cycle):
        return self.apb_cycle() if cycle is None else max(cycle,
                                                          self.apb_cycle())

    def write(self, addr, data, cycle=None, strobes=0xF):
        self.apb.append(Access("W", self._cycle(cycle), addr, data,
                               strobes=strobes))

    def write_on_beat(self, head, beat, addr, data):
        """Write whose access phase is the cycle in which the beat is taken.

        beat numbers the head's beats in this epoch from 0.
        """
        cycle = beat_cycles(self.streams[head].beats)[beat] - 1
        access = Access("W", cycle, addr, data, anchor=(head, beat))
        if self.apb and cycle < self.apb_cycle():
            raise SceneError("a write placed on a beat must follow the "
                             "writes before it")
        self.apb.append(access)
        apb_windows(self.apb)

    def next_beat(self, head):
        """Number of the head's next beat in this epoch."""
        return len(self.streams[head].beats)

    def read(self, addr, cycle=None, mask=0xFFFFFFFF, optional=False):
        self.apb.append(Access("R", self._cycle(cycle), addr, mask=mask,
                               optional=optional))

    def wait_irq(self, cycle=None):
        self.apb.append(Access("IRQ", self._cycle(cycle)))

    def write_config(self, head, config, cycle=None, previous=None):
        """Shadow writes for config, only words that differ from previous."""
        words = regs.config_words(config)
        old = regs.config_words(previous) if previous else {}
        for offset in regs.SHADOW:
            if old.get(offset) != words[offset]:
                self.write(regs.head_address(head, offset), words[offset],
                           cycle)
                cycle = None

    def program(self, head, config, cycle=0):
        """Register set-up of a head before its first frame."""
        self.write_config(head, config, cycle)
        self.write(regs.head_address(head, regs.ARM), 1)
        self.write(regs.head_address(head, regs.CTRL), 1)
        head_errors = 0
        for streaming in self.heads:
            head_errors |= 1 << (4 + streaming)
        self.write(regs.IRQ_ENABLE, head_errors)
        self.hold_frames_until_apb()

    def hold_frames_until_apb(self, heads=None):
        """Keep the heads' next frame starts clear of the queued writes."""
        self.hold_frames_until(self.apb_end() + GUARD_CYCLES + 1, heads)

    def hold_frames_until(self, cycle, heads=None):
        for head in range(self.build.num_heads) if heads is None else heads:
            stream = self.streams[head]
            stream.no_frame_start_before = max(stream.no_frame_start_before,
                                               cycle)

    def reconfigure(self, head, config, previous, arm=True):
        """Shadow writes and ARM while the head streams.

        They start right after the head's last beat, so the frame in progress
        must have started well before; the next frame start waits for them.
        """
        stream = self.streams[head]
        cycle = max(stream.last + 1, self.apb_end() + 1)
        self.write_config(head, config, cycle, previous)
        if arm:
            self.write(regs.head_address(head, regs.ARM), 1, cycle)
        self.hold_frames_until_apb([head])

    def set_enable(self, head, value):
        """CTRL write in a gap of the head's stream, which it opens."""
        stream = self.streams[head]
        cycle = max(stream.last + GUARD_CYCLES + 1, self.apb_end() + 1)
        self.write(regs.head_address(head, regs.CTRL), int(value), cycle)
        clear = self.apb_end() + GUARD_CYCLES + 1
        stream.no_beat_before = max(stream.no_beat_before, clear)
        stream.next_pixel = max(stream.next_pixel, clear)

    # Beats
    def set_interval(self, head, interval):
        """Pixel interval of one head, where heads run at different rates."""
        self.streams[head].interval = interval

    def delay_start(self, head, cycles):
        """Move the head's first frame start this far past the set-up."""
        stream = self.streams[head]
        stream.next_pixel = max(stream.next_pixel,
                                stream.no_frame_start_before) + cycles

    def idle(self, head, cycles):
        stream = self.streams[head]
        stream.next_pixel = max(stream.next_pixel, stream.last + 1) + cycles

    def pixel(self, head, echoes, tuser=PIXEL_END, frame_start=False):
        """One pixel's beats; tuser goes on the last beat."""
        stream = self.streams[head]
        echoes = list(echoes) or [PLACEHOLDER]
        start = max(math.ceil(stream.next_pixel), stream.last + 1,
                    stream.no_beat_before)
        if frame_start:
            start = max(start, stream.no_frame_start_before)
        interval = stream.interval or self.interval
        cycle = start
        for number, echo in enumerate(echoes):
            flags = tuser if number == len(echoes) - 1 else 0
            if number == 0 and frame_start:
                flags |= FRAME_START
            stream.add(cycle, echo.pack(), flags)
            slack = start + interval - cycle - (len(echoes) - number)
            if self.spread and slack > 0:
                cycle += 1 + self.rng.randint(0, min(self.spread,
                                                     math.floor(slack)))
            else:
                cycle += 1
        # Keep the fraction of a non-integer interval unless we were held.
        on_time = start <= math.ceil(stream.next_pixel)
        stream.next_pixel = (stream.next_pixel if on_time else start) + interval

    def frame(self, head, grid, line_blank=0, frame_blank=0, labels=None,
              after_row=None, rows=None, tight=False, on_start=None):
        """A frame from grid[row][col], a list of Echo per pixel.

        after_row is called with each finished row number, and rows can
        stop the frame early (the rest is left to the caller). A tight frame
        starts in the cycle after the previous beat. on_start is called with
        the number of the frame-start beat once pixel (0, 0) is placed.
        """
        cols = len(grid[0])
        if tight:
            stream = self.streams[head]
            stream.next_pixel = stream.last + 1
        rows = len(grid) if rows is None else rows
        first_beat = self.next_beat(head)
        for row in range(rows):
            for col in range(cols):
                tuser = PIXEL_END | (LINE_END if col == cols - 1 else 0)
                self.pixel(head, grid[row][col], tuser,
                           frame_start=row == 0 and col == 0)
                if row == 0 and col == 0 and on_start is not None:
                    on_start(first_beat)
            blank = line_blank() if callable(line_blank) else line_blank
            self.idle(head, blank)
            if after_row is not None:
                after_row(row)
        if labels is not None:
            number = self.frame_numbers[head]
            for row, col, echo_index, label in labels:
                if row < rows:
                    self.labels.append(Label(number, head, row, col,
                                             echo_index, label))
        self.frame_numbers[head] += 1
        if rows == len(grid):
            self.idle(head, frame_blank)

    def beats(self, head, items):
        """Raw beats as (echo, tuser), one per pixel slot."""
        for echo, tuser in items:
            stream = self.streams[head]
            start = max(math.ceil(stream.next_pixel), stream.last + 1,
                        stream.no_beat_before)
            if tuser & FRAME_START:
                start = max(start, stream.no_frame_start_before)
            stream.add(start, echo.pack(), tuser)
            stream.next_pixel = start + 1

    # Epochs and finishing
    def reset_at(self, cycle, length=4):
        """Reset at a fixed cycle; stimulus past it is dropped by drivers.

        The ready pattern in force until then belongs to the epoch that ends.
        """
        self.resets.append((cycle, length))
        self.reset = self.resets[0] if len(self.resets) == 1 else \
            list(self.resets)
        self.sinks.append(self.sink)
        self.finished_epochs.append(
            Epoch([stream.beats for stream in self.streams], self.apb))
        self._new_epoch()

    def final_reads(self):
        """Counter and status reads once the last frame has published."""
        irq_mask = 0
        for head in self.heads:
            irq_mask |= 1 << head | 1 << (4 + head)
            if not self.drops or head in self.lossless_heads:
                irq_mask |= 1 << (8 + head)
        self.read(regs.IRQ_STATUS, mask=irq_mask)
        for head in self.heads:
            self.read(regs.head_address(head, regs.FRAME_COUNT),
                      mask=0x000FFFFF)
            self.read(regs.head_address(head, regs.ARM))
            self.read(regs.head_address(head, regs.DISCARDED), optional=True)
            for offset in regs.ERRORS:
                self.read(regs.head_address(head, offset), mask=0xFFFF)
            if not self.drops or head in self.lossless_heads:
                self.read(regs.head_address(head, regs.DROP_TOTAL))
        for addr, mask in self.extra_reads:
            self.read(addr, mask=mask)

    def finish(self):
        """Run the model, place the final reads and return the Scene."""
        epochs = list(self.finished_epochs)
        epochs.append(Epoch([stream.beats for stream in self.streams],
                            self.apb))
        sinks = self.sinks + [self.sink]
        sink = self.sink if len(set(sinks)) == 1 else sinks
        scene = Scene(self.name, self.build, epochs, sink=sink,
                      drops=self.drops, latency=self.latency,
                      lossless_heads=self.lossless_heads,
                      reset=self.reset, labels=self.labels, poll=self.poll)
        # The final reads need the settle cycle, which needs a model run.
        settle = run_scene(scene)
        self.apb = scene.epochs[-1].apb
        first = len(self.apb)
        self.final_reads()
        for access in self.apb[first:]:
            access.cycle = max(access.cycle, settle)
        settle = run_scene(scene)

        ends = [end for _, end in apb_windows(self.apb) if end < FOREVER]
        total = max(ends + [settle]) + 10 * len(self.apb)
        for cycle, length in self.resets:
            total += cycle + length + 2
        scene.watchdog = 2 * total + 20000
        return scene


def scene_config(rows, cols, **changes):
    """Physically sensible configuration used by most scenes."""
    kernel = []
    for entry in range(KERNEL_ENTRIES):
        dy, dx = kernel_offset(entry)
        kernel.append(round(28 / (1 + dy * dy + dx * dx)))
    wtable = [round(255 / (1 + j * j)) for j in range(16)]
    itable = [round(4095 * (width / 31) ** 1.5) for width in range(32)]
    config = Config(rows=rows, cols=cols, mode=1, amp_sat=1000, width_sat=20,
                    t_min=0x000400, margin=0x18, range_gate=48, w_shift=2,
                    kernel=tuple(kernel), wtable=tuple(wtable),
                    itable=tuple(itable))
    return config.with_(**changes) if changes else config
