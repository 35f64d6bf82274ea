"""Aborts during a flush, one head back to back at the fastest rate, and the
ingress event cycle."""

from .. import regs
from ..config import MODE_FLAG, MODE_REMOVE
from ..fields import FRAME_START, LINE_END, PIXEL_END, PLACEHOLDER, Echo
from ..model import GUARD_CYCLES, SETTLE_CYCLES
from .builder import SceneBuilder, scene_config
from .directed import empty_grid, pileup, threshold, true_echo, trim
from .matrix import BACKGROUND_INTERVAL, stream_beside
from .physical import physical_frame

# Reference rate, 512 x 128 pixels at 25 frames per second
REFERENCE_INTERVAL = 59

WIDE_SHAPE = (5, 512)
NARROW_SHAPE = (5, 16)

# Pixels each cut frame gets before the next frame start, per flush. None
# cuts inside the first pixel, and a pair (row, col) cuts further in.
WIDE_CUTS = [[2, 2], [2, 2, 2]]
NARROW_CUTS = [[2, 2], [2, 2, 2], [1, 2, 3, 2], [None, 2, 2], [2, (3, 5)]]

# Share of pixels with echoes, and the most echoes in one, for sparse
# frames at a pixel interval of 2 x NUM_HEADS
SPARSE = (1 / 8, 1)

# Engine load of dense frames in their first R rows, where the flushed
# centers of the frame before double it
DENSE_LOAD = 0.8

B2B_FRAMES = 10

# Blanking between the runs of cut frames
DRAIN_CYCLES = 200


def spaced_frame(build, config, rng, share, most):
    """Echoes on an even share of every row's pixels.

    A pixel holds an aggressor or echoes near the row's aggressor range,
    so some are ghosts and some are not.
    """
    rows, cols = config.rows, config.cols
    grid = empty_grid(rows, cols)
    aggressor_range = rng.randint(900, 6000)
    per_row = max(1, int(share * cols))
    for row in range(rows):
        phase = rng.random()
        for number in range(per_row):
            col = int((number + phase) * cols / per_row) % cols
            count = rng.randint(1, most)
            pixel = []
            if rng.random() < 0.35:
                pixel.append(pileup(aggressor_range) if rng.random() < 0.5
                             else threshold(aggressor_range))
            while len(pixel) < count:
                if rng.random() < 0.2:
                    pixel.append(true_echo(aggressor_range + 2500
                                           + rng.randint(0, 900)))
                else:
                    pixel.append(Echo(range=aggressor_range
                                      + rng.randint(-3, 3),
                                      amp=rng.randint(1, 400),
                                      width=rng.randint(2, 12)))
            grid[row][col] = pixel
    return trim(grid, min(most, build.echoes))


def dense_share(build, interval):
    """Share of pixels with echoes, and the most echoes in one, for dense
    frames that keep the engine load at DENSE_LOAD."""
    most = build.echoes
    echoes_per_pixel = DENSE_LOAD * interval / (2 * build.phases)
    return min(1.0, echoes_per_pixel * 2 / (1 + most)), most


def line_flags(col, cols):
    return PIXEL_END | (LINE_END if col == cols - 1 else 0)


def send_start(scene, head, grid, count):
    """The first count pixels of grid from a frame start, then nothing."""
    cols = len(grid[0])
    for index in range(count):
        row, col = divmod(index, cols)
        scene.pixel(head, grid[row][col], line_flags(col, cols),
                    frame_start=index == 0)


def send_cut(scene, head, grid, cut, rng):
    """A frame that the next frame start cuts short."""
    cols = len(grid[0])
    if cut is None:
        echo = true_echo(rng.randint(300, 9000), rng.randint(10, 700))
        scene.beats(head, [(echo, FRAME_START)])
        stream = scene.streams[head]
        stream.next_pixel = stream.last + (stream.interval or scene.interval)
        return
    if isinstance(cut, tuple):
        row, col = cut
        send_start(scene, head, grid, row * cols + col)
        return
    send_start(scene, head, grid, cut)


def other_head(build, test):
    return (test + 1) % build.num_heads if build.num_heads > 1 else None


