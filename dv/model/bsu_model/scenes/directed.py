"""Directed scenes for the corner cases of the requirements and review."""

from .. import regs
from ..arith import flare, summarize
from ..config import MODE_FLAG, MODE_OFF, MODE_REMOVE
from ..fields import (AMP_MAX, FRAME_START, LINE_END, PIXEL_END, PLACEHOLDER,
                      Echo)
from ..scene import SceneError
from .builder import SceneBuilder, pixel_interval, scene_config
from .physical import physical_frame


def empty_grid(rows, cols):
    return [[[] for _ in range(cols)] for _ in range(rows)]


def flare_at(build, config, grid, row, col, range_bin):
    neighbours = []
    for entry, dy, dx in build.kernel_entries:
        r, c = row + dy, col + dx
        if 0 <= r < config.rows and 0 <= c < config.cols:
            aggressor = summarize(grid[r][c], config)
            if aggressor is not None:
                neighbours.append((entry, aggressor))
    return flare(range_bin, neighbours, config)


def boundary_amp(flare_sum, config):
    """Largest amplitude that is still a ghost against this flare."""
    return min(AMP_MAX, flare_sum * config.margin >> 20)


def pileup(range_bin, width=28):
    return Echo(range=range_bin, amp=AMP_MAX, width=width, pileup=1)


def threshold(range_bin, width=26, amp=1010):
    return Echo(range=range_bin, amp=amp, width=width)


def true_echo(range_bin, amp=300):
    return Echo(range=range_bin, amp=amp, width=8)


