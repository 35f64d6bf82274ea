"""Frames that start right after an abort in row R of a frame that itself
followed a complete frame back to back."""

import math
from dataclasses import dataclass

from .. import regs
from ..config import MODE_FLAG
from ..fields import LINE_END, PIXEL_END
from ..ingress import DISABLE, EXTRA_ECHO, LONG_LINE, SHORT_LINE, TRUNCATED
from ..model import ACCESS_CYCLES, beat_cycles
from ..scene import SceneError
from .builder import SceneBuilder, scene_config
from .burst_echoes import burst_pixel
from .directed import true_echo
from .fifo_rate import ENGINE_LIMIT
from .flush_aborts import line_flags, send_start

# Engine share of all heads together, at the low and the high end
LOADS = (0.5, 0.85)

# Cycles from a frame's last beat to the next frame start (one idle cycle)
START_DELAY = 2

# A frame start after a disable sets ENABLE with a write placed on it, and
# the write placed on the disabled beat holds the bus until then
DISABLE_DELAY = ACCESS_CYCLES + 1

POLL = 64
ROUND_GAP = 400

# Pixel intervals of blanking before every A of the multi-head scene. The
# model bounds the pixel FIFO as if a head at 2 x NUM_HEADS never caught up
# on an abort marker or an early frame start, so without it the bound would
# grow with every cut and refuse a later frame start.
DRAIN_PIXELS = 8


@dataclass(frozen=True)
class Cut:
    """Where frame B breaks: at pixel (R + row, col), with col counted from
    the end of the row when negative. The pixels before it are accepted,
    and the error beat, or C's frame start for a truncation, takes that
    pixel's slot."""
    cause: int
    col: int
    row: int = 0

    def accepted(self, build, cols):
        return (build.radius + self.row) * cols + self.col % cols


# An overflow needs a head faster than the rate rule, and a long frame
# aborts nothing, so neither has a scene here.
SCENE_CUTS = {
    "row_r_truncated_0": [Cut(TRUNCATED, 0)],
    "row_r_truncated_1": [Cut(TRUNCATED, 1)],
    "row_r_truncated_2": [Cut(TRUNCATED, 2)],
    "row_r_truncated_3": [Cut(TRUNCATED, 3)],
    "row_r_short_line_1": [Cut(SHORT_LINE, 1)],
    "row_r_short_line_2": [Cut(SHORT_LINE, 2)],
    "row_r_extra_echo_1": [Cut(EXTRA_ECHO, 1)],
    "row_r_extra_echo_2": [Cut(EXTRA_ECHO, 2)],
    # A long line can only break at the last column: of row R - 1, just
    # before row R begins, and of row R
    "row_r_long_line": [Cut(LONG_LINE, -1, row=-1), Cut(LONG_LINE, -1)],
    "row_r_disable_1": [Cut(DISABLE, 1)],
    "row_r_disable_2": [Cut(DISABLE, 2)],
}

# Cuts that every head makes in turn in the multi-head scene
HEAD_CUTS = [Cut(TRUNCATED, 1), Cut(TRUNCATED, 2), Cut(SHORT_LINE, 1),
             Cut(SHORT_LINE, 2), Cut(EXTRA_ECHO, 1), Cut(EXTRA_ECHO, 2)]


def frame_config(build):
    return scene_config(build.min_rows, build.max_cols, mode=MODE_FLAG)


def interval_of(build):
    return 2 * build.num_heads


def density_range(build):
    """Valid echoes per pixel that give each end of LOADS when every head
    runs at 2 x NUM_HEADS. A pixel has no more beats than cycles."""
    most = min(build.echoes, interval_of(build))
    return [min(most, load * 2 / build.phases) for load in LOADS]


def densities(build):
    return sorted(set(density_range(build)))


def head_density(build, head):
    low, high = density_range(build)
    if build.num_heads == 1:
        return low
    return low + (high - low) * head / (build.num_heads - 1)


def engine_load(build, per_head):
    return sum(per_head) * build.phases / interval_of(build)


def check_load(build, per_head):
    load = engine_load(build, per_head)
    if load > ENGINE_LIMIT + 1e-9:
        raise SceneError(f"the heads need {load:.0%} of the engine")


def even_counts(count, density, phase):
    return [math.floor((number + 1 + phase) * density)
            - math.floor((number + phase) * density)
            for number in range(count)]


def frame_grid(config, rng, density):
    """Echoes spread evenly over every row, with aggressors among them."""
    aggressor_range = rng.randint(900, 6000)
    grid = []
    for _ in range(config.rows):
        counts = even_counts(config.cols, density, rng.random())
        grid.append([burst_pixel(rng, aggressor_range, count) if count
                     else [] for count in counts])
    return grid


def error_echo(rng):
    return true_echo(rng.randint(300, 9000), rng.randint(10, 700))


