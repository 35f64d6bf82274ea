"""Narrower frames right behind a wide one whose last R rows carry echoes."""

import math
from dataclasses import dataclass

from ..fields import PLACEHOLDER
from ..scene import SceneError
from .builder import SceneBuilder, scene_config
from .burst_echoes import burst_pixel
from .fifo_rate import ENGINE_LIMIT
from .rate import Step, chain, frame_steps, interleave

WIDE_ROWS = 5
NARROW_ROWS = 7

# Engine share of every row that is not flushed, at 2 x NUM_HEADS
DENSE_LOAD = 0.81

# Echoes of a clustered flushed row come in runs of this many pixels
CLUSTER_PIXELS = 8


@dataclass(frozen=True)
class Case:
    """One wide-then-narrow pair.

    The last R rows of the wide frame carry density valid echoes per pixel,
    or, with share, that share of the engine budget once the narrow frame's
    first R rows come at factor times the rule's interval. A full case puts
    one echo in every flushed pixel, sends the flushed rows slower, and
    slows the narrow frame's first R rows until the flushed centers take
    the whole budget.
    """
    name: str
    cols: int = 16
    density: float = None
    share: float = None
    factor: float = 1.0
    pattern: str = "even"


CASES = [
    Case("flush_echoes", density=0.16),
    Case("flush_echoes_95", density=0.30),
    Case("flush_echoes_budget", share=0.95),
    Case("flush_echoes_cluster", share=0.95, pattern="cluster"),
    Case("flush_echoes_full", pattern="full"),
    Case("flush_echoes_slow", share=0.95, factor=1.1),
    Case("flush_echoes_200", cols=200, share=0.95),
    Case("flush_echoes_257", cols=257, share=0.95),
]


def rule_bound(build, previous_cols, cols):
    """Smallest average pixel interval of a narrower frame's first R rows
    when it starts right after the previous frame's last line."""
    heads = build.num_heads
    bound = heads * (2 + previous_cols / cols)
    row_pixels = build.radius * cols - 1
    if previous_cols > cols * row_pixels:
        bound = max(bound, heads * (1 + build.radius * previous_cols
                                    / row_pixels))
    return max(bound, 2 * heads)


def flush_share(build, previous_cols, cols, density, interval):
    """Engine share of the flushed centers of all heads together while the
    narrower frame's first R rows arrive."""
    centers = previous_cols / cols
    return build.num_heads * centers * density * build.phases / interval


def dense_density(build):
    """Valid echoes per pixel that give DENSE_LOAD with every head at
    2 x NUM_HEADS."""
    return DENSE_LOAD * 2 / build.phases


def wide_cols(build):
    return build.max_cols


def narrow_interval(build, case):
    previous = wide_cols(build)
    interval = case.factor * rule_bound(build, previous, case.cols)
    if case.pattern == "full":
        interval = max(interval, flush_share(build, previous, case.cols, 1,
                                             1) / ENGINE_LIMIT)
    return interval


def flushed_rows_interval(build, case):
    """Pixel interval of the wide frame's last R rows.

    One echo in every pixel at 2 x NUM_HEADS would need more than the
    engine budget over those rows by the general rule, although their
    centers only reach the engine in the flush, so a full case sends them
    slower.
    """
    fast = 2 * build.num_heads
    if case.pattern != "full":
        return fast
    return max(fast, math.ceil(build.num_heads * build.phases / ENGINE_LIMIT))


def flush_density(build, case):
    if case.pattern == "full":
        return 1.0
    if case.density is not None:
        return case.density
    unit = flush_share(build, wide_cols(build), case.cols, 1,
                       narrow_interval(build, case))
    return case.share * ENGINE_LIMIT / unit


def even_counts(count, density, phase):
    """Echoes per pixel, spread evenly at density from phase on."""
    return [math.floor((number + 1 + phase) * density)
            - math.floor((number + phase) * density)
            for number in range(count)]


def cluster_counts(count, density, most):
    """About the echoes of an even row, in runs of CLUSTER_PIXELS pixels of
    most echoes each, with the runs spread evenly along the row."""
    total = round(count * density)
    runs = math.ceil(total / (CLUSTER_PIXELS * most))
    if runs * CLUSTER_PIXELS > count:
        raise SceneError("the clusters do not fit in the row")
    counts = [0] * count
    for run in range(runs):
        first = run * count // runs
        for col in range(first, first + CLUSTER_PIXELS):
            counts[col] = min(most, total)
            total -= counts[col]
    return counts