def add_victims(build, config, grid, row, col, range_bin, rng):
    """Echoes around an aggressor on both sides of the ghost boundary."""
    kinds = ["half", "edge", "over", "other"]
    number = 0
    for entry, dy, dx in build.kernel_entries:
        r, c = row + dy, col + dx
        if not (0 <= r < config.rows and 0 <= c < config.cols):
            continue
        if grid[r][c] and summarize(grid[r][c], config) is not None:
            continue
        kind = kinds[number % len(kinds)]
        number += 1
        if kind == "other":
            grid[r][c].append(true_echo(range_bin + 2000 +
                                        rng.randint(0, 99)))
            continue
        victim_range = range_bin + rng.randint(-3, 3)
        edge = boundary_amp(flare_at(build, config, grid, r, c,
                                     victim_range), config)
        amp = {"half": edge // 2, "edge": edge, "over": edge + 1}[kind]
        grid[r][c].append(Echo(range=victim_range, amp=min(AMP_MAX, amp),
                               width=4))


def trim(grid, echoes):
    for line in grid:
        for col, pixel in enumerate(line):
            line[col] = sorted(pixel, key=lambda echo: echo.range)[:echoes]
    return grid


def build_corners(name, build, seed):
    scene = SceneBuilder(name, build, seed)
    scene.latency = True
    rows, cols = 8, 16
    config = scene_config(rows, cols)
    grid = empty_grid(rows, cols)
    corners = [(0, 0, 1000), (0, cols - 1, 3000), (rows - 1, 0, 5000),
               (rows - 1, cols - 1, 7000)]
    for number, (row, col, range_bin) in enumerate(corners):
        grid[row][col] = [pileup(range_bin) if number % 2 else
                          threshold(range_bin)]
    for row, col, range_bin in corners:
        add_victims(build, config, grid, row, col, range_bin, scene.rng)
    scene.program(0, config)
    scene.frame(0, trim(grid, build.echoes))
    return scene.finish()


def build_sat_second_echo(name, build, seed):
    if build.echoes < 2:
        raise SceneError("this scene needs ECHOES of 2 or more")
    scene = SceneBuilder(name, build, seed)
    scene.latency = True
    rows, cols = 8, 20
    config = scene_config(rows, cols)
    grid = empty_grid(rows, cols)

    # Lone aggressor: its own weaker echo sees no flare from itself.
    grid[2][3] = [pileup(2000), Echo(range=2002, amp=40, width=5)]

    # Two-pixel disk: each second echo is lit by the other pixel.
    grid[4][8] = [threshold(3000), Echo(range=3001, amp=20, width=4)]
    grid[4][9] = [threshold(3000, width=30), Echo(range=2999, amp=200,
                                                  width=6)]

    # Two saturated echoes of equal intensity: the earlier one wins, so only
    # the neighbour at its range is lit.
    grid[2][14] = [threshold(1500, width=24), threshold(4500, width=24)]
    grid[2][15] = [Echo(range=1502, amp=30, width=3),
                   Echo(range=4502, amp=30, width=3)]
    # Stronger second echo: the later beat wins.
    grid[5][14] = [threshold(1500, width=21), pileup(4500, width=29)]
    grid[5][15] = [Echo(range=1501, amp=30, width=3),
                   Echo(range=4501, amp=30, width=3)]

    for row, col in ((3, 3), (3, 8), (5, 9)):
        range_bin = 2000 if col == 3 else 3000
        edge = boundary_amp(flare_at(build, config, grid, row, col,
                                     range_bin), config)
        grid[row][col] = [Echo(range=range_bin, amp=edge, width=5)]
    scene.program(0, config)
    scene.frame(0, trim(grid, build.echoes))
    return scene.finish()


def build_two_ranges(name, build, seed):
    scene = SceneBuilder(name, build, seed)
    scene.latency = True
    rows, cols = 10, 20
    config = scene_config(rows, cols)
    gate = config.range_gate
    grid = empty_grid(rows, cols)
    near, far = 1500, 4000
    grid[4][7] = [pileup(near)]
    grid[4][8] = [threshold(far)]
    rng = scene.rng
    for row in range(2, 7):
        for col in range(5, 11):
            if grid[row][col]:
                continue
            choice = (row * 7 + col) % 5
            if choice == 0:
                ranges = [near + rng.randint(-2, 2)]
            elif choice == 1:
                ranges = [far + rng.randint(-2, 2)]
            elif choice == 2:
                ranges = [near + gate, far - gate - 1]
            elif choice == 3:
                ranges = [near - gate - 1, far + gate]
            else:
                ranges = [(near + far) // 2, near + 4 * (row + col)]
            for range_bin in ranges:
                edge = boundary_amp(flare_at(build, config, grid, row, col,
                                             range_bin), config)
                amp = edge if (row + col) % 2 else edge + 1
                grid[row][col].append(Echo(range=range_bin,
                                           amp=max(1, min(AMP_MAX, amp)),
                                           width=5))
    scene.program(0, config)
    scene.frame(0, trim(grid, build.echoes))
    return scene.finish()


def halo_frame(build, config, rng, last_all_ghosts=False, last_empty=False):
    """Small frame with a few aggressors and halo echoes around them."""
    rows, cols = config.rows, config.cols
    grid = empty_grid(rows, cols)
    aggressors = [(1, 2, 1200), (rows // 2, cols // 2, 2500),
                  (rows - 1, cols - 2, 3300)]
    for row, col, range_bin in aggressors:
        grid[row][col] = [pileup(range_bin)]
    for row, col, range_bin in aggressors:
        for entry, dy, dx in build.kernel_entries:
            r, c = row + dy, col + dx
            if not (0 <= r < rows and 0 <= c < cols) or grid[r][c]:
                continue
            if (r, c) == (rows - 1, cols - 1):
                continue
            victim_range = range_bin + rng.randint(-2, 2)
            edge = boundary_amp(flare_at(build, config, grid, r, c,
                                         victim_range), config)
            grid[r][c] = [Echo(range=victim_range,
                               amp=max(1, edge * rng.randint(3, 12) // 10),
                               width=4),
                          true_echo(range_bin + 1500)]
    last = []
    if last_all_ghosts:
        for offset in range(build.echoes):
            range_bin = 3300 + offset
            edge = boundary_amp(flare_at(build, config, grid, rows - 1,
                                         cols - 1, range_bin), config)
            last.append(Echo(range=range_bin, amp=edge // 2 + offset,
                             width=4))
    elif not last_empty:
        last = [true_echo(900)]
    grid[rows - 1][cols - 1] = last
    return trim(grid, build.echoes)


def build_modes(name, build, seed):
    """The same frame in off, flag and remove mode."""
    scene = SceneBuilder(name, build, seed)
    scene.latency = True
    config = scene_config(8, 16, mode=MODE_OFF)
    grid = halo_frame(build, config, scene.rng, last_all_ghosts=True)
    # A pixel whose last echo is a ghost and whose first is not.
    edge = boundary_amp(flare_at(build, config, grid, 1, 3, 1200), config)
    grid[1][3] = [true_echo(200, 700), Echo(range=1200, amp=edge, width=4)]
    grid = trim(grid, build.echoes)
    scene.program(0, config)
    previous = config
    for mode in (MODE_OFF, MODE_FLAG, MODE_REMOVE):
        current = previous.with_(mode=mode)
        if current != previous:
            scene.reconfigure(0, current, previous)
        scene.frame(0, grid, frame_blank=20)
        previous = current
    return scene.finish()


def build_empty_last(name, build, seed):
    """Frames whose last pixel gives no record, and an aborted frame."""
    scene = SceneBuilder(name, build, seed)
    rng = scene.rng
    config = scene_config(8, 16)
    scene.program(0, config)
    scene.frame(0, halo_frame(build, config, rng, last_empty=True))

    removing = config.with_(mode=MODE_REMOVE)
    scene.reconfigure(0, removing, config)
    scene.frame(0, halo_frame(build, removing, rng, last_all_ghosts=True))

    # Short line in row 4, then a full frame to end on.
    grid = halo_frame(build, removing, rng)
    scene.frame(0, grid, rows=4)
    scene.pixel(0, [], PIXEL_END | LINE_END)
    scene.idle(0, 50)
    scene.frame(0, halo_frame(build, removing, rng, last_empty=True))
    return scene.finish()


def build_reset(name, build, seed):
    """Reset in mid-frame, then a new set-up and traffic from cycle 0."""
    scene = SceneBuilder(name, build, seed)
    rng = scene.rng

    # A beat and an APB access in the first cycle out of reset. ENABLE is
    # still clear, so the beat is counted as discarded.
    def first_cycle():
        scene.beats(0, [(Echo(range=100, amp=50, width=3),
                         FRAME_START | PIXEL_END)])
        scene.read(regs.ID, cycle=0)
        scene.read(regs.head_address(0, regs.GEOMETRY), cycle=0)

    first_cycle()
    config = scene_config(8, 16)
    scene.program(0, config, cycle=40)
    scene.frame(0, halo_frame(build, config, rng))
    grid = halo_frame(build, config, rng)
    scene.frame(0, grid, rows=5)
    # Drivers drop the rest of this frame at the reset.
    scene.reset_at(scene.streams[0].last - 2 * scene.interval, length=5)

    first_cycle()
    config = scene_config(10, 20, mode=MODE_REMOVE, margin=0x14,
                          amp_sat=990)
    scene.program(0, config, cycle=40)
    for _ in range(2):
        scene.frame(0, halo_frame(build, config, rng), frame_blank=30)
    return scene.finish()


def build_errors(name, build, seed):
    """Each framing error, a disable in mid-frame and APB error responses.

    Error beats carry no echo, so every discarded beat is outside a frame
    and DISCARDED is exact.
    """
    scene = SceneBuilder(name, build, seed)
    rng = scene.rng
    head = 0
    config = scene_config(8, 16)
    cols = config.cols
    base = regs.head_address(head, 0)

    # Responses that change nothing
    scene.write(base + regs.GEOMETRY, 8 | 8 << 16)
    scene.write(base + regs.GEOMETRY, 16 | (2 * build.radius) << 16)
    scene.write(base + regs.MODE, 3)
    scene.write(base + regs.W_SHIFT, 14)
    scene.write(base + regs.SCHED_WEIGHT, 0)
    scene.write(regs.ID, 0)
    scene.write(base + regs.FRAME_COUNT, 0)
    scene.read(base + 0x3C)
    scene.read(0x010)
    scene.read(regs.head_address(build.num_heads, regs.CTRL))
    scene.read(base + regs.GEOMETRY)
    scene.read(base + regs.MODE)
    scene.read(base + regs.W_SHIFT)
    scene.read(regs.PARAMS)
    scene.program(head, config)

    def frame(**options):
        return halo_frame(build, config, rng, **options)

    def stray(count):
        for _ in range(count):
            scene.pixel(head, [Echo(range=rng.randint(0, 9000),
                                    amp=rng.randint(0, 500), width=3)])

    # Extra echo in row 3
    grid = frame()
    scene.frame(head, grid, rows=3)
    scene.beats(head, [(PLACEHOLDER, 0)] * (build.echoes + 1))
    stray(3)

    # Short line at column 5 of row 2
    scene.frame(head, frame(), rows=2)
    for col in range(5):
        scene.pixel(head, [true_echo(700 + col)])
    scene.pixel(head, [], PIXEL_END | LINE_END)
    stray(2)

    # Long line: no line end on the last column of row 3
    scene.frame(head, frame(), rows=3)
    for col in range(cols - 1):
        scene.pixel(head, [true_echo(800 + col)])
    scene.pixel(head, [])
    stray(2)

    # Truncated in row 4
    scene.frame(head, frame(), rows=4)
    for col in range(6):
        scene.pixel(head, [true_echo(900 + col)])

    # Complete frame, then frames truncated in rows 0, 1 and 2 while its
    # flush may still run
    scene.frame(head, frame())
    for rows in range(3):
        scene.frame(head, frame(), rows=rows)
        for col in range(3):
            scene.pixel(head, [true_echo(950 + col)],
                        frame_start=rows == 0 and col == 0)

    # Complete frame, then a long-frame beat and strays
    scene.frame(head, frame(), frame_blank=10)
    stray(4)

    # Disable in row 3; the rest of the frame is discarded
    scene.frame(head, frame(), rows=3)
    scene.set_enable(head, False)
    stray(5)
    scene.set_enable(head, True)
    scene.frame(head, frame(last_empty=True))
    scene.wait_irq()
    return scene.finish()


def build_reconfig(name, build, seed):
    """Geometry, thresholds and tables change between back-to-back frames."""
    scene = SceneBuilder(name, build, seed)
    rng = scene.rng
    head = 0
    shapes = [(8, 16), (12, 32), (build.min_rows, 16), (9, 24), (12, 32)]
    first = scene_config(*shapes[0])
    scene.program(head, first)
    current = first
    for number in range(len(shapes)):
        if number % 2:
            grid = physical_frame(rng, build, current)[0]
        else:
            grid = halo_frame(build, current, rng)
        if number + 1 < len(shapes):
            following = scene_config(*shapes[number + 1],
                                     amp_sat=rng.randint(950, 1010),
                                     width_sat=rng.randint(18, 24),
                                     mode=rng.choice([MODE_FLAG,
                                                      MODE_REMOVE]))
            following = following.with_(itable=tuple(
                min(4095, value + rng.randint(0, 200))
                for value in following.itable))

            def arm(row, following=following, previous=current):
                if row == 1:
                    scene.reconfigure(head, following, previous)

            scene.frame(head, grid, after_row=arm, tight=True)
            current = following
        else:
            scene.frame(head, grid, tight=True)

    # Shadow writes without ARM leave the next frame on the old set.
    unarmed = current.with_(mode=MODE_OFF, margin=0x30)
    scene.reconfigure(head, unarmed, current, arm=False)
    scene.frame(head, halo_frame(build, current, rng))
    return scene.finish()


def build_rows_mod(name, build, seed):
    """Row counts around a multiple of 2R, back to back."""
    scene = SceneBuilder(name, build, seed)
    rng = scene.rng
    head = 0
    shapes = [(125, 16), (126, 16), (127, 16), (128, 16)]
    current = scene_config(*shapes[0])
    scene.program(head, current)
    for number in range(len(shapes)):
        grid, labels = physical_frame(rng, build, current)
        if number + 1 < len(shapes):
            following = scene_config(*shapes[number + 1])

            def arm(row, following=following, previous=current):
                if row == 1:
                    scene.reconfigure(head, following, previous)

            scene.frame(head, grid, after_row=arm, labels=labels)
            current = following
        else:
            scene.frame(head, grid, labels=labels)
    return scene.finish()


def build_physical(name, build, seed, rows=16, cols=32, frames=2):
    scene = SceneBuilder(name, build, seed)
    scene.latency = True
    rng = scene.rng
    config = scene_config(rows, min(cols, build.max_cols))
    scene.program(0, config)
    for _ in range(frames):
        grid, labels = physical_frame(rng, build, config)
        scene.frame(0, grid, line_blank=lambda: rng.choice([0, 2, 10]),
                    frame_blank=rng.randint(0, 60), labels=labels)
    return scene.finish()


def build_full_rate(name, build, seed):
    """One default-size frame at the reference rate of 25 frames a second."""
    scene = SceneBuilder(name, build, seed,
                         interval=max(58.6, pixel_interval(build, 1)))
    scene.latency = True
    config = scene_config(128, min(512, build.max_cols))
    scene.program(0, config)
    grid, labels = physical_frame(scene.rng, build, config)
    scene.frame(0, grid, labels=labels)
    return scene.finish()


def build_stall(name, build, seed, drops=False):
    """Egress held off for a whole frame; with drops, more than fits."""
    scene = SceneBuilder(name, build, seed)
    rng = scene.rng
    rows, cols = (24, 32) if drops else (16, 24)
    config = scene_config(rows, cols)
    scene.program(0, config)
    start = scene.streams[0].no_frame_start_before
    grid, labels = physical_frame(rng, build, config)
    if drops:
        grid = [[pixel + [Echo(range=12000 + 4 * col, amp=60, width=3)] *
                 (build.echoes - len(pixel)) for col, pixel in
                 enumerate(line)] for line in grid]
        labels = None
    scene.frame(0, grid, labels=labels)
    end = scene.streams[0].last + 400
    scene.sink = f"stall {start} {end}"
    scene.drops = drops
    return scene.finish()


def hand_worked_config():
    kernel = [0] * 24
    kernel[0] = 5
    kernel[7] = 20
    kernel[11] = 20
    kernel[12] = 10
    wtable = [255, 128] + [0] * 14
    itable = [0] * 32
    itable[25] = 3000
    return scene_config(5, 16, range_gate=8, t_min=0x100, kernel=tuple(kernel),
                        wtable=tuple(wtable), itable=tuple(itable))


def build_hand_worked(name, build, seed):
    """One aggressor and a few victims whose results are worked by hand."""
    if build.echoes < 3:
        raise SceneError("this scene needs ECHOES of 3 or more")
    scene = SceneBuilder(name, build, seed)
    config = hand_worked_config()
    grid = empty_grid(config.rows, config.cols)
    grid[2][4] = [pileup(1000, width=25)]
    grid[2][5] = [Echo(range=1005, amp=175, width=3),
                  Echo(range=1005, amp=176, width=3),
                  Echo(range=1009, amp=100, width=3)]
    grid[2][3] = [Echo(range=1000, amp=0, width=2)]
    grid[3][4] = [Echo(range=1008, amp=30, width=2)]
    grid[4][6] = [Echo(range=1000, amp=20, width=2)]
    grid[0][0] = [Echo(range=1000, amp=50, width=2)]
    scene.program(0, config)
    scene.frame(0, grid, frame_blank=20)
    scene.reconfigure(0, config.with_(margin=0), config)
    scene.frame(0, grid)
    return scene.finish()


def build_two_heads(name, build, seed):
    """Head 1 is truncated, reconfigured and cut short while head 0 streams."""
    if build.num_heads < 2:
        raise SceneError("this scene needs NUM_HEADS of 2 or more")
    scene = SceneBuilder(name, build, seed, heads=(0, 1))
    rng = scene.rng
    steady = scene_config(12, 24)
    changing = scene_config(8, 16)
    scene.program(0, steady)
    scene.program(1, changing)

    scene.frame(1, halo_frame(build, changing, rng))
    scene.frame(1, halo_frame(build, changing, rng), rows=3)
    following = changing.with_(rows=9, cols=20, mode=MODE_REMOVE,
                               amp_sat=980)

    def arm(row):
        if row == 1:
            scene.reconfigure(1, following, changing)

    scene.frame(1, halo_frame(build, changing, rng), after_row=arm)
    scene.frame(1, halo_frame(build, following, rng))
    scene.frame(1, halo_frame(build, following, rng), rows=2)
    scene.pixel(1, [], PIXEL_END | LINE_END)
    scene.idle(1, 40)
    scene.frame(1, halo_frame(build, following, rng, last_empty=True))

    for _ in range(3):
        grid, labels = physical_frame(rng, build, steady)
        scene.frame(0, grid, labels=labels)
    return scene.finish()
