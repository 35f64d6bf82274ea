"""Pixel FIFO room at rates inside the head timing model."""

from .. import regs
from ..config import MODE_FLAG
from ..fields import PIXEL_END, PLACEHOLDER
from ..model import beat_cycles
from ..scene import SceneError
from .builder import SceneBuilder, scene_config
from .directed import true_echo
from .flush_aborts import line_flags, spaced_frame
from .multihead import exact_echoes
from .rate import frame_steps, interleave

# Engine share of a frame sent at the fastest interval, and the ceiling
# that every scene here keeps on average
WIDER_LOAD = 0.5
ENGINE_LIMIT = 0.9

# Wider frame right behind a narrower one
WIDER_ROWS = 5
WIDER_PAIRS = [(16, 40), (16, 32), (16, 64), (40, 64), (16, 17)]
WIDER_START_DELAY = 2

# One-beat frames cut by the next frame start
CUT_FRAMES = 600
CUT_INTERVAL = 10
CUT_COLS = 16

# Frames cut while a flush runs
FLUSH_COLS = 512
FLUSH_CUTS = (3, 5, 6, 8)

# Bursty head beside steady heads
BURST_SHAPE = (8, 64)
BURST_PIXELS = 8
BURST_WEIGHT = 15
BURST_TOTAL = 0.85


def engine_load(build, echoes_per_pixel, interval):
    return echoes_per_pixel * build.phases / interval


def check_load(load):
    if load > ENGINE_LIMIT:
        raise SceneError(f"the heads need {load:.0%} of the engine")


def start_cycle(stream, beat):
    return beat_cycles(stream.beats)[beat]


def cut_echo(rng):
    """Content of a one-beat frame-start pixel, valid or a placeholder."""
    if rng.random() < 0.5:
        return PLACEHOLDER
    return true_echo(rng.randint(300, 9000), rng.randint(10, 700))


def trim_to(grid, limit, rng):
    """Drop the last echo of random pixels until the grid holds limit."""
    pixels = [pixel for line in grid for pixel in line if pixel]
    total = sum(len(pixel) for pixel in pixels)
    while total > limit:
        pixel = rng.choice(pixels)
        if pixel:
            pixel.pop()
            total -= 1


def build_wider(name, build, seed, widths, density=1.0):
    """A frame of narrow columns, then at once a wider one, on every head.

    The wider frame is armed during the first one and its frame start
    comes two cycles after the first frame's last beat.
    """
    heads = tuple(range(build.num_heads))
    scene = SceneBuilder(name, build, seed, heads=heads)
    rng = scene.rng
    interval = 2 * build.num_heads
    share = WIDER_LOAD * density * interval / (build.num_heads * build.phases)
    check_load(build.num_heads * engine_load(build, share, interval))

    narrow, wide = widths
    first = scene_config(WIDER_ROWS, narrow, mode=MODE_FLAG)
    second = first.with_(cols=wide)
    for head in heads:
        scene.set_interval(head, interval)
        scene.program(head, first)

    def steps(head):
        stream = scene.streams[head]

        def arm(row):
            if row == 1:
                scene.reconfigure(head, second, first)

        yield from frame_steps(scene, head,
                               spaced_frame(build, first, rng, share, 1), arm)
        planned = stream.last + WIDER_START_DELAY
        stream.next_pixel = planned
        beat = scene.next_beat(head)
        yield from frame_steps(scene, head,
                               spaced_frame(build, second, rng, share, 1),
                               lambda row: None)
        if start_cycle(stream, beat) != planned:
            raise SceneError(f"head {head}: the wider frame starts at "
                             f"{start_cycle(stream, beat)}, not {planned}")

    interleave(scene, [(head, steps(head)) for head in heads])
    return scene.finish()


def build_cut_frames(name, build, seed):
    """Every head sends one-beat frame-start pixels, ten cycles apart, so
    each frame is cut by the next one, and then a complete frame."""
    heads = tuple(range(build.num_heads))
    if CUT_INTERVAL < 2 * build.num_heads:
        raise SceneError("the cut frames come faster than 2 x NUM_HEADS")
    scene = SceneBuilder(name, build, seed, heads=heads)
    rng = scene.rng
    config = scene_config(build.min_rows, CUT_COLS, mode=MODE_FLAG)
    for head in heads:
        scene.set_interval(head, CUT_INTERVAL)
        scene.program(head, config)
    for head in heads:
        for _ in range(CUT_FRAMES):
            scene.pixel(head, [cut_echo(rng)], PIXEL_END, frame_start=True)
        scene.frame(head, spaced_frame(build, config, rng, 0.5, 1))

    # A frame is published every ten cycles, faster than the statistics
    # checker can read a set, so the first poll waits for the last frame.
    last = max(scene.streams[head].last for head in heads)
    scene.poll = last + build.radius * CUT_COLS * CUT_INTERVAL + 1000
    return scene.finish()