def send_cut(scene, head, grid, cut):
    """Frame B from its frame start up to its error. Returns the delay of
    the next frame start after B's last beat."""
    build = scene.build
    rng = scene.rng
    cols = len(grid[0])
    accepted = cut.accepted(build, cols)
    send_start(scene, head, grid, accepted)
    row, col = divmod(accepted, cols)
    if cut.cause == TRUNCATED:
        return START_DELAY
    if cut.cause == SHORT_LINE:
        if col == cols - 1:
            raise SceneError("a short line needs a column before the last")
        scene.pixel(head, [error_echo(rng)], PIXEL_END | LINE_END)
    elif cut.cause == LONG_LINE:
        if col != cols - 1:
            raise SceneError("a long line breaks at the last column")
        scene.pixel(head, [error_echo(rng)], PIXEL_END)
    elif cut.cause == EXTRA_ECHO:
        scene.beats(head, [(error_echo(rng), 0)
                           for _ in range(build.echoes + 1)])
    elif cut.cause == DISABLE:
        beat = scene.next_beat(head)
        scene.pixel(head, [error_echo(rng)], line_flags(col, cols))
        scene.write_on_beat(head, beat, regs.head_address(head, regs.CTRL),
                            0)
        return DISABLE_DELAY
    else:
        raise SceneError(f"no row R cut for cause {cut.cause}")
    return START_DELAY


def start_after(scene, head, delay):
    stream = scene.streams[head]
    stream.next_pixel = stream.last + delay
    return stream.last + delay


def check_start(scene, head, beat, planned):
    cycle = beat_cycles(scene.streams[head].beats)[beat]
    if cycle != planned:
        raise SceneError(f"head {head}: a frame start lands at {cycle}, "
                         f"not at {planned}")


def send_frame(scene, head, grid, delay, enable=False):
    """A complete frame that starts delay cycles after the last beat,
    setting ENABLE on its frame-start beat when asked."""
    planned = start_after(scene, head, delay)
    beat = scene.next_beat(head)
    on_start = None
    if enable:
        def on_start(number):
            scene.write_on_beat(head, number,
                                regs.head_address(head, regs.CTRL), 1)
    scene.frame(head, grid, on_start=on_start)
    check_start(scene, head, beat, planned)


def send_pattern(scene, head, cut, grid_of):
    """B cut as given right behind the frame just sent, then C complete."""
    planned = start_after(scene, head, START_DELAY)
    beat = scene.next_beat(head)
    delay = send_cut(scene, head, grid_of(), cut)
    check_start(scene, head, beat, planned)
    send_frame(scene, head, grid_of(), delay, enable=cut.cause == DISABLE)


def build_row_r_aborts(name, build, seed, cuts):
    """Head 0 sends a complete frame A, then B two cycles after A's last
    beat, cut as given just after its row R began, then C complete.

    Every pixel comes at 2 x NUM_HEADS with one beat, and each round runs
    at the low and the high engine load.
    """
    scene = SceneBuilder(name, build, seed, heads=(0,))
    scene.poll = POLL
    rng = scene.rng
    config = frame_config(build)
    interval = interval_of(build)
    scene.set_interval(0, interval)
    scene.program(0, config)
    line_time = config.cols * interval
    for density in densities(build):
        check_load(build, [density])

        def grid_of(density=density):
            return frame_grid(config, rng, density)

        for cut in cuts:
            scene.frame(0, grid_of())
            send_pattern(scene, 0, cut, grid_of)
            scene.idle(0, (build.radius + 2) * line_time + ROUND_GAP)
    return scene.finish()


def build_row_r_heads(name, build, seed):
    """Every head streams frames at 2 x NUM_HEADS, a complete frame A, B
    cut just after its row R began in one of the ways of HEAD_CUTS, and C
    complete, each two cycles after the last beat of the one before, with
    a short blanking before the next A.

    Head h starts h / NUM_HEADS of a frame after head 0, so each head's
    cuts fall while the others stream. The heads' densities spread over
    the range, so that they need between 50 and 85 % of the engine.
    """
    heads = tuple(range(build.num_heads))
    scene = SceneBuilder(name, build, seed, heads=heads)
    scene.poll = POLL
    rng = scene.rng
    config = frame_config(build)
    interval = interval_of(build)
    check_load(build, [head_density(build, head) for head in heads])
    for head in heads:
        scene.set_interval(head, interval)
        scene.program(head, config)
    frame_time = config.rows * config.cols * interval
    for head in heads:
        scene.delay_start(head, head * frame_time // build.num_heads)

        def grid_of(head=head):
            return frame_grid(config, rng, head_density(build, head))

        for cut in HEAD_CUTS:
            scene.frame(head, grid_of())
            send_pattern(scene, head, cut, grid_of)
            scene.idle(head, DRAIN_PIXELS * interval)
    return scene.finish()
