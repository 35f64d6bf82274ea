"""Scenes with several heads streaming at once."""

import math

from .. import regs
from ..build import PAGE_RECORDS, RESERVE_PAGES
from ..fields import LINE_END, PIXEL_END, RANGE_MAX, Echo
from ..scene import SceneError
from .builder import SceneBuilder, pixel_interval, scene_config
from .physical import physical_frame

# 512 x 128 pixels at 25 frames a second on a 96 MHz clock
REFERENCE_INTERVAL = 58.6
REFERENCE_ROWS = 128
REFERENCE_COLS = 512

# Far, weak echoes that fill pixels up to a fixed count. They sit past the
# range gate of every aggressor the physical frames draw, so they score as
# plain returns.
FILL_RANGE = 12000


def filled(pixel, col, count):
    """The pixel's nearest count echoes, topped up with far ones."""
    echoes = list(pixel[:count])
    for number in range(len(echoes), count):
        echoes.append(Echo(range=min(RANGE_MAX, FILL_RANGE + 4 * col + number),
                           amp=60, width=3))
    return echoes


def exact_echoes(grid, count):
    return [[filled(pixel, col, count) for col, pixel in enumerate(line)]
            for line in grid]


def mixed_echoes(grid, many):
    """One echo per pixel, or many where the pixel has more than one."""
    return [[filled(pixel, col, many if len(pixel) > 1 else 1)
             for col, pixel in enumerate(line)] for line in grid]


def reference_config(build):
    return scene_config(REFERENCE_ROWS, min(REFERENCE_COLS, build.max_cols))


def head_room(build):
    """Records a head can hold in its reserve and pool share."""
    share = build.pool_pages // build.num_heads
    return (RESERVE_PAGES + share) * PAGE_RECORDS


def build_isolation(name, build, seed):
    """Head 0 overruns a throttled egress while head 1 must lose nothing.

    Both heads run at the reference rate, head 0 with three echoes per
    pixel and head 1 with one, under equal weights and pool shares. The
    egress takes a record on 5 % of cycles, which serves head 1 in full
    but leaves head 0 short.
    """
    if build.num_heads < 2 or build.echoes < 3:
        raise SceneError("this scene needs NUM_HEADS of 2 and ECHOES of 3 "
                         "or more")
    scene = SceneBuilder(name, build, seed, heads=(0, 1),
                         interval=REFERENCE_INTERVAL)
    scene.sink = f"random 5 {seed}"
    scene.drops = True
    scene.lossless_heads = (1,)
    config = reference_config(build)

    share = build.pool_pages // build.num_heads
    for head in (0, 1):
        scene.write(regs.head_address(head, regs.SCHED_WEIGHT), 1)
        scene.write(regs.head_address(head, regs.EGRESS_WEIGHT), 1)
        scene.write(regs.head_address(head, regs.POOL_SHARE), share)
        scene.program(head, config)

    # The first R lines of the next frame complete no window, so they add
    # no records but let the flush of the first frame meet new input.
    for head, count in ((0, 3), (1, 1)):
        grid = exact_echoes(physical_frame(scene.rng, build, config)[0],
                            count)
        scene.frame(head, grid)
        scene.frame(head, grid, rows=build.radius)
    return scene.finish()


def build_latency_in_phase(name, build, seed):
    """Every head at the reference rate with full pixels, all in phase.

    All heads share one geometry and beat timing, so their windows complete
    in the same cycles and the engine sees its worst contention.
    """
    heads = tuple(range(build.num_heads))
    interval = max(REFERENCE_INTERVAL, pixel_interval(build, len(heads)))
    scene = SceneBuilder(name, build, seed, heads=heads, interval=interval)
    scene.latency = True
    config = reference_config(build)
    for head in heads:
        scene.program(head, config)
    for head in heads:
        grid = physical_frame(scene.rng, build, config)[0]
        scene.frame(head, exact_echoes(grid, build.echoes))
    return scene.finish()


# Per head: pixel interval in reference intervals, rows, columns, frames,
# delay of the first frame start, line blanking and frame blanking
RATES = [
    (1.0, 16, 512, 2, 0, 0, 0),
    (1.65, 20, 200, 3, 11000, 0, 3000),
    (2.6, 24, 96, 3, 23000, 300, 0),
    (4.0, 30, 48, 3, 5000, 40, 20000),
]


def build_multi_rate(name, build, seed):
    """Heads at different rates, one at the reference rate, starts apart."""
    if build.num_heads < 2:
        raise SceneError("this scene needs NUM_HEADS of 2 or more")
    heads = tuple(range(build.num_heads))
    scene = SceneBuilder(name, build, seed, heads=heads)
    rng = scene.rng
    configs = []
    for head in heads:
        _, rows, cols, _, _, _, _ = RATES[head]
        configs.append(scene_config(rows, min(cols, build.max_cols)))
        scene.program(head, configs[head])
    for head in heads:
        factor, _, _, frames, delay, line_blank, frame_blank = RATES[head]
        scene.set_interval(head, max(factor * REFERENCE_INTERVAL,
                                     pixel_interval(build, len(heads))))
        scene.delay_start(head, delay)
        for _ in range(frames):
            grid = physical_frame(rng, build, configs[head])[0]
            scene.frame(head, grid, line_blank=line_blank,
                        frame_blank=frame_blank)
    return scene.finish()


