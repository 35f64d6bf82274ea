"""Directed scenes for geometry changes without blanking, errors, enable, commits and resets."""

from .. import regs
from ..build import PAGE_RECORDS, RESERVE_PAGES
from ..config import MODE_FLAG, MODE_OFF, MODE_REMOVE
from ..fields import (AMP_MAX, FRAME_START, LINE_END, PIXEL_END, PLACEHOLDER,
                      Echo)
from ..scene import SceneError
from .builder import SceneBuilder, scene_config
from .directed import (boundary_amp, empty_grid, flare_at, pileup,
                       threshold, trim, true_echo)
from .multihead import head_room
from .physical import physical_frame

# The head under test runs at the fastest sustainable pixel interval. The
# other head streams at this interval, so the engine load of both stays
# well inside the 90 % the specification allows.
BACKGROUND_INTERVAL = 24

# Valid echoes per pixel of the head under test, on average over a row
ECHO_BUDGET = 0.3

# Frame shapes (rows, columns) of the back-to-back scenes, in stream order
B2B_SHAPES = {
    "narrower": [(6, 512), (7, 200), (5, 64), (8, 17), (9, 16)],
    "wider": [(6, 16), (5, 17), (8, 64), (7, 200), (6, 512)],
    "equal": [(5, 64), (6, 64), (7, 64), (8, 64), (8, 64), (6, 512),
              (5, 512)],
    "narrower_slow": [(6, 128), (5, 32), (7, 16)],
}

# Share of a head's egress room that the slow-egress scene may fill
SLOW_ROOM_SHARE = 0.8


def heads_of(build, seed=0):
    """Head under test and the head that streams beside it, if any.

    The seed picks the head under test, so runs of one scene on several
    seeds exercise different heads.
    """
    test = seed % build.num_heads
    return test, ((test + 1) % build.num_heads if build.num_heads > 1
                  else None)


def fastest_interval(build):
    return 2 * build.num_heads


