"""Frames of changing width back to back, inside the flush rate rule and at its edges."""

import math
from dataclasses import dataclass

from .. import regs
from ..build import MIN_COLS
from ..fields import LINE_END, PIXEL_END
from ..scene import SceneError
from .builder import SceneBuilder, scene_config
from .matrix import config_for, fastest_interval, heads_of, sparse_frame
from .multihead import REFERENCE_INTERVAL, exact_echoes
from .physical import physical_frame

# Background heads: pixel interval in units of NUM_HEADS, first frame start
# and the frame shapes they cycle through
BACKGROUND = [
    (3.75, 0, [(6, 48), (5, 20), (7, 33)]),
    (5.5, 777, [(5, 40), (8, 24)]),
    (9.25, 1501, [(7, 64), (6, 16), (5, 30)]),
]
BACKGROUND_BLANK = 300

# Ratios of the width change in the row R placement scene, as (old, new)
ROW_R_WIDTHS = [(128, 50), (160, 20), (512, 16)]

ISOLATION_ROWS = 16

# One scene of every row R gap at the amended rule takes minutes to
# generate, so it is cut into this many scenes
ROW_R_PARTS = 8


def rule_interval(build, previous_cols, cols, spare=False):
    """Smallest integer pixel interval at which a frame's first R rows keep
    up with the previous frame's flush when no blanking comes between.

    With spare it is the amended rule, which leaves one line-store slot a
    pixel free and binds only narrower frames. Without it we keep the first
    form of the rule, for the scenes that sit at its edge. With spare set to
    "full" the rule also takes its second bound, which binds where row R - 1
    has too few pixels to carry the spare slots.
    """
    heads = build.num_heads
    if not spare:
        return max(fastest_interval(build),
                   -(-heads * (previous_cols + cols) // cols))
    if cols >= previous_cols:
        return fastest_interval(build)
    interval = -(-heads * (previous_cols + 2 * cols) // cols)
    row_pixels = build.radius * cols - 1
    if spare == "full" and previous_cols > cols * row_pixels:
        interval = max(interval, -(-heads * (row_pixels + build.radius * previous_cols)
                                   // row_pixels))
    return max(fastest_interval(build), interval)


def inside_rule(build, previous_cols, cols, interval, blank, line_time,
                spare=False):
    return (interval >= rule_interval(build, previous_cols, cols, spare)
            or blank >= build.radius * line_time)


def narrow_widths(build):
    """Widths about 2.5, 8 and 32 times narrower than the widest frame."""
    widest = build.max_cols
    return [round(widest / 2.56), widest // 8, max(MIN_COLS, widest // 32)]


@dataclass
class Step:
    """One frame of a head's chain.

    delay counts cycles from the previous frame's last beat to this frame
    start, so 1 is no blanking at all. first is the pixel interval of rows
    below R and rest that of the others. gap, when given, places row R that
    many cycles after the last beat of row R - 1. A frame with sent rows
    stops there and stays open.
    """
    cols: int
    rows: int
    first: float
    rest: float
    delay: int = 1
    gap: int = None
    sent: int = None

    def line_time(self):
        return math.ceil(self.cols * self.rest)


def line_time_blank(build, step, lines):
    """Frame-start delay of lines of step's line time."""
    return math.ceil(lines * step.line_time())


def check_chain(build, steps, spare=False):
    for previous, step in zip(steps, steps[1:]):
        if min(step.first, step.rest) < fastest_interval(build):
            raise SceneError("a head runs faster than 2 x NUM_HEADS")
        if not inside_rule(build, previous.cols, step.cols, step.first,
                           step.delay, previous.line_time(), spare):
            raise SceneError(f"{previous.cols} to {step.cols} columns at "
                             f"{step.first} cycles a pixel after "
                             f"{step.delay} cycles is outside the rule")


def frame_steps(scene, head, grid, after_row, rows=None):
    """A frame pixel by pixel, yielding after each one."""
    cols = len(grid[0])
    for row in range(len(grid) if rows is None else rows):
        for col in range(cols):
            tuser = PIXEL_END | (LINE_END if col == cols - 1 else 0)
            scene.pixel(head, grid[row][col], tuser,
                        frame_start=row == 0 and col == 0)
            yield
        after_row(row)
    scene.frame_numbers[head] += 1


def chain(scene, head, steps, configs, grid_of):
    """The head's frames in order, each armed during the one before.

    configs holds one more set than steps when the last frame arms the
    first set of a chain that follows.
    """
    build = scene.build
    stream = scene.streams[head]
    for number, step in enumerate(steps):
        scene.set_interval(head, step.first)
        planned = None
        if stream.last >= 0:
            planned = stream.last + step.delay
            stream.next_pixel = planned
        current = configs[number]
        following = configs[number + 1] if number + 1 < len(configs) \
            else None

        def after_row(row, step=step, current=current, following=following):
            if row == 1 and following is not None:
                scene.reconfigure(head, following, current)
            if row == build.radius - 1:
                scene.set_interval(head, step.rest)
                if step.gap is not None:
                    stream.next_pixel = stream.last + step.gap

        first_beat = len(stream.beats)
        yield from frame_steps(scene, head, grid_of(current), after_row,
                               step.sent)
        start = stream.last - sum(beat.gap + 1
                                  for beat in stream.beats[first_beat + 1:])
        if planned is not None and start != planned:
            raise SceneError(f"head {head} frame {number} starts at {start}, "
                             f"not at {planned}")


def background(scene, head, index, running, grid_of, spare=False):
    """Frames of a few shapes at the head's own rate until running() fails.

    A narrower frame that the rate cannot carry waits R line times.
    """
    build = scene.build
    stream = scene.streams[head]
    factor, phase, shapes = BACKGROUND[index % len(BACKGROUND)]
    interval = factor * build.num_heads
    configs = [scene_config(*shape) for shape in shapes]
    scene.set_interval(head, interval)
    scene.delay_start(head, phase)
    number = 0
    while running():
        current = configs[number % len(configs)]
        following = configs[(number + 1) % len(configs)]
        if number:
            previous = configs[(number - 1) % len(configs)]
            line_time = math.ceil(previous.cols * interval)
            blank = scene.rng.randint(0, BACKGROUND_BLANK)
            if not inside_rule(build, previous.cols, current.cols, interval,
                               blank, line_time, spare):
                blank = build.radius * line_time
            stream.next_pixel = stream.last + 1 + blank

        def after_row(row, current=current, following=following):
            if row == 1 and following != current:
                scene.reconfigure(head, following, current)

        yield from frame_steps(scene, head, grid_of(current), after_row)
        number += 1


def interleave(scene, generators):
    """Advances whichever head is furthest behind, so that register writes
    come in time order across heads."""
    streams = scene.streams
    active = dict(generators)
    while active:
        head = min(active, key=lambda h: (streams[h].last, h))
        try:
            next(active[head])
        except StopIteration:
            del active[head]


class Rate:
    """Scene builder for the head under test, with every other head
    streaming beside it."""

    def __init__(self, name, build, seed, heads=None, spare=False):
        if heads is None:
            test, _ = heads_of(build, seed)
            heads = (test,) + tuple(head for head in range(build.num_heads)
                                    if head != test)
        self.build = build
        self.heads = heads
        self.spare = spare
        self.scene = SceneBuilder(name, build, seed, heads=heads)
        self.rng = self.scene.rng
        self.steps = {}
        self.configs = {}

    def grid(self, config):
        return sparse_frame(self.build, config, self.rng)

    def plan(self, head, steps):
        check_chain(self.build, steps, self.spare)
        self.configs[head] = [config_for((step.rows, step.cols), self.rng)
                              for step in steps]
        self.steps[head] = steps

    def program(self):
        others = [head for head in self.heads if head not in self.steps]
        for index, head in enumerate(others):
            shape = BACKGROUND[index % len(BACKGROUND)][2][0]
            self.scene.program(head, scene_config(*shape))
        for head in self.steps:
            self.scene.program(head, self.configs[head][0])
        return others

    def finish(self):
        scene = self.scene
        others = self.program()
        chains = {head: chain(scene, head, steps, self.configs[head],
                              self.grid)
                  for head, steps in self.steps.items()}
        done = set()

        def running():
            return len(done) < len(chains)

        def tracked(head, generator):
            yield from generator
            done.add(head)

        generators = {head: tracked(head, generator)
                      for head, generator in chains.items()}
        for index, head in enumerate(others):
            generators[head] = background(scene, head, index, running,
                                          self.grid, self.spare)
        interleave(scene, generators)
        return scene.finish()


def rows_for(build, rng):
    return rng.randint(build.min_rows, build.min_rows + 2)


def build_rate_narrower(name, build, seed, spare=False):
    """Narrower frames with no blanking at the smallest interval the rule
    allows, each back to the widest frame at 2 x NUM_HEADS."""
    rate = Rate(name, build, seed, spare=spare)
    fast = fastest_interval(build)
    widest = build.max_cols
    steps = [Step(widest, rows_for(build, rate.rng), fast, fast)]
    for cols in narrow_widths(build):
        steps.append(Step(cols, rows_for(build, rate.rng),
                          rule_interval(build, widest, cols, spare), fast))
        steps.append(Step(widest, rows_for(build, rate.rng), fast, fast))
    rate.plan(rate.heads[0], steps[:-1])
    return rate.finish()


def build_rate_blanked(name, build, seed, spare=False):
    """Narrower frames at 2 x NUM_HEADS that start exactly R old line times
    after the last line, and frames at the rule's interval that start half
    a line time before the flush would end."""
    rate = Rate(name, build, seed, spare=spare)
    fast = fastest_interval(build)
    widest = build.max_cols
    wide = Step(widest, rows_for(build, rate.rng), fast, fast)
    steps = [wide]
    for cols in narrow_widths(build):
        steps.append(Step(cols, rows_for(build, rate.rng), fast, fast,
                          delay=line_time_blank(build, wide, build.radius)))
        steps.append(wide)
        steps.append(Step(cols, rows_for(build, rate.rng),
                          rule_interval(build, widest, cols, spare), fast,
                          delay=line_time_blank(build, wide,
                                                build.radius - 0.5)))
        steps.append(wide)
    rate.plan(rate.heads[0], steps)
    return rate.finish()


def build_rate_wider(name, build, seed):
    """Wider frames with no blanking at 2 x NUM_HEADS, then one jump from
    the narrowest to the widest after R line times."""
    rate = Rate(name, build, seed)
    fast = fastest_interval(build)
    widths = sorted(set(narrow_widths(build) + [MIN_COLS + 1]))
    widths += [build.max_cols]
    steps = [Step(cols, rows_for(build, rate.rng), fast, fast)
             for cols in widths]
    steps.append(Step(MIN_COLS, rows_for(build, rate.rng), fast, fast,
                      delay=line_time_blank(build, steps[-1],
                                            build.radius)))
    steps.append(Step(build.max_cols, rows_for(build, rate.rng), fast, fast))
    rate.plan(rate.heads[0], steps)
    return rate.finish()


def build_rate_equal(name, build, seed, spare=False):
    """Frames of one width with changing row counts and no blanking at
    2 x NUM_HEADS, which is the rule's edge for equal widths."""
    rate = Rate(name, build, seed, spare=spare)
    fast = fastest_interval(build)
    widest = build.max_cols
    narrow = narrow_widths(build)
    steps = []
    for cols in (narrow[1], narrow[0], widest):
        for _ in range(3):
            steps.append(Step(cols, rows_for(build, rate.rng), fast, fast))
    steps.append(Step(MIN_COLS, rows_for(build, rate.rng),
                      rule_interval(build, widest, MIN_COLS, spare), fast))
    for _ in range(2):
        steps.append(Step(MIN_COLS, rows_for(build, rate.rng), fast, fast))
    rate.plan(rate.heads[0], steps)
    return rate.finish()


def row_r_gaps(build, previous_cols, cols, early=False, spare=False):
    """Row R placements around the end of the last sweep, or right after
    row R - 1.

    At the rule's interval the last pixel of row R - 1 pays for the final
    previous_cols / cols sweep columns, which take one line-store slot
    each, so the sweep ends about that many slots after it. At the amended
    rule's interval the sweep should end with row R - 1, and we place row R
    at every cycle from the first after it to well past that point.
    """
    heads = build.num_heads
    ratio = previous_cols / cols
    if spare:
        return list(range(1, math.ceil((ratio + 3) * heads) + 1))
    if early:
        return sorted({1, 2, heads})
    low = max(1, math.floor((ratio - 1) * heads))
    high = math.ceil((ratio + 2) * heads)
    return list(range(low, high + 1))


def build_rate_row_r(name, build, seed, early=False, spare=False,
                     part=0, parts=1):
    """Row R of a narrower frame placed at every cycle around the last
    flush sweep column, or right after row R - 1, after first rows at the
    rule's interval. Each part takes every parts-th gap.
    """
    rate = Rate(name, build, seed, spare=spare)
    fast = fastest_interval(build)
    steps = []
    for previous_cols, cols in ROW_R_WIDTHS:
        previous_cols = min(previous_cols, build.max_cols)
        interval = rule_interval(build, previous_cols, cols, spare)
        gaps = row_r_gaps(build, previous_cols, cols, early, spare)
        for gap in gaps[part::parts]:
            steps.append(Step(previous_cols, build.min_rows, fast, fast))
            steps.append(Step(cols, build.min_rows + 1, interval, fast,
                              gap=gap))
    rate.plan(rate.heads[0], steps)
    return rate.finish()


def build_rate_all_heads(name, build, seed, spare=False):
    """Every head changes width in the same cycle with no blanking.

    The heads first go from the widest frame to a narrower one each, at its
    own rule interval, then all follow one chain a cycle apart.
    """
    heads = tuple(range(build.num_heads))
    rate = Rate(name, build, seed, heads=heads, spare=spare)
    fast = fastest_interval(build)
    widest = build.max_cols
    narrow = narrow_widths(build) + [widest // 2]
    rows = build.min_rows + 1
    shared = []
    for cols in narrow[:3]:
        shared.append(Step(cols, rows,
                           rule_interval(build, widest, cols, spare), fast))
        shared.append(Step(widest, rows, fast, fast))
    for head in heads:
        cols = narrow[head]
        rate.plan(head, [Step(widest, rows, fast, fast),
                         Step(cols, rows,
                              rule_interval(build, widest, cols, spare),
                              fast),
                         Step(widest, rows, fast, fast),
                         Step(widest, rows, fast, fast)] + shared)
    scene = rate.scene
    rate.program()

    # A frame ends with the last beat of its last pixel, so that pixel has
    # one beat on every head to keep the heads in step
    def grid_of(config):
        grid = rate.grid(config)
        grid[-1][-1] = grid[-1][-1][:1]
        return grid

    # The shared chain starts at a common cycle plus the head number, once
    # every head has waited out the flush of its third frame
    interleave(scene, {head: chain(scene, head, rate.steps[head][:3],
                                   rate.configs[head][:4], grid_of)
                       for head in heads})
    common = max(scene.streams[head].last for head in heads) + \
        line_time_blank(build, Step(widest, rows, fast, fast), build.radius)
    for head in heads:
        rate.steps[head][3].delay = common + head - scene.streams[head].last
    interleave(scene, {head: chain(scene, head, rate.steps[head][3:],
                                   rate.configs[head][3:], grid_of)
                       for head in heads})
    return scene.finish()


def isolation_spare_steps(build):
    """The narrowest frame slows its first R rows to the amended rule
    where the reference rate is too fast for it."""
    widest = build.max_cols
    narrowest = narrow_widths(build)[2]
    first = max(REFERENCE_INTERVAL,
                rule_interval(build, widest, narrowest, spare=True))
    return [Step(widest, build.min_rows, REFERENCE_INTERVAL,
                 REFERENCE_INTERVAL),
            Step(narrowest, ISOLATION_ROWS, first, REFERENCE_INTERVAL),
            Step(widest, ISOLATION_ROWS, REFERENCE_INTERVAL,
                 REFERENCE_INTERVAL, sent=build.radius)]


def build_rate_isolation(name, build, seed, spare=False):
    """Head 0 overruns a throttled egress while head 1 must lose nothing,
    and both change width between frames.

    Both heads run at the reference rate under equal weights and pool
    shares, head 0 with three echoes per pixel and head 1 with one. The
    egress takes a record on 5 % of cycles. Each head goes from the widest
    frame to one 2.56 times narrower and back, with no blanking, and the
    last frame stops after R rows so that its flush meets new input. With
    spare, a short widest frame and a 32 times narrower one come before
    that last frame.
    """
    if build.num_heads < 2 or build.echoes < 3:
        raise SceneError("this scene needs NUM_HEADS of 2 and ECHOES of 3 "
                         "or more")
    heads = (0, 1)
    scene = SceneBuilder(name, build, seed, heads=heads,
                         interval=REFERENCE_INTERVAL)
    scene.sink = f"random 5 {seed}"
    scene.drops = True
    scene.lossless_heads = (1,)
    widest = build.max_cols
    narrow = narrow_widths(build)[0]
    steps = [Step(widest, ISOLATION_ROWS, REFERENCE_INTERVAL,
                  REFERENCE_INTERVAL),
             Step(narrow, ISOLATION_ROWS, REFERENCE_INTERVAL,
                  REFERENCE_INTERVAL),
             Step(widest, ISOLATION_ROWS, REFERENCE_INTERVAL,
                  REFERENCE_INTERVAL, sent=build.radius)]
    if spare:
        steps[2:] = isolation_spare_steps(build)
    check_chain(build, steps, spare)
    configs = [scene_config(step.rows, step.cols) for step in steps]

    share = build.pool_pages // build.num_heads
    for head in heads:
        scene.write(regs.head_address(head, regs.SCHED_WEIGHT), 1)
        scene.write(regs.head_address(head, regs.EGRESS_WEIGHT), 1)
        scene.write(regs.head_address(head, regs.POOL_SHARE), share)
        scene.program(head, configs[0])

    def grid_of(count):
        return lambda config: exact_echoes(
            physical_frame(scene.rng, build, config)[0], count)

    interleave(scene, {0: chain(scene, 0, steps, configs, grid_of(3)),
                       1: chain(scene, 1, steps, configs, grid_of(1))})
    return scene.finish()
