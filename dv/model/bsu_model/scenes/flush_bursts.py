"""Runs of flushed centers released by a 16-column frame at the second bound
of the rate rule."""

from dataclasses import dataclass

from ..fields import PLACEHOLDER
from ..scene import SceneError
from .builder import SceneBuilder, scene_config
from .burst_echoes import burst_pixel
from .fifo_rate import ENGINE_LIMIT
from .flush_echoes import dense_density, even_counts, frame_grid, rule_bound
from .rate import Step, chain, frame_steps, interleave

WIDE_ROWS = 5
NARROW_COLS = 16
NARROW_ROWS = 7

# Valid echoes per pixel of the narrow frame's first R rows
SLOW_DENSITY = 0.25

# Burst limit K of flushed centers in the interface specification, for a
# burst in one row and for one that repeats at the same columns below
K_ONE_ROW = {1: 22.6, 2: 12, 3: 10.3, 4: 9.6}
K_REPEATED = {1: 22.6, 2: 9.6, 3: 10.3, 4: 7.2}

# Columns either side of a run that stay clear in the flushed rows below it
REPEAT_GUARD = 3


@dataclass(frozen=True)
class Case:
    """Runs of run pixels every period pixels of the flushed rows, with one
    valid echo each or the valid echoes of counts,
    counted in raster order, the first one first pixels into the first
    flushed row (or first + 24 h / (NUM_HEADS - 1) on head h when staggered).
    With spread, one-echo pixels fill the gaps between runs at that share
    of the engine budget. The narrow frame's first R rows come at factor
    times the second bound.
    """
    name: str
    run: int = 7
    period: int = 48
    first: int = 16
    factor: float = 1.005
    spread: float = 0.0
    stagger: bool = False
    counts: tuple = ()

    def run_counts(self):
        return list(self.counts) if self.counts else [1] * self.run


# Figures of the regression rows, measured on their beats. A run of 7 one-echo
# centers needs 21 engine cycles and a run of 8 needs 24, against K x P at
# the release interval. The flush share is the flushed centers' engine cycles
# over the narrow frame's first R rows, and the peak is the largest share of
# any stretch with each head's heaviest 8 pixels left out, both against the
# 90 % budget. The peak of the 7/48 rows comes from the dense rows.
#
#   build          runs        bound   P       release  K x P  flush   peak
#   1 512 3 2      7/48        34.03   34.22   1.069    24.2   44.7 %  89.5 %
#   1 512 3 2      8/128       34.03   34.22   1.069    24.2   94.4 %  96.3 %
#   1 512 3 2      8/32, +5 %  34.03   35.75   1.117    25.2   74.6 %  89.5 %
#   1 512 3 2      7/48, +10 % 34.03   37.44   1.170    26.4   40.9 %  89.5 %
#   1 512 3 2      7/96        34.03   34.22   1.069    24.2   23.4 %  89.5 %
#   1 512 3 2      8/48        34.03   34.22   1.069    24.2   51.1 %  89.5 %
#   2 512 3 2      7/48        68.06   68.41   2.138    25.7   44.8 %  90.0 %
#   2 512 3 2      8/120       68.06   68.41   2.138    25.7   91.7 %  96.8 %
#   2 512 3 2      7/48, +10 % 68.06   74.88   2.340    28.1   40.9 %  90.0 %
#   2 512 3 2      8/48        68.06   68.41   2.138    25.7   51.2 %  90.0 %
#   3 512 3 2      7/48        102.10  102.62  3.207    33.0   44.8 %  90.1 %
#   3 512 3 2      8/120       102.10  102.62  3.207    33.0   96.2 %  99.9 %
#   3 512 3 2      8/48        102.10  102.62  3.207    33.0   51.2 %  90.1 %
#   4 512 3 2      7/48        136.13  136.81  4.275    41.0   44.8 %  90.2 %
#   4 512 3 2      8/120       136.13  136.81  4.275    41.0   90.8 %  97.6 %
#   4 512 3 2      8/48        136.13  136.81  4.275    41.0   51.2 %  90.1 %
#   4 1024 4 2     7/48        268.26  269.62  4.213    40.4   46.5 %  90.3 %
#   4 1024 4 2     8/120       268.26  269.62  4.213    40.4   90.8 %  99.5 %
#   4 1024 4 2     8/48        268.26  269.62  4.213    40.4   53.2 %  90.3 %
#
# Runs of 8 every 128 sit at the same columns in both flushed rows, where K
# at two heads is 9.6 (20.5 cycles), so the spread cases of several heads use
# runs every 120. Where K for a repeated burst is lower (two and four heads),
# the rows below a run also keep its columns clear of spread echoes.
#
# The e11 and e13 rows put 11 or 13 valid echoes into each run of 8, at K x P
# of three and four heads (33 of 33.0 and 39 of 41.0 cycles), with spread
# echoes at 60 % of the budget between the runs, on every head at once.
CASES = [
    Case("flush_bursts_48_16"),
    Case("flush_bursts_48_28", first=28),
    Case("flush_bursts_48_40", first=40),
    Case("flush_bursts_48_stagger", stagger=True),
    Case("flush_bursts_120_16", run=8, period=120, spread=0.8),
    Case("flush_bursts_120_40", run=8, period=120, first=40, spread=0.8),
    Case("flush_bursts_128_16", run=8, period=128, spread=0.8),
    Case("flush_bursts_128_40", run=8, period=128, first=40, spread=0.8),
    Case("flush_bursts_32_16", run=8, period=32, factor=1.05),
    Case("flush_bursts_slow", factor=1.10),
    Case("flush_bursts_96_16", period=96),
    Case("flush_bursts_48_16_eight", run=8),
    Case("flush_bursts_e11_28", run=8, period=120, first=28, spread=0.6,
         counts=(1, 2, 1, 2, 1, 2, 1, 1)),
    Case("flush_bursts_e11_40", run=8, period=120, first=40, spread=0.6,
         counts=(1, 2, 1, 2, 1, 2, 1, 1)),
    Case("flush_bursts_e13_28", run=8, period=120, first=28, spread=0.6,
         counts=(2, 2, 2, 1, 2, 2, 1, 1)),
    Case("flush_bursts_e13_40", run=8, period=120, first=40, spread=0.6,
         counts=(2, 2, 2, 1, 2, 2, 1, 1)),
]