def sparse_frame(build, config, rng, budget=ECHO_BUDGET):
    """Aggressors at the frame edges with a few victims and true echoes.

    Every row keeps to the echo budget, so a head can send it at the
    fastest pixel interval without loading the engine much.
    """
    rows, cols = config.rows, config.cols
    grid = empty_grid(rows, cols)
    spots = [(0, 0), (0, cols - 1), (rows - 1, 0), (rows - 1, cols - 1),
             (rows // 2, cols // 2), (1, rng.randrange(cols)),
             (rows - 2, rng.randrange(cols))]
    ranges = []
    for number, (row, col) in enumerate(spots):
        range_bin = 1000 + 700 * number + rng.randint(0, 50)
        ranges.append(range_bin)
        grid[row][col] = [pileup(range_bin) if number % 2 else
                          threshold(range_bin)]
    allowed = [max(3, int(budget * cols)) for _ in range(rows)]
    used = [sum(len(pixel) for pixel in line) for line in grid]

    def add(row, col, echo):
        if used[row] < allowed[row] and len(grid[row][col]) < build.echoes:
            grid[row][col].append(echo)
            used[row] += 1

    for (row, col), range_bin in zip(spots, ranges):
        neighbours = [(row + dy, col + dx) for _, dy, dx in
                      build.kernel_entries]
        rng.shuffle(neighbours)
        for number, (r, c) in enumerate(neighbours[:8]):
            if not (0 <= r < rows and 0 <= c < cols) or grid[r][c]:
                continue
            victim_range = range_bin + rng.randint(-3, 3)
            edge = boundary_amp(flare_at(build, config, grid, r, c,
                                         victim_range), config)
            amp = [edge // 2, edge, edge + 1][number % 3]
            add(r, c, Echo(range=victim_range, amp=max(1, min(AMP_MAX, amp)),
                           width=4))
    for row in range(rows):
        for col in range(cols):
            if rng.random() < budget / 3:
                add(row, col, true_echo(rng.randint(200, 9000),
                                        rng.randint(20, 600)))
    return trim(grid, build.echoes)


def config_for(shape, rng, **changes):
    config = scene_config(*shape, mode=rng.choice([MODE_FLAG, MODE_REMOVE]),
                          margin=rng.choice([0x14, 0x18, 0x20]),
                          amp_sat=rng.randint(980, 1010))
    return config.with_(**changes) if changes else config


def stream_beside(scene, head, until, config=None):
    """Frames on the other head until its stream passes cycle until."""
    rng = scene.rng
    if config is None:
        config = scene_config(10, 24)
    stream = scene.streams[head]
    while stream.last < until:
        scene.frame(head, physical_frame(rng, scene.build, config)[0],
                    frame_blank=rng.randint(0, 200))
    return config


def build_b2b(name, build, seed, kind="narrower"):
    """Frames of another width follow each other without blanking.

    The head under test runs at the fastest pixel interval, so the next
    frame's rows meet the previous frame's flush sweeps. The other head
    streams meanwhile.
    """
    test, other = heads_of(build)
    heads = (test,) if other is None else (test, other)
    scene = SceneBuilder(name, build, seed, heads=heads)
    rng = scene.rng
    scene.set_interval(test, fastest_interval(build))
    shapes = [(rows, min(cols, build.max_cols))
              for rows, cols in B2B_SHAPES[kind]]
    if kind == "narrower_slow":
        scene.sink = f"random 5 {seed}"

    current = config_for(shapes[0], rng)
    scene.program(test, current)
    if other is not None:
        scene.set_interval(other, BACKGROUND_INTERVAL)
        background = scene_config(10, 24)
        scene.program(other, background)
    for number, shape in enumerate(shapes):
        grid = sparse_frame(build, current, rng)
        tight = number % 2 == 1
        if number + 1 == len(shapes):
            scene.frame(test, grid, tight=tight)
            break
        following = config_for(shapes[number + 1], rng)

        def arm(row, following=following, previous=current):
            if row == 1:
                scene.reconfigure(test, following, previous)

        scene.frame(test, grid, after_row=arm, tight=tight)
        current = following
    if other is not None:
        stream_beside(scene, other, scene.streams[test].last, background)
    finished = scene.finish()
    if kind == "narrower_slow":
        room = SLOW_ROOM_SHARE * head_room(build)
        for head in heads:
            if sum(len(part) for part in finished.records[head]) > room:
                raise SceneError(f"head {head} sends more records than the "
                                 "slow egress can hold")
    return finished


# Error matrix: the head under test runs sparse frames at this interval
TEST_INTERVAL = 8
ERROR_SHAPE = (8, 24)

# Quiet time after each case, so every frame publishes in a poll of its own
CASE_GAP = 400
POLL = 64

# One-beat pixels in a row, far faster than the line store drains them,
# and the quiet time after them before the next frame start
BURST_PIXELS = 48
BURST_QUIET = 1200

MID = "mid-frame"
FLUSH = "during a flush"
START = "after a frame start"

OVERFLOW_CAUSE = "overflow"
ERROR_CAUSES = ["extra echo", "short line", "long line", "truncated",
                OVERFLOW_CAUSE]


class Matrix:
    """Scene builder with a head under test and, where there is one, a
    second head that streams beside it for the whole scene."""

    def __init__(self, name, build, seed, interval=TEST_INTERVAL):
        self.test, self.other = heads_of(build, seed)
        heads = (self.test,) if self.other is None else (self.test,
                                                         self.other)
        self.scene = SceneBuilder(name, build, seed, heads=heads)
        # Tight frame starts and abort markers come on top of the pixels,
        # so the head keeps a little below the fastest rate
        self.interval = max(interval, 3 * build.num_heads, build.echoes + 1)
        self.scene.set_interval(self.test, self.interval)
        self.build = build
        self.rng = self.scene.rng
        self.background = scene_config(10, 24)

    def program(self, config, cycle=0):
        self.scene.program(self.test, config, cycle)
        if self.other is not None:
            self.scene.set_interval(self.other, BACKGROUND_INTERVAL)
            self.scene.program(self.other, self.background)

    def grid(self, config):
        return sparse_frame(self.build, config, self.rng)

    def gap(self, cycles=CASE_GAP):
        self.scene.idle(self.test, cycles)

    def send(self, grid, row, col, tight=False, on_start=None):
        """Pixels of grid before (row, col), from a frame start."""
        scene = self.scene
        scene.frame(self.test, grid, rows=row, tight=tight,
                    on_start=on_start)
        if row == 0 and tight:
            stream = scene.streams[self.test]
            stream.next_pixel = stream.last + 1
        cols = len(grid[0])
        for col_number in range(col):
            tuser = PIXEL_END | (LINE_END if col_number == cols - 1 else 0)
            scene.pixel(self.test, grid[row][col_number], tuser,
                        frame_start=row == 0 and col_number == 0)

    def finish(self):
        if self.other is not None:
            stream_beside(self.scene, self.other,
                          self.scene.streams[self.test].last,
                          self.background)
        return self.scene.finish()


def echoes_of(rng, count):
    return [true_echo(rng.randint(300, 9000), rng.randint(10, 700))
            for _ in range(count)]


def place_burst(scene, head, cols, first_col, count, frame_start=False):
    """One-beat placeholder pixels in back-to-back cycles, lines closed."""
    col = first_col
    for number in range(count):
        tuser = PIXEL_END | (LINE_END if col == cols - 1 else 0)
        if number == 0 and frame_start:
            tuser |= FRAME_START
        scene.beats(head, [(PLACEHOLDER, tuser)])
        col = (col + 1) % cols


def burst_grid(grid, build, first_row):
    """Rows from first_row - R on hold no echo, so whichever pixel of the
    burst overflows, the frame gives the same records and counts."""
    for row in range(max(0, first_row - build.radius), len(grid)):
        grid[row] = [[] for _ in grid[row]]
    return grid


def inject(matrix, cause, config, grid, row, col, tight=False):
    """Sends grid up to (row, col) and breaks the frame there."""
    scene, head, build = matrix.scene, matrix.test, matrix.build
    rng = matrix.rng
    cols = config.cols
    if cause == OVERFLOW_CAUSE:
        grid = burst_grid(grid, build, row)
        matrix.send(grid, row, 0, tight=tight)
        place_burst(scene, head, cols, 0, BURST_PIXELS,
                    frame_start=row == 0)
        scene.idle(head, BURST_QUIET)
        return
    if cause == "truncated":
        matrix.send(grid, row, col, tight=tight)
        return
    matrix.send(grid, row, col, tight=tight)
    first = row == 0 and col == 0
    if cause == "extra echo":
        beats = [(echo, 0) for echo in echoes_of(rng, build.echoes + 1)]
        if first:
            beats[0] = (beats[0][0], FRAME_START)
        scene.beats(head, beats)
    elif cause == "short line":
        scene.pixel(head, echoes_of(rng, 1), PIXEL_END | LINE_END,
                    frame_start=first)
    elif cause == "long line":
        if col != cols - 1:
            raise SceneError("a long line breaks at the last column")
        scene.pixel(head, echoes_of(rng, 2), PIXEL_END)
    # A few stray pixels that the head discards
    for _ in range(3):
        scene.pixel(head, echoes_of(rng, 1))


def error_position(cause, situation, config):
    """Row and column of the error beat of each case."""
    last = config.cols - 1
    if cause == "long line":
        return (3, last) if situation == MID else (0, last)
    if situation == MID:
        return {OVERFLOW_CAUSE: (4, 0)}.get(cause, (3, 7))
    if situation == FLUSH:
        return {OVERFLOW_CAUSE: (0, 0)}.get(cause, (0, 3))
    return {"short line": (0, 1), "truncated": (0, 1),
            OVERFLOW_CAUSE: (0, 0)}.get(cause, (0, 0))


def apb_error_responses(scene, head):
    """Writes without all strobes change nothing and answer pslverr."""
    base = regs.head_address(head, 0)
    for offset, data, strobes in ((regs.GEOMETRY, 16 | 8 << 16, 0x7),
                                  (regs.CTRL, 1, 0xE),
                                  (regs.MODE, 2, 0x0),
                                  (regs.ARM, 1, 0x1)):
        scene.write(base + offset, data, strobes=strobes)
        scene.read(base + offset)
    scene.write(regs.IRQ_ENABLE, 0x111, strobes=0x3)
    scene.read(regs.IRQ_ENABLE)


# Width of the flushed frame before a long line, as a multiple of the error
# shape's width, and the pixel interval that keeps the rate rule behind it
WIDE_FLUSH = 2


def narrowing_interval(matrix):
    return max(matrix.interval, matrix.build.num_heads * (2 + WIDE_FLUSH))


def flush_before(matrix, config, wide=False):
    """A complete frame whose flush runs as the next one starts.

    A long line shows only at the end of row 0, so for it the frame is
    wider than the next one and its flush lasts longer than that row.
    """
    scene, head = matrix.scene, matrix.test
    if not wide:
        scene.frame(head, matrix.grid(config))
        return config
    wider = config.with_(cols=min(WIDE_FLUSH * config.cols,
                                  matrix.build.max_cols))
    scene.reconfigure(head, wider, config)

    def back(row):
        if row == 1:
            scene.reconfigure(head, config, wider)

    scene.frame(head, matrix.grid(wider), after_row=back)
    return wider


def flush_time(matrix, config):
    """Upper bound on the flush of a frame that no next frame paces."""
    return matrix.build.radius * config.cols * matrix.interval


def build_error_matrix(name, build, seed):
    """Every error cause in mid-frame, during a flush and right after a frame
    start, while the other head streams untouched."""
    matrix = Matrix(name, build, seed)
    scene = matrix.scene
    scene.poll = POLL
    config = scene_config(*ERROR_SHAPE, mode=MODE_FLAG)
    apb_error_responses(scene, matrix.test)
    matrix.program(config)

    # A single head's line store drains a pixel per cycle at best, so an
    # overflow can be certain only with two heads or more
    causes = [cause for cause in ERROR_CAUSES
              if build.num_heads > 1 or cause != OVERFLOW_CAUSE]
    for cause in causes:
        for situation in (MID, FLUSH, START):
            row, col = error_position(cause, situation, config)
            flushed = None
            if situation == FLUSH:
                flushed = flush_before(matrix, config,
                                       wide=cause == "long line")
            if flushed is not None and flushed.cols > config.cols:
                scene.set_interval(matrix.test, narrowing_interval(matrix))
            inject(matrix, cause, config, matrix.grid(config), row, col,
                   tight=situation == FLUSH)
            scene.set_interval(matrix.test, matrix.interval)
            if cause == "truncated":
                scene.frame(matrix.test, matrix.grid(config), tight=True)
            # The aborted frame publishes behind the flush, so the next case
            # waits for it to have a statistics poll of its own
            if flushed is not None and cause != "truncated":
                matrix.gap(CASE_GAP + flush_time(matrix, flushed))
            else:
                matrix.gap()

    # Long frame: a stray line right after the last line end, one while the
    # flush runs, and one long after it
    for delay in (0, 60, 1500):
        scene.frame(matrix.test, matrix.grid(config))
        scene.idle(matrix.test, delay)
        for number in range(config.cols):
            tuser = PIXEL_END | (LINE_END if number == config.cols - 1
                                 else 0)
            scene.pixel(matrix.test, [pileup(2000 + number)], tuser)
        matrix.gap()

    # A frame-start beat with line end set starts a line, not a short one
    grid = matrix.grid(config)
    grid[0][0] = [Echo(range=500, amp=50, width=3)]
    for row in range(config.rows):
        for col_number in range(config.cols):
            tuser = PIXEL_END | (LINE_END if col_number == config.cols - 1
                                 else 0)
            if row == 0 and col_number == 0:
                tuser |= LINE_END
            scene.pixel(matrix.test, grid[row][col_number], tuser,
                        frame_start=row == 0 and col_number == 0)
    matrix.gap()

    scene.frame(matrix.test, matrix.grid(config))
    return matrix.finish()


# Reconfiguration between back-to-back frames. The steps narrow a frame by
# up to four times, which the rate rule allows at 6 x NUM_HEADS cycles.
RECONFIG_INTERVAL = 12
RECONFIG_NARROWING = 4

# Saturated only while AMP_SAT and WIDTH_SAT are at most these
BORDERLINE = Echo(range=2600, amp=990, width=18)


def reconfig_grid(build, config, rng):
    """Sparse frame with a borderline aggressor and halo in the first and
    last rows, so a change of any field shows in the records."""
    grid = sparse_frame(build, config, rng)
    rows, cols = config.rows, config.cols
    for row, col in ((1, cols // 3), (rows - 2, 2 * cols // 3)):
        grid[row][col] = [BORDERLINE]
        for dy, dx in ((0, 1), (1, 0), (-1, -1), (0, -2)):
            r, c = row + dy, col + dx
            if 0 <= r < rows and 0 <= c < cols:
                grid[r][c] = [Echo(range=BORDERLINE.range + dx - dy,
                                   amp=rng.randint(5, 60), width=4)]
    return trim(grid, build.echoes)


def reconfig_steps(build, base):
    """Settings in stream order. After the geometry steps, each differs from
    the base set in one respect."""
    kernel = tuple(min(255, value * 2) if entry % 3 else value // 3
                   for entry, value in enumerate(base.kernel))
    wtable = tuple(max(0, 255 - 25 * j) for j in range(len(base.wtable)))
    itable = tuple(min(4095, value + 900) if width >= 10 else value
                   for width, value in enumerate(base.itable))
    small = base.with_(rows=6, cols=20)
    return [
        base,
        base.with_(rows=12, cols=40),
        small,
        small.with_(amp_sat=985, width_sat=17, t_min=0x000200, margin=0x30,
                    range_gate=20),
        small.with_(itable=itable),
        small.with_(kernel=kernel),
        small.with_(wtable=wtable, w_shift=0),
        small.with_(mode=MODE_OFF),
        small.with_(mode=MODE_REMOVE),
        base.with_(rows=build.min_rows, cols=min(64, build.max_cols),
                   mode=MODE_REMOVE, amp_sat=985, width_sat=17),
        base,
    ]


def build_reconfig_b2b(name, build, seed):
    """The head under test changes geometry, thresholds, tables, kernel and
    mode between frames without blanking while the other head streams."""
    interval = max(RECONFIG_INTERVAL,
                   build.num_heads * (2 + RECONFIG_NARROWING))
    matrix = Matrix(name, build, seed, interval=interval)
    scene = matrix.scene
    steps = reconfig_steps(build, scene_config(8, 16, mode=MODE_FLAG))
    matrix.program(steps[0])
    for number, current in enumerate(steps):
        grid = reconfig_grid(build, current, matrix.rng)
        if number + 1 == len(steps):
            scene.frame(matrix.test, grid, tight=True)
            break

        def arm(row, following=steps[number + 1], previous=current):
            if row == 1:
                scene.reconfigure(matrix.test, following, previous)

        scene.frame(matrix.test, grid, after_row=arm, tight=number % 2 == 0)
    return matrix.finish()


def build_truncate_rows(name, build, seed):
    """Frames cut by the next frame start in rows 0, 1 and 2, in mid-frame
    and inside their first pixel, each right behind a complete frame."""
    matrix = Matrix(name, build, seed)
    scene = matrix.scene
    scene.poll = POLL
    config = scene_config(9, 20, mode=MODE_FLAG)
    matrix.program(config)
    cuts = [(0, 5), (1, 3), (2, 0), (2, 11), (2, 19), (5, 9)]
    for row, col in cuts:
        scene.frame(matrix.test, matrix.grid(config))
        matrix.send(matrix.grid(config), row, col, tight=True)
    scene.frame(matrix.test, matrix.grid(config), tight=True)
    matrix.gap()

    # A frame start inside the first pixel of a frame
    if build.echoes > 1:
        scene.beats(matrix.test, [(true_echo(400), FRAME_START)])
        scene.frame(matrix.test, matrix.grid(config))
        matrix.gap()

    # Frames cut in rows 0 and 1 after one that armed a new geometry, then
    # frames that start unarmed
    following = config.with_(rows=7, cols=28, margin=0x20)

    def arm(row):
        if row == 1:
            scene.reconfigure(matrix.test, following, config)

    scene.frame(matrix.test, matrix.grid(config), after_row=arm)
    matrix.send(matrix.grid(following), 0, 22, tight=True)
    matrix.send(matrix.grid(following), 1, 4, tight=True)
    scene.frame(matrix.test, matrix.grid(following), tight=True)
    scene.frame(matrix.test, matrix.grid(following), tight=True)

    # The same cuts after the geometry goes back, each frame held until the
    # one before has published. A flush keeps step with the next frame's
    # pixels, so a frame cut in row 0 right behind a complete frame would
    # publish only with the frame after it, and its statistics would go
    # unread.
    def arm_back(row):
        if row == 1:
            scene.reconfigure(matrix.test, config, following)

    settle = CASE_GAP + flush_time(matrix, following)
    scene.frame(matrix.test, matrix.grid(following), after_row=arm_back,
                frame_blank=settle)
    matrix.send(matrix.grid(config), 0, 5)
    matrix.gap(settle)
    matrix.send(matrix.grid(config), 1, 4)
    matrix.gap(settle)
    scene.frame(matrix.test, matrix.grid(config))
    return matrix.finish()


def build_enable_toggle(name, build, seed):
    """ENABLE cleared in mid-frame, during a flush and around frame starts."""
    matrix = Matrix(name, build, seed)
    scene = matrix.scene
    scene.poll = POLL
    head = matrix.test
    config = scene_config(8, 20, mode=MODE_FLAG)
    matrix.program(config)
    rng = matrix.rng

    def strays(count, frame_start=False):
        for number in range(count):
            scene.pixel(head, echoes_of(rng, 1),
                        frame_start=frame_start and number == 0)

    # Cleared in row 3, strays and a frame start while disabled, set again
    matrix.send(matrix.grid(config), 3, 6)
    scene.set_enable(head, False)
    strays(4)
    strays(3, frame_start=True)
    scene.set_enable(head, True)
    strays(2)
    scene.frame(head, matrix.grid(config))

    # Cleared while the flush of a complete frame runs, so the frame stays
    # complete, then set again and a frame follows
    scene.set_enable(head, False)
    strays(2)
    scene.set_enable(head, True)
    scene.frame(head, matrix.grid(config))

    # Cleared in row 0 and in the last row
    for row, col in ((0, 4), (config.rows - 1, config.cols - 2)):
        matrix.send(matrix.grid(config), row, col)
        scene.set_enable(head, False)
        strays(1)
        scene.set_enable(head, True)
        matrix.gap()

    # Cleared right after a frame's last line end, with the next frame
    # already waiting for ENABLE
    scene.frame(head, matrix.grid(config))
    scene.set_enable(head, False)
    strays(1, frame_start=True)
    scene.set_enable(head, True)
    scene.frame(head, matrix.grid(config))
    return matrix.finish()


# Commit races
RACE_INTERVAL = 10


def race_grid(build, config, rng):
    """Sparse frame whose pixel (0, 0) has two beats, so a write can be
    placed on the beat after the frame start."""
    grid = sparse_frame(build, config, rng)
    if build.echoes > 1:
        grid[0][0] = [threshold(1000), true_echo(5000)]
    return grid


def build_commit_race(name, build, seed):
    """Shadow and ARM writes placed on frame-start beats and on the beat
    after them, and frames that start unarmed.

    A frame start commits in the cycle after its beat is accepted, so a
    write on the frame-start beat joins the commit and one on the next beat,
    in the commit cycle, does not.
    """
    if build.echoes < 2:
        raise SceneError("this scene needs ECHOES of 2 or more")
    matrix = Matrix(name, build, seed, interval=RACE_INTERVAL)
    scene = matrix.scene
    head = matrix.test
    base = regs.head_address(head, 0)
    first = scene_config(8, 16, mode=MODE_FLAG)
    matrix.program(first)

    def frame(config, tight=True, after_row=None, on_start=None):
        scene.frame(head, race_grid(matrix.build, config, matrix.rng),
                    tight=tight, after_row=after_row, on_start=on_start)

    def at_row_one(action):
        return lambda row: action() if row == 1 else None

    def on_beat(offset, addr, data):
        return lambda beat: scene.write_on_beat(head, beat + offset,
                                                base + addr, data)

    # Frame 1 commits the armed set, and a MODE write in its commit cycle
    # waits in the shadow
    removing = first.with_(mode=MODE_REMOVE, margin=0x20)
    frame(first, tight=False, after_row=at_row_one(
        lambda: scene.reconfigure(head, removing, first)))
    frame(removing, on_start=on_beat(1, regs.MODE, MODE_FLAG))

    # Frame 2 starts unarmed and ARM is written in its commit cycle, so
    # frame 2 keeps its set and frame 3 commits the MODE write
    frame(removing, on_start=on_beat(1, regs.ARM, 1))

    # ARM written in frame 3's commit cycle stays set, so frame 4 commits
    # the MARGIN written during frame 3
    flagged = removing.with_(mode=MODE_FLAG)
    wider = flagged.with_(margin=0x30)
    frame(flagged, after_row=at_row_one(
        lambda: scene.reconfigure(head, wider, flagged, arm=False)),
          on_start=on_beat(1, regs.ARM, 1))

    # W_SHIFT written in the cycle in which frame 5's frame-start beat is
    # accepted is part of its commit
    removing = wider.with_(mode=MODE_REMOVE)
    frame(wider, after_row=at_row_one(
        lambda: scene.reconfigure(head, removing, wider)))
    shifted = removing.with_(w_shift=0)
    floor = shifted.with_(t_min=0x040000)
    frame(shifted, after_row=at_row_one(
        lambda: scene.reconfigure(head, floor, shifted, arm=False)),
          on_start=on_beat(0, regs.W_SHIFT, 0))

    # Frame 6 starts unarmed, and ARM written as its beat is accepted
    # commits the T_MIN written during frame 5
    frame(floor, on_start=on_beat(0, regs.ARM, 1))
    frame(floor)
    return matrix.finish()


# Ghosts in the last echo of a pixel
GHOST_RANGE = 2000


def ghost_last_grid(build, config, rng):
    """Pixels whose last echo is a ghost, some of amplitude 0, around
    aggressors in the middle and at the last column."""
    rows, cols = config.rows, config.cols
    grid = empty_grid(rows, cols)
    spots = [(2, 4), (rows // 2, cols // 2), (rows - 2, cols - 2)]
    for number, (row, col) in enumerate(spots):
        grid[row][col] = [pileup(GHOST_RANGE + 500 * number)]
    for number, (row, col) in enumerate(spots):
        range_bin = GHOST_RANGE + 500 * number
        shapes = [["true", "ghost"], ["ghost", "ghost"],
                  ["true", "gap", "ghost"], ["zero"], ["true", "zero"],
                  ["ghost", "true"], ["zero", "ghost"], ["ghost"]]
        neighbours = [(row + dy, col + dx) for _, dy, dx in
                      build.kernel_entries]
        for shape, (r, c) in zip(shapes, neighbours):
            if not (0 <= r < rows and 0 <= c < cols) or grid[r][c]:
                continue
            pixel = []
            for kind in shape[-build.echoes:]:
                if kind == "true":
                    pixel.append(true_echo(range_bin + 3000 +
                                           rng.randint(0, 99)))
                elif kind == "gap":
                    pixel.append(PLACEHOLDER)
                else:
                    victim = range_bin + rng.randint(-2, 2)
                    edge = boundary_amp(flare_at(build, config, grid, r, c,
                                                 victim), config)
                    amp = 0 if kind == "zero" else max(0, edge // 2)
                    pixel.append(Echo(range=victim, amp=amp, width=3))
            grid[r][c] = pixel
    grid[rows - 1][cols - 1] = [true_echo(900)]
    return grid


def build_ghost_last(name, build, seed):
    """Last echoes that are ghosts in remove and flag mode, amplitude 0 with
    and without a zero margin, while the other head streams."""
    matrix = Matrix(name, build, seed)
    scene = matrix.scene
    config = scene_config(8, 16, mode=MODE_REMOVE)
    matrix.program(config)
    previous = config
    for mode, margin in ((MODE_REMOVE, 0x18), (MODE_FLAG, 0x18),
                         (MODE_FLAG, 0), (MODE_REMOVE, 0)):
        current = previous.with_(mode=mode, margin=margin)
        if current != previous:
            scene.reconfigure(matrix.test, current, previous)
        scene.frame(matrix.test, ghost_last_grid(matrix.build, current,
                                                 matrix.rng),
                    frame_blank=100)
        previous = current
    return matrix.finish()


# Exact admission with the egress stalled for the whole scene
FAR_RANGE = 12000
DROP_SHAPE = (8, 32)
DROP_STALL_MARGIN = 20000


def far_echo(col):
    return Echo(range=FAR_RANGE + col, amp=80, width=3)


def build_ghost_drop(name, build, seed):
    """Ghost-first drops that remove a pixel's last record, with the egress
    stalled so that the head's room is known at every pixel.

    The head may hold its 32 reserve pages only, so the last pixel of the
    first frame finds two free slots for its three records and loses its
    ghost, the last. With one pool page allowed, the second frame drops a
    middle ghost, a pixel of ghosts only and a whole pixel.
    """
    if build.echoes < 3:
        raise SceneError("this scene needs ECHOES of 3 or more")
    matrix = Matrix(name, build, seed)
    scene = matrix.scene
    head = matrix.test
    scene.drops = True
    scene.lossless_heads = (head,) if matrix.other is None else (
        head, matrix.other)
    config = scene_config(*DROP_SHAPE, mode=MODE_FLAG)
    rows, cols = DROP_SHAPE
    scene.write(regs.head_address(head, regs.POOL_SHARE), 0)
    matrix.program(config)

    def victim(grid, row, col):
        edge = boundary_amp(flare_at(matrix.build, config, grid, row, col,
                                     GHOST_RANGE), config)
        return Echo(range=GHOST_RANGE, amp=edge // 2, width=3)

    # 254 records, then the last pixel needs three slots and has two
    room = head_room_records()
    grid = [[[far_echo(col)] for col in range(cols)] for _ in range(rows)]
    grid[0][0] = []
    grid[rows - 1][cols - 2] = [pileup(GHOST_RANGE)]
    grid[rows - 1][cols - 1] = [far_echo(1), far_echo(2)]
    grid[rows - 1][cols - 1].append(victim(grid, rows - 1, cols - 1))
    if sum(len(pixel) for line in grid for pixel in line) != room + 1:
        raise SceneError("the first frame must overrun the reserve by one")
    scene.frame(head, grid)

    # One more page once the first frame has passed admission
    release_share = scene.streams[head].last + 3000
    scene.write(regs.head_address(head, regs.POOL_SHARE), 1, release_share)
    scene.hold_frames_until_apb([head])

    # Six records, a pixel of three with a ghost in the middle, two ghosts,
    # and one record that no longer fits
    grid = empty_grid(*DROP_SHAPE)
    grid[3][5] = [pileup(GHOST_RANGE)]
    for col in range(5):
        grid[1][col] = [far_echo(col)]
    grid[3][6] = [far_echo(7)]
    grid[3][6].append(victim(grid, 3, 6))
    grid[3][6].append(far_echo(8))
    grid[4][5] = [victim(grid, 4, 5), victim(grid, 4, 5)]
    grid[6][0] = [far_echo(9)]
    scene.frame(head, grid)

    if matrix.other is not None:
        stream_beside(scene, matrix.other, 0, matrix.background)
    last = max(stream.last for stream in scene.streams)
    scene.sink = f"stall 0 {last + DROP_STALL_MARGIN}"
    scene.extra_reads = [(regs.head_address(head, offset), 0xFFFFFFFF)
                         for offset in (regs.ST_DROP_GHOST,
                                        regs.ST_DROP_PIXEL)]
    return scene.finish()


def head_room_records():
    """Records of the 32 reserve pages."""
    return PAGE_RECORDS * RESERVE_PAGES


# Resets in mid-traffic
RESET_SETUP = 40
RESET_STALL_END = 1_000_000


def first_cycle(matrix):
    """A beat on every head and an APB access in cycle 0 of an epoch.

    ENABLE is still clear, so the beats are discarded and counted.
    """
    scene = matrix.scene
    for head in scene.heads:
        scene.beats(head, [(Echo(range=100 + head, amp=50, width=3),
                            FRAME_START | PIXEL_END)])
    scene.read(regs.ID, cycle=0)
    scene.write(regs.head_address(matrix.test, regs.MODE), 2, strobes=0xB)
    scene.read(regs.head_address(matrix.test, regs.MODE))


def reset_epoch(matrix, config):
    """Set-up from cycle 0, the other head streaming from then on."""
    scene = matrix.scene
    scene.set_interval(matrix.test, matrix.interval)
    first_cycle(matrix)
    matrix.program(config, cycle=RESET_SETUP)


def background_until(matrix, cycle):
    if matrix.other is not None:
        stream_beside(matrix.scene, matrix.other, cycle, matrix.background)


def build_reset_matrix(name, build, seed):
    """Reset asserted at a frame start, in mid-frame, during a flush and
    with records held by a stalled egress, then traffic from cycle 0."""
    matrix = Matrix(name, build, seed)
    scene = matrix.scene
    head = matrix.test
    config = scene_config(8, 20, mode=MODE_FLAG)
    armed = config.with_(rows=6, cols=24, mode=MODE_REMOVE)

    # At the frame start of the second frame, which also commits an armed
    # set, while the other head is in mid-frame
    reset_epoch(matrix, config)

    def arm(row):
        if row == 1:
            scene.reconfigure(head, armed, config)

    scene.frame(head, matrix.grid(config), after_row=arm, frame_blank=30)
    scene.frame(head, matrix.grid(armed))
    cut = scene.streams[head].beats
    frame_start = [number for number, beat in enumerate(cut)
                   if beat.tuser & FRAME_START][-1]
    cycle = sum(beat.gap + 1 for beat in cut[:frame_start + 1])
    background_until(matrix, cycle)
    scene.reset_at(cycle, length=5)

    # In mid-frame, for one cycle
    reset_epoch(matrix, config)
    scene.frame(head, matrix.grid(config), rows=4)
    cycle = scene.streams[head].last - 3 * scene.streams[head].interval
    scene.frame(head, matrix.grid(config))
    background_until(matrix, cycle)
    scene.reset_at(cycle, length=1)

    # While the flush of a complete frame runs
    reset_epoch(matrix, config)
    scene.frame(head, matrix.grid(config))
    cycle = scene.streams[head].last + config.cols * \
        scene.streams[head].interval // 2
    background_until(matrix, cycle)
    scene.reset_at(cycle, length=3)

    # With the egress stalled and both heads' records waiting
    reset_epoch(matrix, config)
    scene.sink = f"stall 0 {RESET_STALL_END}"
    scene.frame(head, matrix.grid(config))
    background_until(matrix, scene.streams[head].last)
    cycle = max(stream.last for stream in scene.streams) + 2000
    scene.reset_at(cycle, length=4)

    # Ready rises in cycle 0, with a beat and an access in that cycle
    scene.sink = "stall -3 -1"
    reset_epoch(matrix, config)
    scene.frame(head, matrix.grid(config))
    scene.frame(head, matrix.grid(config), tight=True)
    return matrix.finish()