def build_flush_aborts(name, build, seed, narrow=False):
    """Frames cut short by the next frame start while the flush of the last
    complete frame runs, two or more in a row, with no blanking.

    The wide frames come at the reference rate and the narrow ones at
    2 x NUM_HEADS. The other head streams throughout.
    """
    test = 0
    other = other_head(build, test)
    heads = (test,) if other is None else (test, other)
    scene = SceneBuilder(name, build, seed, heads=heads)
    rng = scene.rng
    scene.poll = 64
    shape = NARROW_SHAPE if narrow else (WIDE_SHAPE[0],
                                         min(WIDE_SHAPE[1], build.max_cols))
    config = scene_config(*shape, mode=MODE_FLAG)
    if narrow:
        scene.set_interval(test, 2 * build.num_heads)
        share, most = SPARSE[0], min(2, build.echoes)

        def grid():
            return spaced_frame(build, config, rng, share, most)
    else:
        scene.set_interval(test, REFERENCE_INTERVAL)

        def grid():
            return physical_frame(rng, build, config)[0]

    scene.program(test, config)
    background = scene_config(10, 24)
    if other is not None:
        scene.set_interval(other, BACKGROUND_INTERVAL)
        scene.program(other, background)

    for number, cuts in enumerate(NARROW_CUTS if narrow else WIDE_CUTS):
        if number == 0 or narrow:
            scene.frame(test, grid())
        for cut in cuts:
            if cut is None and build.echoes == 1:
                cut = 1
            send_cut(scene, test, grid(), cut, rng)
        scene.frame(test, grid())
        if narrow:
            # Blank between runs. The model takes every abort marker as a
            # pixel that a head at 2 x NUM_HEADS never catches up on, and
            # refuses a frame start once the FIFO may be full.
            scene.idle(test, DRAIN_CYCLES)
    if other is not None:
        stream_beside(scene, other, scene.streams[test].last, background)
    return scene.finish()


def build_b2b_fastest(name, build, seed, dense=False):
    """Equal-width frames of one head back to back at 2 x NUM_HEADS with no
    blanking, one echo in eight pixels or as dense as the engine allows."""
    scene = SceneBuilder(name, build, seed, heads=(0,))
    rng = scene.rng
    interval = 2 * build.num_heads
    scene.set_interval(0, interval)
    share, most = dense_share(build, interval) if dense else SPARSE
    config = scene_config(*NARROW_SHAPE, mode=MODE_FLAG)
    scene.program(0, config)
    for number in range(B2B_FRAMES):
        if number == B2B_FRAMES // 2:
            # The second half in remove mode, armed while a frame streams
            following = config.with_(mode=MODE_REMOVE)

            def arm(row, following=following, previous=config):
                if row == 0:
                    scene.reconfigure(0, following, previous)

            scene.frame(0, spaced_frame(build, config, rng, share, most),
                        after_row=arm)
            config = following
            continue
        scene.frame(0, spaced_frame(build, config, rng, share, most))
    return scene.finish()


# Event cycle scenes
EVENT_SHAPE = (8, 20)
EVENT_INTERVAL = 8
QUIET = 60

# Offsets of a write's cycle from the error beat's transfer cycle: one
# before the event cycle, in it and one after
OFFSETS = (1, 2, 3)

# Cycles after an epoch's last beat, beyond the model's settle time, before
# IRQ_STATUS is read. The flush sweeps of a short line take far less.
SETTLE_MARGIN = 6000

# Valid beats sent every cycle after an extra-echo abort, and the offsets
# of the DISCARDED clears placed among them
STREAM_BEATS = 14
STREAM_OFFSETS = (1, 2, 3, 7)


