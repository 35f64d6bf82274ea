"""Random traffic on every head at once, with errors, commits and enables."""

import math

from .. import regs
from ..config import MODE_FLAG, MODE_OFF, MODE_REMOVE
from ..fields import LINE_END, PIXEL_END, PLACEHOLDER
from ..model import GUARD_CYCLES
from ..scene import SceneError
from .builder import SceneBuilder, scene_config
from .physical import physical_frame
from .randomized import (random_config, random_echo, random_grid,
                         random_pixel)

# Share of the engine that full pixels of all heads may take together
ENGINE_SHARE = 0.8

# Share of the sink's accepted records that full pixels of all heads may
# take together in a scene without drops
SINK_SHARE = 0.5

# Sink of the scene with drops, in percent of cycles
DROP_SINK = (3, 6)

# Events that every scene holds at least once, dealt over the heads. The
# wide variant adds a frame as wide as the build allows.
EVENTS = ("extra_echo", "short_line", "long_line", "truncated", "long_frame",
          "overflow", "disable_mid", "disable_between", "unarmed")

# Events whose frame ends in an abort
ABORTS = ("extra_echo", "short_line", "long_line", "truncated", "overflow",
          "disable_mid")

# Largest row count, and column counts of ordinary frames and of frames with
# an overflow, whose fast row must be long enough for the overflow to be
# certain at two heads
ROWS = 10
COLS = (16, 40)
OVERFLOW_COLS = (40, 56)

# Idle time after an overflow, so the next frame start finds room
OVERFLOW_RECOVERY = 1200

# Blanking before a frame that aborts, so it publishes in another statistics
# poll than the frame before it
PUBLISH_GAP = 700

# Pixels into a frame before its commit writes may start, and cycles from
# the frame start
ARM_PIXELS = 4
ARM_CYCLES = 40


def deal_events(rng, heads, extra_frames, wide=False):
    """Event list of every head; the rest of its frames are plain.

    A single head has the line store to itself, so the model cannot be sure
    that a fast row overflows, and that head gets no overflow.
    """
    events = [event for event in EVENTS
              if len(heads) > 1 or event != "overflow"]
    events += ["wide"] if wide else []
    rng.shuffle(events)
    plans = [[] for _ in heads]
    for number, event in enumerate(events):
        plans[number % len(heads)].append(event)
    for plan in plans:
        plan += ["clean"] * extra_frames
        rng.shuffle(plan)
        # A frame of its own geometry needs an armed commit before it.
        while "unarmed" in plan[:-1] and plan[plan.index("unarmed") + 1] in (
                "overflow", "wide"):
            index = plan.index("unarmed")
            plan[index], plan[index + 1] = plan[index + 1], plan[index]
        if plan[-1] == "truncated":
            plan.append("clean")
    return plans


def head_intervals(rng, build, sink_percent):
    """Pixel interval of every head, from random shares of the load."""
    shares = [rng.choice([1, 1, 2, 3]) for _ in range(build.num_heads)]
    total = sum(shares)
    engine = build.echoes * build.phases / ENGINE_SHARE
    egress = build.echoes / (SINK_SHARE * sink_percent / 100)
    intervals = []
    for share in shares:
        interval = max(engine, egress) * total / share
        interval = max(interval, 2 * build.num_heads, build.echoes + 1)
        intervals.append(round(interval * rng.uniform(1.0, 1.4), 2))
    return intervals


