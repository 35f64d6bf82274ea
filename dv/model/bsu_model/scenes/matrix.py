"""Directed scenes for geometry changes without blanking, errors, enable, commits and resets."""

from ..config import MODE_FLAG, MODE_REMOVE
from ..fields import AMP_MAX, Echo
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


def heads_of(build):
    """Head under test and the head that streams beside it, if any."""
    return 0, (1 if build.num_heads > 1 else None)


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