def wide_cols(build):
    return build.max_cols


def narrow_interval(build, case):
    return case.factor * rule_bound(build, wide_cols(build), NARROW_COLS)


def release_interval(build, case):
    """Cycles between two flushed centers of one head."""
    return narrow_interval(build, case) * NARROW_COLS / wide_cols(build)


def first_run(build, case, head):
    if not case.stagger or build.num_heads == 1:
        return case.first
    return case.first + round(24 * head / (build.num_heads - 1))


def spread_density(build, case):
    """Valid echoes per flushed center that take case.spread of the budget
    with every head at the same density."""
    return case.spread * ENGINE_LIMIT * release_interval(build, case) \
        / (build.phases * build.num_heads)


def run_starts(build, case, head):
    length = build.radius * wide_cols(build)
    return list(range(first_run(build, case, head), length - case.run + 1,
                      case.period))


def flushed_counts(build, case, rng, head):
    """Valid echoes of every flushed pixel in raster order."""
    cols = wide_cols(build)
    length = build.radius * cols
    counts = [0] * length
    in_run = [False] * length
    for start in run_starts(build, case, head):
        for place, count in zip(range(start, start + case.run),
                                case.run_counts()):
            counts[place] = count
            in_run[place] = True
    if case.spread:
        free = [place for place in range(length) if not in_run[place]]
        spread = even_counts(len(free), spread_density(build, case),
                             rng.random())
        for place, count in zip(free, spread):
            counts[place] = count

        # Where the burst limit is lower for a repeated burst, the rows below
        # a run keep its columns clear so that the one-row limit holds.
        if K_REPEATED[build.num_heads] < K_ONE_ROW[build.num_heads]:
            for start in run_starts(build, case, head):
                for place in range(start, start + case.run):
                    row, col = divmod(place, cols)
                    for below in range(row + 1, build.radius):
                        for near in range(max(col - REPEAT_GUARD, 0),
                                          min(col + REPEAT_GUARD + 1, cols)):
                            if not in_run[below * cols + near]:
                                counts[below * cols + near] = 0
    return counts


def wide_grid(build, case, rng, head):
    cols = wide_cols(build)
    dense_rows = WIDE_ROWS - build.radius
    grid = frame_grid(build, rng, dense_rows, cols,
                      [dense_density(build)] * dense_rows,
                      ["even"] * dense_rows)
    aggressor_range = rng.randint(900, 6000)
    counts = flushed_counts(build, case, rng, head)
    for row in range(build.radius):
        grid.append([burst_pixel(rng, aggressor_range, count) if count
                     else [PLACEHOLDER]
                     for count in counts[row * cols:(row + 1) * cols]])
    return grid


def narrow_grid(build, rng):
    densities = [SLOW_DENSITY] * build.radius + \
        [dense_density(build)] * (NARROW_ROWS - build.radius)
    return frame_grid(build, rng, NARROW_ROWS, NARROW_COLS, densities,
                      ["even"] * NARROW_ROWS)


def check_case(build, case):
    if wide_cols(build) <= NARROW_COLS * (build.radius * NARROW_COLS - 1):
        raise SceneError("the second bound does not apply at this width")
    interval = narrow_interval(build, case)
    if interval < rule_bound(build, wide_cols(build), NARROW_COLS):
        raise SceneError("the narrow frame's first rows break the rule")
    release = release_interval(build, case)
    if sum(case.run_counts()) * build.phases > \
            K_ONE_ROW[build.num_heads] * release:
        raise SceneError("a run exceeds the burst limit")
    if spread_density(build, case) >= 1:
        raise SceneError("the spread needs more than one echo a pixel")


def build_flush_bursts(name, build, seed, case):
    """Every head sends a wide frame at 2 x NUM_HEADS whose last R rows hold
    one beat per pixel, valid only in the runs and the spread, then, armed
    during it and starting one cycle after its last beat, a 16-column frame
    whose first R rows come at factor times the second bound and the rest
    at 2 x NUM_HEADS. Head h starts h cycles after head 0.
    """
    check_case(build, case)
    heads = tuple(range(build.num_heads))
    scene = SceneBuilder(name, build, seed, heads=heads)
    rng = scene.rng
    fast = 2 * build.num_heads
    narrow = Step(NARROW_COLS, NARROW_ROWS, narrow_interval(build, case),
                  fast, delay=1)
    wide_config = scene_config(WIDE_ROWS, wide_cols(build))
    narrow_config = scene_config(NARROW_ROWS, NARROW_COLS)
    for head in heads:
        scene.program(head, wide_config)
    for head in heads:
        scene.set_interval(head, fast)
        scene.delay_start(head, head)

    def frames(head):
        def after_row(row):
            if row == 1:
                scene.reconfigure(head, narrow_config, wide_config)

        yield from frame_steps(scene, head, wide_grid(build, case, rng, head),
                               after_row)
        yield from chain(scene, head, [narrow], [narrow_config],
                         lambda config: narrow_grid(build, rng))

    interleave(scene, {head: frames(head) for head in heads})
    return scene.finish()