class HeadTraffic:
    """One head's frames and events, sent a pixel at a time."""

    def __init__(self, scene, head, plan, modes):
        self.scene = scene
        self.build = scene.build
        self.head = head
        self.rng = scene.rng
        self.plan = plan
        self.modes = modes
        self.committed = None
        self.shadow = None
        self.armed = False
        # Settings that physical frames can be drawn for
        self.physical = set()

    @property
    def stream(self):
        return self.scene.streams[self.head]

    def time(self):
        stream = self.stream
        return max(math.ceil(stream.next_pixel), stream.last + 1,
                   stream.no_beat_before)

    # Configuration
    def shape(self, event):
        build, rng = self.build, self.rng
        if event == "wide":
            return build.min_rows, build.max_cols
        if event == "overflow":
            rows = rng.randint(build.min_rows, ROWS)
            return rows, min(build.max_cols, rng.randint(*OVERFLOW_COLS))
        return (rng.randint(build.min_rows, ROWS),
                min(build.max_cols, rng.randint(*COLS)))

    def new_config(self, event):
        rows, cols = self.shape(event)
        mode = self.modes.pop(0) if self.modes else self.rng.choice(
            [MODE_OFF, MODE_FLAG, MODE_REMOVE])
        if self.rng.random() < 0.5:
            return random_config(self.rng, self.build, rows, cols).with_(
                mode=mode)
        config = scene_config(rows, cols, mode=mode,
                              amp_sat=self.rng.randint(950, 1010),
                              width_sat=self.rng.randint(16, 24),
                              margin=self.rng.choice([0x10, 0x18, 0x20]))
        self.physical.add(config)
        return config

    def set_up(self, first_event):
        self.shadow = self.new_config(first_event)
        self.scene.program(self.head, self.shadow)
        self.armed = True

    def begin(self):
        """Commit at the frame start; returns the frame's settings."""
        if self.armed:
            self.committed = self.shadow
            self.armed = False
        return self.committed

    def reconfigure(self, following, arm):
        self.scene.reconfigure(self.head, following, self.shadow, arm=arm)
        self.shadow = following
        self.armed = self.armed or arm

    def grid(self, config, sparse=False):
        rng = self.rng
        if sparse:
            clusters = [rng.randint(0, 9000) for _ in range(3)]
            return [[random_pixel(rng, self.build, config, clusters)
                     if rng.random() < 0.1 else []
                     for _ in range(config.cols)]
                    for _ in range(config.rows)]
        if config in self.physical:
            return physical_frame(rng, self.build, config)[0]
        return random_grid(rng, self.build, config)

    # Beats
    def stray(self, count, frame_start=False):
        """Pixels outside a frame, the first one a frame start if asked."""
        clusters = [self.rng.randint(0, 9000)]
        for number in range(count):
            echoes = [random_echo(self.rng, self.committed, clusters)
                      for _ in range(self.rng.randint(1, self.build.echoes))]
            self.scene.pixel(self.head, echoes,
                             frame_start=frame_start and number == 0)
            yield

    def send(self, grid, stop, following, arm, line_blank):
        """Pixels of the frame up to index stop, with a commit on the way."""
        rows, cols = len(grid), len(grid[0])
        interval = self.stream.interval
        arm_at = max(ARM_PIXELS, math.ceil(ARM_CYCLES / interval))
        arm_at = min(arm_at + self.rng.randint(0, cols), stop - 1)
        if following is not None and arm_at < ARM_PIXELS:
            raise SceneError("frame too short for its commit writes")
        for index in range(stop):
            row, col = divmod(index, cols)
            tuser = PIXEL_END | (LINE_END if col == cols - 1 else 0)
            self.scene.pixel(self.head, grid[row][col], tuser,
                             frame_start=index == 0)
            if col == cols - 1 and row < rows - 1:
                self.scene.idle(self.head, line_blank())
            if index == arm_at and following is not None:
                self.reconfigure(following, arm)
            yield

    def counters(self):
        """Read the head's counters in a gap of its stream, clear a few."""
        scene, stream = self.scene, self.stream
        cycle = max(stream.last + GUARD_CYCLES + 1, scene.apb_end() + 1)
        offsets = regs.ERRORS + [regs.DISCARDED, regs.STATUS]
        for offset in offsets:
            scene.read(regs.head_address(self.head, offset), cycle)
            cycle = None
        for offset in self.rng.sample(offsets[:-1], 3):
            scene.write(regs.head_address(self.head, offset),
                        self.rng.getrandbits(32))
        clear = scene.apb_end() + GUARD_CYCLES + 1
        stream.no_beat_before = max(stream.no_beat_before, clear)
        stream.next_pixel = max(stream.next_pixel, clear)

    def run(self):
        build, rng, scene, head = self.build, self.rng, self.scene, self.head
        plan = self.plan
        for number, event in enumerate(plan):
            config = self.begin()
            after = plan[number + 1] if number + 1 < len(plan) else None
            following = None
            arm = True
            if after is not None and (after in ("overflow", "wide")
                                      or event == "wide"
                                      or rng.random() < 0.7):
                following = self.new_config(after)
            if event == "unarmed":
                following = self.new_config("clean")
                arm = False
            total = config.rows * config.cols
            cols = config.cols

            def line_blank():
                return rng.choice([0, 0, 2, 9, 40])

            interval = frame_interval = self.stream.interval
            if event == "wide":
                # Mostly empty pixels, so the head may run faster.
                grid = self.grid(config, sparse=True)
                frame_interval = 2 * max(2 * build.num_heads,
                                         build.echoes + 1)
                self.stream.interval = frame_interval
            else:
                grid = self.grid(config)

            if event == "overflow":
                # Row k - R and the fast row k carry no echo, so it does not
                # matter which pixel of row k finds the FIFO full.
                burst = rng.randint(build.radius, config.rows - 1)
                grid[burst - build.radius] = [[] for _ in range(cols)]
                yield from self.send(grid, burst * cols, following, arm,
                                     line_blank)
                scene.beats(head, [(PLACEHOLDER, PIXEL_END | (
                    LINE_END if col == cols - 1 else 0))
                    for col in range(cols)])
                yield
                scene.idle(head, rng.randint(20, 200))
                yield from self.stray(rng.randint(0, 2))
                scene.idle(head, OVERFLOW_RECOVERY)
                continue

            if event in ("clean", "unarmed", "wide", "long_frame",
                         "disable_between"):
                yield from self.send(grid, total, following, arm, line_blank)
                self.stream.interval = interval
            else:
                first = max(ARM_PIXELS + 2, math.ceil(
                    (ARM_CYCLES + GUARD_CYCLES) / self.stream.interval))
                stop = rng.randint(min(first, total - 2), total - 2)
                if event == "long_line":
                    stop = (stop // cols) * cols + cols - 1
                elif event == "short_line" and stop % cols == cols - 1:
                    stop -= 1
                yield from self.send(grid, stop, following, arm, line_blank)
                row, col = divmod(stop, cols)
                echoes = grid[row][col] or [PLACEHOLDER]
                if event == "extra_echo":
                    extra = [random_echo(rng, config, [rng.randint(0, 9000)])
                             for _ in range(build.echoes + 1)]
                    scene.beats(head, [(echo, 0) for echo in extra])
                elif event == "short_line":
                    scene.pixel(head, echoes, PIXEL_END | LINE_END)
                elif event == "long_line":
                    scene.pixel(head, echoes, PIXEL_END)
                elif event == "disable_mid":
                    partial = rng.randint(0, build.echoes - 1)
                    if partial:
                        scene.beats(head, [(random_echo(
                            rng, config, [1000]), 0)] * partial)
                    scene.set_enable(head, False)
                    self.counters()
                    yield from self.stray(rng.randint(1, 3),
                                          frame_start=rng.random() < 0.5)
                    scene.set_enable(head, True)
                yield
                if event != "truncated" and event != "disable_mid":
                    yield from self.stray(rng.randint(0, 3))

            if event == "long_frame":
                scene.idle(head, rng.randint(0, 30))
                yield from self.stray(rng.randint(1, 4))
            elif event == "disable_between":
                scene.set_enable(head, False)
                self.counters()
                yield from self.stray(rng.randint(0, 2))
                scene.set_enable(head, True)
                yield from self.stray(rng.randint(0, 1))

            if event != "truncated":
                blank = rng.choice([0, 0, 30, 300])
                if after in ABORTS:
                    blank += build.radius * cols * frame_interval
                    blank += PUBLISH_GAP
                scene.idle(head, blank)


def build_random_multihead(name, build, seed, drops=False, wide=False):
    """Every head streams at its own rate and phase, with random events.

    The events (every framing error, overflow, enable toggles, armed and
    unarmed commits) are dealt over the heads, and the heads' pixels go out
    in time order. Without drops the load stays under half of what the sink
    takes, so every record is checked in order. The wide variant adds a
    frame of MAX_COLS columns on one head, followed by a narrower one.
    """
    heads = tuple(range(build.num_heads))
    scene = SceneBuilder(name, build, seed, heads=heads)
    rng = scene.rng
    scene.spread = rng.choice([0, 1, 2])
    if drops:
        sink_percent = rng.randint(*DROP_SINK)
        scene.drops = True
    else:
        sink_percent = rng.choice([100, rng.randint(60, 95)])
    if sink_percent < 100:
        scene.sink = f"random {sink_percent} {rng.randint(1, 1000)}"

    plans = deal_events(rng, heads, 2 if build.num_heads < 4 else 1, wide)
    intervals = head_intervals(rng, build,
                               100 if drops else sink_percent)
    modes = [MODE_OFF, MODE_FLAG, MODE_REMOVE]
    traffic = []
    for head in heads:
        start = rng.randrange(3)
        traffic.append(HeadTraffic(scene, head, plans[head],
                                   modes[start:] + modes[:start]))
        scene.write(regs.head_address(head, regs.SCHED_WEIGHT),
                    rng.randint(1, 15))
        scene.write(regs.head_address(head, regs.EGRESS_WEIGHT),
                    rng.randint(1, 15))
        if drops:
            scene.write(regs.head_address(head, regs.POOL_SHARE),
                        rng.randint(0, build.pool_pages))
        traffic[head].set_up(plans[head][0])
    for head in heads:
        scene.set_interval(head, intervals[head])
        scene.delay_start(head, rng.randint(0, 3000))

    # Heads go forward a pixel at a time, the one furthest behind first, so
    # register writes stay in time order.
    running = {head: traffic[head].run() for head in heads}
    steps = 0
    while running:
        head = min(running, key=lambda h: (traffic[h].time(), h))
        try:
            next(running[head])
        except StopIteration:
            del running[head]
        steps += 1
        if steps % 2000 == 0:
            other = rng.choice(heads)
            offset = rng.choice([regs.SCHED_WEIGHT, regs.EGRESS_WEIGHT])
            scene.write(regs.head_address(other, offset), rng.randint(1, 15))
    scene = scene.finish()
    if any(access.err for epoch in scene.epochs for access in epoch.apb):
        raise SceneError("a register access of the scene was refused")
    return scene


def build_flush_narrow(name, build, seed):
    """A frame of MAX_COLS columns, then at once a frame of 16 columns.

    The second frame's row R waits for both flush sweeps of the first, which
    read MAX_COLS columns each. Head 0 runs at the rate of the timing model,
    so no pixel may be lost.
    """
    scene = SceneBuilder(name, build, seed)
    rng = scene.rng
    head = 0
    wide = scene_config(build.min_rows, build.max_cols)
    narrow = scene_config(8, 16)
    scene.program(head, wide)
    clusters = [rng.randint(0, 9000) for _ in range(3)]
    grid = [[random_pixel(rng, build, wide, clusters)
             if rng.random() < 0.1 else [] for _ in range(wide.cols)]
            for _ in range(wide.rows)]

    def arm(row):
        if row == 1:
            scene.reconfigure(head, narrow, wide)

    scene.frame(head, grid, after_row=arm, frame_blank=20)
    scene.frame(head, physical_frame(rng, build, narrow)[0])
    return scene.finish()
