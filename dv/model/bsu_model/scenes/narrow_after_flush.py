"""A frame 32 times narrower right behind a wide one whose flushed rows carry echoes."""

from ..config import MODE_FLAG
from ..scene import SceneError
from .builder import SceneBuilder, scene_config
from .burst_echoes import steady_pixel
from .fifo_rate import ENGINE_LIMIT, valid_pattern
from .rate import frame_steps

WIDE_SHAPE = (5, 512)
NARROW_SHAPE = (7, 16)

# Valid echoes per pixel of the wide frame's first rows and of both frames
# once the narrow frame reaches row R
DENSE_SHARE = 0.54


def second_bound(build, previous_cols, cols):
    """Pixel interval of the rate rule's second bound."""
    row_pixels = build.radius * cols - 1
    return build.num_heads * (1 + build.radius * previous_cols / row_pixels)


def spread_grid(rows, cols, shares, rng):
    """One-echo pixels on an even share of each row's pixels."""
    aggressor_range = rng.randint(900, 6000)
    grid = []
    for row in range(rows):
        pattern = valid_pattern(cols, shares[row])
        offset = rng.randrange(cols)
        pattern = pattern[offset:] + pattern[:offset]
        grid.append([steady_pixel(rng, aggressor_range) if flag else []
                     for flag in pattern])
    return grid


def build_narrow_after_flush(name, build, seed, budget=None, flushed=0.16):
    """A 512-column frame of five rows at 2 x NUM_HEADS, and a 16-column
    frame whose frame start comes one cycle after its last beat, with its
    first R rows at the rule's second bound.

    The wide frame's last R rows carry flushed echoes on a spread share of
    their pixels, flushed per pixel. With budget, that share fills this
    fraction of the engine budget in the narrow frame's first rows, where
    every pixel releases COLS_prev / COLS flushed centers.
    """
    if build.num_heads != 1 or build.radius != 2 or build.max_cols < 512:
        raise SceneError("this scene needs one head, R = 2 and MAX_COLS of "
                         "512 or more")
    scene = SceneBuilder(name, build, seed, heads=(0,))
    rng = scene.rng
    fast = 2 * build.num_heads
    wide = scene_config(*WIDE_SHAPE, mode=MODE_FLAG)
    narrow = scene_config(*NARROW_SHAPE, mode=MODE_FLAG)
    first = second_bound(build, wide.cols, narrow.cols)
    ratio = wide.cols // narrow.cols
    if budget is not None:
        flushed = budget * ENGINE_LIMIT * first / (ratio * build.phases)
    if flushed * ratio * build.phases > ENGINE_LIMIT * first:
        raise SceneError("the flushed centers exceed the engine budget")

    dense_rows = wide.rows - build.radius
    wide_grid = spread_grid(wide.rows, wide.cols,
                            [DENSE_SHARE] * dense_rows
                            + [flushed] * build.radius, rng)
    narrow_grid = spread_grid(narrow.rows, narrow.cols,
                              [DENSE_SHARE] * narrow.rows, rng)

    scene.program(0, wide)
    scene.set_interval(0, fast)
    stream = scene.streams[0]

    def arm(row):
        if row == 1:
            scene.reconfigure(0, narrow, wide)

    for _ in frame_steps(scene, 0, wide_grid, arm):
        pass

    planned = stream.last + 1
    stream.next_pixel = planned
    scene.set_interval(0, first)
    beat = scene.next_beat(0)

    def speed_up(row):
        if row == build.radius - 1:
            scene.set_interval(0, fast)

    for _ in frame_steps(scene, 0, narrow_grid, speed_up):
        pass
    start = stream.last - sum(item.gap + 1 for item in stream.beats[beat + 1:])
    if start != planned:
        raise SceneError(f"the narrow frame starts at {start}, not {planned}")
    return scene.finish()