def pixel_of(build, rng, aggressor_range, valid):
    """valid echoes, with a placeholder beat added to some pixels so that
    a pixel has one or two beats where it can."""
    echoes = burst_pixel(rng, aggressor_range, valid) if valid else []
    beats = max(1, valid)
    if beats < min(2, build.echoes) and rng.random() < 0.5:
        beats += 1
    while len(echoes) < beats:
        echoes.insert(rng.randint(0, len(echoes)), PLACEHOLDER)
    return echoes


def row_counts(build, rng, cols, density, pattern):
    if pattern == "cluster":
        # No more beats than cycles per pixel, so that the row keeps its
        # interval
        most = min(build.echoes, 2 * build.num_heads)
        return cluster_counts(cols, density, most)
    counts = even_counts(cols, density, rng.random())
    if max(counts) > build.echoes:
        raise SceneError(f"{density} echoes a pixel need more than ECHOES")
    return counts


def frame_grid(build, rng, rows, cols, densities, patterns):
    aggressor_range = rng.randint(900, 6000)
    grid = []
    for row in range(rows):
        counts = row_counts(build, rng, cols, densities[row], patterns[row])
        grid.append([pixel_of(build, rng, aggressor_range, count)
                     for count in counts])
    return grid


def wide_grid(build, rng, case):
    flushed = WIDE_ROWS - build.radius
    densities = [dense_density(build)] * flushed + \
        [flush_density(build, case)] * build.radius
    patterns = ["even"] * flushed + [case.pattern] * build.radius
    return frame_grid(build, rng, WIDE_ROWS, wide_cols(build), densities,
                      patterns)


def narrow_grid(build, rng, case):
    return frame_grid(build, rng, NARROW_ROWS, case.cols,
                      [dense_density(build)] * NARROW_ROWS,
                      ["even"] * NARROW_ROWS)


def check_case(build, case):
    fast = 2 * build.num_heads
    interval = narrow_interval(build, case)
    if interval < rule_bound(build, wide_cols(build), case.cols):
        raise SceneError("the narrow frame's first rows break the rule")
    share = flush_share(build, wide_cols(build), case.cols,
                        flush_density(build, case), interval)
    if share > ENGINE_LIMIT + 1e-9:
        raise SceneError(f"the flushed centers need {share:.1%} of the "
                         "engine")
    if build.num_heads * dense_density(build) * build.phases / fast > \
            ENGINE_LIMIT:
        raise SceneError("the unflushed rows exceed the engine budget")


def build_flush_echoes(name, build, seed, case):
    """Every head sends a wide frame at 2 x NUM_HEADS, then, armed during
    it and starting one cycle after its last beat, a narrow frame whose
    first R rows come at the rule's interval (or factor times it) and the
    rest at 2 x NUM_HEADS. Head h starts h cycles after head 0.
    """
    if wide_cols(build) <= case.cols:
        raise SceneError("the second frame is not narrower")
    check_case(build, case)
    heads = tuple(range(build.num_heads))
    scene = SceneBuilder(name, build, seed, heads=heads)
    rng = scene.rng
    fast = 2 * build.num_heads
    narrow = Step(case.cols, NARROW_ROWS, narrow_interval(build, case), fast,
                  delay=1)
    wide_config = scene_config(WIDE_ROWS, wide_cols(build))
    narrow_config = scene_config(NARROW_ROWS, case.cols)
    for head in heads:
        scene.program(head, wide_config)
    for head in heads:
        scene.set_interval(head, fast)
        scene.delay_start(head, head)

    def frames(head):
        def after_row(row):
            if row == 1:
                scene.reconfigure(head, narrow_config, wide_config)
            if row == WIDE_ROWS - build.radius - 1:
                scene.set_interval(head, flushed_rows_interval(build, case))

        yield from frame_steps(scene, head, wide_grid(build, rng, case),
                               after_row)
        yield from chain(scene, head, [narrow], [narrow_config],
                         lambda config: narrow_grid(build, rng, case))

    interleave(scene, {head: frames(head) for head in heads})
    return scene.finish()
