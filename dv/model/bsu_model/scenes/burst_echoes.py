"""Bursts of many-echo pixels on heads that otherwise stream steadily."""

from dataclasses import dataclass

from ..config import MODE_FLAG
from ..fields import PIXEL_END, Echo
from ..model import beat_cycles
from ..scene import SceneError
from .builder import SceneBuilder, scene_config
from .directed import pileup, threshold, true_echo
from .fifo_rate import ENGINE_LIMIT, valid_pattern
from .flush_aborts import line_flags

FRAME_SHAPE = (16, 64)

# Burst of head 0, in one row or in R + 1 rows from BURST_ROW on
BURST_PIXELS = 8
BURST_ROW = 3
BURST_COL = 24


@dataclass(frozen=True)
class Shape:
    interval: float
    load: float
    echoes: int
    rows: bool = False

    @property
    def name(self):
        interval, load = (f"{value:g}".replace(".", "_")
                          for value in (self.interval, self.load))
        suffix = "_rows" if self.rows else ""
        return f"burst_echoes_p{interval}_l{load}_e{self.echoes}{suffix}"


# Steady interval P and the heads' total engine share in percent. The
# steady pixels carry one echo on an even share of them.
STEADY = [(2, 75), (2.5, 60), (3, 75), (3.5, 60), (4, 75), (4, 50), (4, 25),
          (4.25, 60), (4.5, 60), (5, 60), (6, 50), (12, 25)]
BURST_ECHOES = (2, 3, 4)

ONE_HEAD_SHAPES = [Shape(interval, load, echoes, rows)
                   for interval, load in STEADY
                   for echoes in BURST_ECHOES
                   for rows in (False, True)]

# Steady interval, load and burst echoes at two to four heads. Each point
# runs only the echo counts that its bracket of the burst limit needs.
MULTI_HEAD_STEADY = {
    2: [(5, 25, (3,)), (5, 75, (2, 3)), (6, 25, (3, 4)), (6, 50, (2, 3, 4)),
        (6, 75, (3, 4))],
    3: [(6, 25, (2, 3, 4)), (6, 50, (2, 3, 4)), (6, 75, (2, 3, 4)),
        (7, 25, (3, 4)), (7, 75, (3, 4)), (8, 25, (4,))],
    4: [(8, 25, (3, 4)), (8, 75, (2, 3, 4)), (10, 25, (3, 4)),
        (10, 75, (3, 4))],
}

MULTI_HEAD_SHAPES = {
    heads: [Shape(interval, load, echoes, rows)
            for interval, load, counts in steady
            for echoes in counts
            for rows in (False, True)]
    for heads, steady in MULTI_HEAD_STEADY.items()}

SHAPES = list(dict.fromkeys(
    ONE_HEAD_SHAPES + [shape for heads in sorted(MULTI_HEAD_SHAPES)
                       for shape in MULTI_HEAD_SHAPES[heads]]))


def burst_rows(build, shape):
    count = build.radius + 1 if shape.rows else 1
    return range(BURST_ROW, BURST_ROW + count)


def steady_pixel(rng, aggressor_range):
    roll = rng.random()
    if roll < 0.15:
        return [pileup(aggressor_range)]
    if roll < 0.3:
        return [threshold(aggressor_range)]
    if roll < 0.45:
        return [true_echo(aggressor_range + 2500 + rng.randint(0, 900))]
    return [Echo(range=aggressor_range + rng.randint(-3, 3),
                 amp=rng.randint(1, 400), width=rng.randint(2, 12))]


def burst_pixel(rng, aggressor_range, count):
    echoes = []
    if rng.random() < 0.5:
        echoes.append(pileup(aggressor_range) if rng.random() < 0.5
                      else threshold(aggressor_range))
    while len(echoes) < count:
        if rng.random() < 0.25:
            echoes.append(true_echo(aggressor_range + 2500
                                    + rng.randint(0, 900)))
        else:
            echoes.append(Echo(range=aggressor_range + rng.randint(-3, 3),
                               amp=rng.randint(1, 400),
                               width=rng.randint(2, 12)))
    return sorted(echoes, key=lambda echo: echo.range)