def build_flush_cuts(name, build, seed, cuts):
    """On every head a wide frame, then cuts frames of one frame-start beat
    each while its flush runs, then a complete wide frame.

    Every pixel starts one pixel interval after the one before.
    """
    if cuts > 8:
        raise SceneError("more cut frames than one flush absorbs")
    heads = tuple(range(build.num_heads))
    scene = SceneBuilder(name, build, seed, heads=heads)
    scene.poll = 64
    rng = scene.rng
    interval = 2 * build.num_heads
    config = scene_config(build.min_rows, min(FLUSH_COLS, build.max_cols),
                          mode=MODE_FLAG)

    # One to ECHOES echoes on a share of every row, trimmed to the engine
    # budget once the flushed centers are counted as well
    most = build.echoes
    echoes = ENGINE_LIMIT * interval / (2 * build.num_heads * build.phases)
    share = min(1.0, echoes * 2 / (1 + most))
    budget = int(echoes * config.rows * config.cols)

    def grid():
        frame = spaced_frame(build, config, rng, share, most)
        trim_to(frame, budget, rng)
        total = sum(len(pixel) for line in frame for pixel in line)
        check_load(2 * build.num_heads * engine_load(
            build, total / (config.rows * config.cols), interval))
        return frame

    for head in heads:
        scene.set_interval(head, interval)
        scene.program(head, config)

    def steps(head):
        yield from frame_steps(scene, head, grid(), lambda row: None)
        for _ in range(cuts):
            scene.pixel(head, [cut_echo(rng)], PIXEL_END, frame_start=True)
            yield
        yield from frame_steps(scene, head, grid(), lambda row: None)

    interleave(scene, [(head, steps(head)) for head in heads])
    return scene.finish()


def valid_pattern(count, share):
    """Evenly spread flags, share of them set."""
    return [int((number + 1) * share) > int(number * share)
            for number in range(count)]


def build_burst_starve(name, build, seed, equal=False):
    """Head 0 sends pixels of ECHOES valid echoes in bursts of eight at
    2 x NUM_HEADS, the other heads one-beat pixels at that interval.

    With weights, head 0 has the largest SCHED_WEIGHT and needs a quarter
    of the engine on average. With equal weights it needs 40 %.
    """
    if build.num_heads < 2:
        raise SceneError("this scene needs two heads or more")
    heads = tuple(range(build.num_heads))
    scene = SceneBuilder(name, build, seed, heads=heads)
    rng = scene.rng
    interval = 2 * build.num_heads
    config = scene_config(*BURST_SHAPE, mode=MODE_FLAG)
    rows, cols = BURST_SHAPE

    bursty = 0.4 if equal else 0.25
    steady = min(bursty, (BURST_TOTAL - bursty) / (build.num_heads - 1))
    burst_period = BURST_PIXELS * build.echoes * build.phases / bursty
    if burst_period < BURST_PIXELS * interval:
        raise SceneError("the bursts would overlap")
    valid_share = steady * interval / build.phases
    if valid_share > 1:
        raise SceneError("a steady head cannot reach its share of the engine")
    check_load(bursty + steady * (build.num_heads - 1))

    for head in heads:
        weight = BURST_WEIGHT if head == 0 and not equal else 1
        scene.write(regs.head_address(head, regs.SCHED_WEIGHT), weight)
        scene.set_interval(head, interval)
        scene.program(head, config)

    # Head 0: one frame of full pixels, burst by burst
    grid = exact_echoes(spaced_frame(build, config, rng, 1.0, build.echoes),
                        build.echoes)
    stream = scene.streams[0]
    base = stream.next_pixel = max(stream.next_pixel,
                                   stream.no_frame_start_before)
    for index in range(rows * cols):
        row, col = divmod(index, cols)
        if index % BURST_PIXELS == 0:
            stream.next_pixel = base + index // BURST_PIXELS * burst_period
        scene.pixel(0, grid[row][col], line_flags(col, cols),
                    frame_start=index == 0)

    # The other heads: frames of one-beat pixels until head 0 is done,
    # each frame after the first R line times after the one before
    line_time = cols * interval
    for head in heads[1:]:
        while scene.streams[head].last < stream.last:
            pattern = iter(valid_pattern(rows * cols, valid_share))
            frame = []
            for _ in range(rows):
                frame.append([[true_echo(rng.randint(300, 9000),
                                         rng.randint(10, 700))]
                              if next(pattern) else [] for _ in range(cols)])
            scene.frame(head, frame, frame_blank=build.radius * line_time)
    return scene.finish()