class EventScene:
    """Head 0 alone, with helpers that place an error beat and beats in the
    cycles after it."""

    def __init__(self, name, build, seed):
        self.build = build
        self.scene = SceneBuilder(name, build, seed, heads=(0,))
        self.scene.poll = 64
        self.rng = self.scene.rng
        self.config = scene_config(*EVENT_SHAPE, mode=MODE_FLAG)

    @property
    def stream(self):
        return self.scene.streams[0]

    def echo(self):
        return true_echo(self.rng.randint(300, 9000),
                         self.rng.randint(10, 700))

    def grid(self):
        return spaced_frame(self.build, self.config, self.rng, 0.25,
                            min(2, self.build.echoes))

    def back_to_back(self, items):
        """Beats in the cycles right after the last one."""
        self.stream.next_pixel = self.stream.last + 1
        first = self.scene.next_beat(0)
        self.scene.beats(0, items)
        self.stream.next_pixel = self.stream.last + self.stream.interval
        return first

    def placeholders(self, count):
        return self.back_to_back([(PLACEHOLDER, PIXEL_END)] * count)

    def quiet(self):
        self.scene.idle(0, QUIET)

    def reads(self, offsets):
        """Counter reads in a gap of the stream, which the next beat keeps
        clear of."""
        scene = self.scene
        cycle = max(self.stream.last + GUARD_CYCLES + 1, scene.apb_end() + 1)
        for offset in offsets:
            scene.read(regs.head_address(0, offset), cycle=cycle)
            cycle = None
        clear = scene.apb_end() + GUARD_CYCLES + 1
        self.stream.no_beat_before = max(self.stream.no_beat_before, clear)
        self.stream.next_pixel = max(self.stream.next_pixel, clear)

    def short_line(self):
        """Frame start, a row and a half, then a two-beat pixel whose second
        beat is a short line. Returns that beat's number."""
        cols = self.config.cols
        send_start(self.scene, 0, self.grid(), cols + cols // 2)
        if self.build.echoes == 1:
            return self.back_to_back([(self.echo(), PIXEL_END | LINE_END)])
        return self.back_to_back([(self.echo(), 0),
                         (self.echo(), PIXEL_END | LINE_END)]) + 1

    def truncation(self):
        """A frame cut in row 2 by a frame start that comes one beat into a
        pixel. Returns the number of the frame-start beat, after which the
        new frame's first pixels follow in back-to-back cycles."""
        cols = self.config.cols
        send_start(self.scene, 0, self.grid(), 2 * cols + 3)
        items = [(self.echo(), 0)] if self.build.echoes > 1 else []
        items += [(self.echo(), FRAME_START | PIXEL_END)]
        items += [(self.echo(), PIXEL_END)] * 4
        beat = self.back_to_back(items) + len(items) - 5
        grid = self.grid()
        for index in range(5, self.config.rows * cols):
            row, col = divmod(index, cols)
            self.scene.pixel(0, grid[row][col], line_flags(col, cols))
        return beat

    def frame_with_pair(self):
        """A frame whose first two pixels come in back-to-back cycles.
        Returns the number of the frame-start beat."""
        cols = self.config.cols
        grid = self.grid()
        beat = self.scene.next_beat(0)
        self.scene.pixel(0, [self.echo()], PIXEL_END, frame_start=True)
        self.back_to_back([(self.echo(), PIXEL_END)])
        for index in range(2, self.config.rows * cols):
            row, col = divmod(index, cols)
            self.scene.pixel(0, grid[row][col], line_flags(col, cols))
        return beat

    def clear_on(self, beat, offset):
        self.scene.write_on_beat(0, beat, regs.head_address(0, offset), 0)

    def w1c_on(self, beat):
        self.scene.write_on_beat(0, beat, regs.IRQ_STATUS, 1 << 4)

    def settled_reset(self):
        """A read of IRQ_STATUS once the epoch has settled, then a reset."""
        scene = self.scene
        cycle = self.stream.last + SETTLE_MARGIN + SETTLE_CYCLES
        scene.read(regs.IRQ_STATUS, cycle=cycle, mask=0x11)
        scene.reset_at(scene.apb_end() + 200)

    def program(self):
        self.scene.set_interval(0, max(EVENT_INTERVAL, self.build.echoes + 1))
        self.scene.program(0, self.config)


def stray_valid_beats(event, count):
    """Valid beats outside a frame, clear of the set-up writes."""
    stream = event.stream
    stream.next_pixel = max(stream.next_pixel, stream.no_frame_start_before)
    for _ in range(count):
        event.scene.pixel(0, [event.echo()])


def build_event_cycle(name, build, seed):
    """Clears of DISCARDED and an error counter, and a W1C of the
    head-error bit, one cycle before, in and one cycle after the event
    cycle of an error beat, and a DISCARDED clear among discarded beats
    that come every cycle."""
    event = EventScene(name, build, seed)
    scene = event.scene
    # DISCARDED, ERR_SHORT_LINE, ERR_TRUNCATED
    counters = (regs.DISCARDED, regs.ERR_BASE + 4, regs.ERR_BASE + 12)

    # Epochs with a W1C of the head-error bit, after an earlier error
    # already set it
    for offset in OFFSETS:
        event.program()
        event.short_line()
        event.placeholders(2)
        event.quiet()
        beat = event.short_line()
        event.placeholders(4)
        event.w1c_on(beat + offset)
        event.quiet()
        scene.frame(0, event.grid())
        event.settled_reset()

    event.program()
    stray_valid_beats(event, 3)
    event.quiet()
    event.short_line()
    event.placeholders(2)
    event.quiet()
    event.reads(counters)

    # Short line: DISCARDED, then ERR_SHORT_LINE
    for counter in (regs.DISCARDED, regs.ERR_BASE + 4):
        for offset in OFFSETS:
            beat = event.short_line()
            event.placeholders(4)
            event.clear_on(beat + offset, counter)
            event.quiet()
            event.reads(counters)

    # Truncation by a frame start one beat into a pixel: ERR_TRUNCATED, then
    # DISCARDED for the partial pixel
    for counter in (regs.ERR_BASE + 12, regs.DISCARDED):
        for offset in OFFSETS:
            beat = event.truncation()
            event.clear_on(beat + offset, counter)
            event.quiet()
            event.reads(counters)

    # Extra echo with a valid beat in every cycle after it
    extra = regs.ERR_BASE
    for offset in STREAM_OFFSETS:
        cols = event.config.cols
        send_start(scene, 0, event.grid(), cols + 5)
        items = [(event.echo(), 0)] * (build.echoes + 1)
        items += [(event.echo(), PIXEL_END if number % 2 else 0)
                  for number in range(STREAM_BEATS)]
        beat = event.back_to_back(items) + build.echoes
        event.clear_on(beat + offset, regs.DISCARDED)
        event.quiet()
        event.reads(counters + (extra,))

    scene.frame(0, event.grid())
    return scene.finish()


# Framing statements of the ingress
BURST = 8

# DISCARDED, ERR_TRUNCATED, ERR_LONG_FRAME, ERR_OVERFLOW, ABORT_DISABLE and
# STATUS
FRAMING_COUNTERS = (regs.DISCARDED, regs.ERR_BASE + 12, regs.ERR_BASE + 16,
                    regs.ERR_BASE + 20, regs.ERR_BASE + 24, regs.STATUS)


def build_ingress_framing(name, build, seed):
    """CTRL writes in the transfer cycle of a frame-start beat and in the
    cycle after, and bursts right after an abort: seven pixels after one
    whose marker takes its own place, eight after a one-beat frame-start
    pixel whose marker shares its entry."""
    event = EventScene(name, build, seed)
    scene = event.scene
    config = event.config
    cols = config.cols
    ctrl = regs.head_address(0, regs.CTRL)
    event.program()
    scene.frame(0, event.grid())

    # Set on the frame-start beat of an armed frame, which starts it
    armed = config.with_(mode=MODE_REMOVE, margin=0x20)
    scene.reconfigure(0, armed, config)
    scene.set_enable(0, False)
    stray_valid_beats(event, 2)
    event.quiet()
    beat = scene.next_beat(0)
    scene.frame(0, event.grid())
    scene.write_on_beat(0, beat, ctrl, 1)
    event.quiet()
    event.reads((regs.ARM, regs.CTRL))

    # Set in the cycle after the frame-start beat, which is discarded with
    # its frame, so the armed set waits
    scene.reconfigure(0, config, armed)
    scene.set_enable(0, False)
    beat = event.frame_with_pair()
    scene.write_on_beat(0, beat + 1, ctrl, 1)
    event.quiet()
    event.reads((regs.ARM,) + FRAMING_COUNTERS)
    scene.frame(0, event.grid())

    # Clear on the frame-start beat after a complete frame, so it starts
    # nothing and the armed set still waits
    scene.reconfigure(0, armed, config)
    beat = scene.next_beat(0)
    send_start(scene, 0, event.grid(), cols + 4)
    scene.write_on_beat(0, beat, ctrl, 0)
    event.quiet()
    event.reads((regs.ARM,) + FRAMING_COUNTERS)
    scene.set_enable(0, True)
    scene.frame(0, event.grid())

    # Clear on a frame-start beat that would truncate the frame in
    # progress: a disable abort, no truncation, and no frame begins
    send_start(scene, 0, event.grid(), 2 * cols + 7)
    beat = scene.next_beat(0)
    send_start(scene, 0, event.grid(), 6)
    scene.write_on_beat(0, beat, ctrl, 0)
    event.quiet()
    event.reads(FRAMING_COUNTERS)
    scene.set_enable(0, True)

    # Clear in the cycle after a truncating frame start, which begins its
    # frame and is then aborted by the disable
    send_start(scene, 0, event.grid(), 3 * cols + 2)
    beat = event.frame_with_pair()
    scene.write_on_beat(0, beat + 1, ctrl, 0)
    event.quiet()
    event.reads(FRAMING_COUNTERS)
    scene.set_enable(0, True)
    scene.frame(0, event.grid())

    # Short line, then a frame start and six more pixels in back-to-back
    # cycles. The marker takes a place of its own.
    send_start(scene, 0, event.grid(), cols + 9)
    event.back_to_back([(event.echo(), PIXEL_END | LINE_END)])
    burst_frame(event, frame_start_beats=1, burst=BURST - 1)

    # Truncation by a two-beat frame-start pixel, seven pixels in all
    if build.echoes > 1:
        send_start(scene, 0, event.grid(), 2 * cols + 11)
        burst_frame(event, frame_start_beats=2, burst=BURST - 1)

    # Truncation by a one-beat frame-start pixel, eight pixels in all
    send_start(scene, 0, event.grid(), 3 * cols + 1)
    burst_frame(event, frame_start_beats=1, burst=BURST)

    # A burst of eight at a line start of a frame in progress
    grid = event.grid()
    send_start(scene, 0, grid, 2 * cols)
    row = 2
    items = [(echoes_or_placeholder(grid[row][col]), line_flags(col, cols))
             for col in range(BURST)]
    event.back_to_back(items)
    event.quiet()
    for col in range(BURST, cols):
        scene.pixel(0, grid[row][col], line_flags(col, cols))
    for row in range(3, config.rows):
        for col in range(cols):
            scene.pixel(0, grid[row][col], line_flags(col, cols))
    return scene.finish()


def echoes_or_placeholder(pixel):
    """The first echo of a pixel, so a burst pixel is one beat."""
    return pixel[0] if pixel else PLACEHOLDER


def burst_frame(event, frame_start_beats, burst):
    """A frame whose first burst pixels come in back-to-back cycles.

    The frame-start pixel has frame_start_beats beats, the others one. The
    rest of the frame follows a quiet gap at the head's interval.
    """
    scene = event.scene
    config = event.config
    cols = config.cols
    grid = event.grid()
    items = []
    for col in range(burst):
        pixel = grid[0][col]
        if col == 0:
            beats = [event.echo() for _ in range(frame_start_beats)]
            grid[0][0] = beats
            for number, echo in enumerate(beats):
                flags = FRAME_START if number == 0 else 0
                if number == len(beats) - 1:
                    flags |= PIXEL_END
                items.append((echo, flags))
            continue
        items.append((echoes_or_placeholder(pixel), PIXEL_END))
    event.back_to_back(items)
    event.quiet()
    for index in range(burst, config.rows * cols):
        row, col = divmod(index, cols)
        scene.pixel(0, grid[row][col], line_flags(col, cols))