def head_grid(build, shape, rng, share, bursty):
    rows, cols = FRAME_SHAPE
    aggressor_range = rng.randint(900, 6000)
    pattern = iter(valid_pattern(rows * cols, share))
    grid = [[steady_pixel(rng, aggressor_range) if next(pattern) else []
             for _ in range(cols)] for _ in range(rows)]
    if bursty:
        for row in burst_rows(build, shape):
            for col in range(BURST_COL, BURST_COL + BURST_PIXELS):
                grid[row][col] = burst_pixel(rng, aggressor_range,
                                             shape.echoes)
    return grid


def rule_figures(build, interval, beats_of_heads):
    """Average pixel interval of every head's frame and the engine share
    of all heads together.

    A frame lasts from its first beat to one steady interval past the start
    of its last pixel.
    """
    averages = []
    load = 0.0
    for beats in beats_of_heads:
        starts = []
        valid = 0
        new_pixel = True
        for beat, cycle in zip(beats, beat_cycles(beats)):
            if new_pixel:
                starts.append(cycle)
            new_pixel = bool(beat.tuser & PIXEL_END)
            valid += Echo.unpack(beat.tdata).valid
        span = starts[-1] + interval - starts[0]
        averages.append(span / len(starts))
        load += valid * build.phases / span
    return averages, load


def send(scene, head, grid, shape):
    """The frame pixel by pixel.

    Burst pixels have their beats back to back, and the steady interval
    resumes after the last one. The pixel after a burst waits until eight
    intervals of 2 x NUM_HEADS have passed since the burst began, so that
    the frame keeps that interval on average.
    """
    rows, cols = FRAME_SHAPE
    build = scene.build
    stream = scene.streams[head]
    bursts = set()
    if head == 0:
        bursts = {(row, col) for row in burst_rows(build, shape)
                  for col in range(BURST_COL, BURST_COL + BURST_PIXELS)}
    for row in range(rows):
        for col in range(cols):
            if (row, col) in bursts and (row, col + 1) in bursts:
                scene.set_interval(head, shape.echoes)
            else:
                scene.set_interval(head, shape.interval)
            scene.pixel(head, grid[row][col], line_flags(col, cols),
                        frame_start=row == 0 and col == 0)
            if (row, col) in bursts and col == BURST_COL:
                burst_start = stream.last - len(grid[row][col]) + 1
            if (row, col) in bursts and col == BURST_COL + BURST_PIXELS - 1:
                last_start = stream.last - len(grid[row][col]) + 1
                stream.next_pixel = max(
                    last_start + shape.interval,
                    burst_start + BURST_PIXELS * 2 * build.num_heads)


def check_rule(scene, shape):
    averages, load = rule_figures(scene.build, shape.interval,
                                  [stream.beats for stream in scene.streams])
    for head, average in enumerate(averages):
        if average < 2 * scene.build.num_heads:
            raise SceneError(f"head {head} sends a pixel every "
                             f"{average:.2f} cycles on average")
    if load > ENGINE_LIMIT:
        raise SceneError(f"the heads need {load:.1%} of the engine")


def build_burst_echoes(name, build, seed, shape):
    """Every head sends one frame at the steady interval with one-echo
    pixels on a share of them, so that the heads together need the shape's
    load of the engine. Head 0 also sends eight pixels of the shape's
    echoes, in one row or in R + 1 rows at the same columns.

    The frame keeps the head timing model on average, burst included, and
    the scene is refused otherwise.
    """
    if shape.echoes > build.echoes:
        raise SceneError(f"a burst of {shape.echoes} echoes needs ECHOES "
                         f"of {shape.echoes} or more")
    heads = tuple(range(build.num_heads))
    if shape.interval < 2 * build.num_heads:
        raise SceneError("the steady interval is below 2 x NUM_HEADS")
    share = shape.load / 100 * shape.interval / (build.num_heads
                                                 * build.phases)
    if share > 1:
        raise SceneError("one-echo pixels cannot reach the steady load")

    scene = SceneBuilder(name, build, seed, heads=heads)
    rng = scene.rng
    config = scene_config(*FRAME_SHAPE, mode=MODE_FLAG)
    for head in heads:
        scene.program(head, config)
    for head in heads:
        send(scene, head, head_grid(build, shape, rng, share, head == 0),
             shape)
    check_rule(scene, shape)
    return scene.finish()