def build_latency_slow_head(name, build, seed):
    """Latency target on a head at half the reference rate.

    A center can only be scored once pixel (r + R, c + R) has arrived, so
    its latency is at least two line times plus R pixel intervals. Head 1
    runs at twice the reference interval, where that alone exceeds the
    160-cycle allowance. Head 0 runs at the reference rate for contrast.
    """
    if build.num_heads < 2:
        raise SceneError("this scene needs NUM_HEADS of 2 or more")
    scene = SceneBuilder(name, build, seed, heads=(0, 1),
                         interval=REFERENCE_INTERVAL)
    scene.latency = True
    shapes = [(8, min(REFERENCE_COLS, build.max_cols)), (16, 128)]
    configs = [scene_config(*shape) for shape in shapes]
    for head in (0, 1):
        scene.program(head, configs[head])
    scene.set_interval(1, 2 * REFERENCE_INTERVAL)
    for head in (0, 1):
        grid = physical_frame(scene.rng, build, configs[head])[0]
        scene.frame(head, grid)
    return scene.finish()


def build_stall_frame(name, build, seed):
    """Egress held off while every head sends a frame, then released.

    Even heads send more records than their room holds and drop, odd heads
    fit and must lose nothing. A second frame follows on every head once
    the egress runs again.
    """
    if build.num_heads < 2:
        raise SceneError("this scene needs NUM_HEADS of 2 or more")
    heads = tuple(range(build.num_heads))
    scene = SceneBuilder(name, build, seed, heads=heads)
    rng = scene.rng
    scene.drops = True
    scene.lossless_heads = heads[1::2]

    room = head_room(build)
    configs = []
    for head in heads:
        if head % 2:
            cols = 16
            rows = min(16, room // (build.echoes * cols))
        else:
            rows, cols = 24, 32
        configs.append(scene_config(rows, cols))
        scene.program(head, configs[head])
    start = scene.streams[0].no_frame_start_before

    for head in heads:
        grid = physical_frame(rng, build, configs[head])[0]
        if head % 2 == 0:
            grid = exact_echoes(grid, build.echoes)
        scene.frame(head, grid)

    # Release once the flush of every first frame has passed admission.
    last = max(scene.streams[head].last for head in heads)
    line = max(config.cols for config in configs) * scene.interval
    release = last + math.ceil((build.radius + 1) * line) + 400
    scene.sink = f"stall {start} {release}"
    scene.hold_frames_until(release)
    for head in heads:
        scene.frame(head, physical_frame(rng, build, configs[head])[0])
    return scene.finish()


R1_SHAPES = [(24, 48), (20, 64), (16, 40), (28, 32)]


def build_r1_mixed(name, build, seed, sink_percent=None):
    """One- and three-echo pixels on every head of a 3 x 3 build.

    With a throttled egress the pixel interval is stretched so that even
    full pixels on every head stay under the sink's share of cycles.
    """
    if build.radius != 1 or build.echoes < 3:
        raise SceneError("this scene needs KERNEL_RADIUS 1 and ECHOES of 3 "
                         "or more")
    heads = tuple(range(build.num_heads))
    interval = pixel_interval(build, len(heads))
    if sink_percent is not None:
        demand = 3 * len(heads) * 100 / (0.8 * sink_percent)
        interval = max(interval, math.ceil(demand))
    scene = SceneBuilder(name, build, seed, heads=heads, interval=interval)
    rng = scene.rng
    if sink_percent is None:
        scene.latency = True
    else:
        scene.sink = f"random {sink_percent} {seed}"

    configs = []
    for head in heads:
        rows, cols = R1_SHAPES[head]
        configs.append(scene_config(rows, cols))
        scene.program(head, configs[head])
    for head in heads:
        scene.delay_start(head, 997 * head)
        for _ in range(2):
            grid = physical_frame(rng, build, configs[head])[0]
            scene.frame(head, mixed_echoes(grid, 3),
                        line_blank=rng.choice([0, 5, 30]))
    return scene.finish()


# Pixels per burst, rows and columns of the wait-bound scene
BURST = 8
BOUND_ROWS = 16
BOUND_COLS = 64

# Cycles by which the leading head's burst is ahead of the others, in turn
BOUND_LEADS = tuple(range(8, 17))


def build_final_bound(name, build, seed):
    """Bursts on every head, one head a little ahead of the others.

    Each head sends its pixels in bursts of eight at 2 x NUM_HEADS cycles
    (or a beat per cycle where that is slower), which the pixel FIFO
    absorbs, and idles between bursts to keep the reference rate on
    average. In each burst one head leads by 8 to 16 cycles and the others
    start together. While the engine works on the leader's center, the
    windows of the others complete and their finals queue up, so the last
    one that the round-robin serves waits close to its bound. The leader and
    its lead change from burst to burst.
    """
    heads = tuple(range(build.num_heads))
    average = max(REFERENCE_INTERVAL, pixel_interval(build, len(heads)))
    fast = max(2 * build.num_heads, build.echoes)
    scene = SceneBuilder(name, build, seed, heads=heads, interval=fast)
    config = scene_config(BOUND_ROWS, min(BOUND_COLS, build.max_cols))
    for head in heads:
        scene.program(head, config)
    grids = [exact_echoes(physical_frame(scene.rng, build, config)[0],
                          build.echoes) for _ in heads]

    start = max(stream.no_frame_start_before for stream in scene.streams)
    pixels = [(row, col) for row in range(config.rows)
              for col in range(config.cols)]
    for number, first in enumerate(range(0, len(pixels), BURST)):
        leader = number % len(heads)
        lead = BOUND_LEADS[number // len(heads) % len(BOUND_LEADS)]
        for head in heads:
            stream = scene.streams[head]
            begin = start + number * BURST * average
            if head != leader:
                begin += lead
            stream.next_pixel = max(stream.next_pixel, begin)
            for row, col in pixels[first:first + BURST]:
                tuser = PIXEL_END | (LINE_END if col == config.cols - 1
                                     else 0)
                scene.pixel(head, grids[head][row][col], tuser,
                            frame_start=(row, col) == (0, 0))
    return scene.finish()
