"""Directed scenes for the design review's framing and confidence cases."""

from ..build import Build, kernel_offset
from ..config import MODE_FLAG
from ..fields import LINE_END, PIXEL_END, PLACEHOLDER, Echo
from .builder import SceneBuilder, pixel_interval, scene_config
from .directed import (add_victims, empty_grid, halo_frame, pileup, threshold,
                       trim, true_echo)
from .multihead import exact_echoes
from .physical import physical_frame

# Row 0 of the truncated frame stops past the old geometry's last column.
REWIND_COLUMNS = 20

# Head 0 of the abort scene finishes this many rows before the truncation.
ABORT_ROWS = 10

# Gap from the last line end of a complete frame to the stray line.
STRAY_LINE_DELAY = 58

# Frame starts of the abort scene, late enough for four heads' set-up.
ABORT_START = 2000

# Blanking after frame F of the rewind scene. Without it, F publishes within
# one statistics poll of the aborted F+1, and its counts go unchecked.
REWIND_BLANK = 1000

# Saturated under the second set of the rewind scene and not under the first
BORDERLINE_AMP = 990
BORDERLINE_WIDTH = 18


def rewind_settings():
    """Settings A and B of the rewind scene, apart in every shadow field."""
    first = scene_config(8, 16)
    kernel = []
    for entry, value in enumerate(first.kernel):
        _, dx = kernel_offset(entry)
        kernel.append(min(255, value * 3 // 2) if dx <= 0 else value // 2)
    second = scene_config(12, 24, amp_sat=970, width_sat=16, t_min=0x000300,
                          margin=0x20, range_gate=40, w_shift=3,
                          kernel=tuple(kernel),
                          itable=tuple(min(4095, value + 400)
                                       for value in first.itable))
    return first, second


def borderline(range_bin):
    return Echo(range=range_bin, amp=BORDERLINE_AMP, width=BORDERLINE_WIDTH)


def rewind_grid(build, config, rng):
    """Aggressors of both kinds, one only saturated under the second set."""
    grid = empty_grid(config.rows, config.cols)
    aggressors = [(3, 5, 1500, pileup(1500)),
                  (6, 12, 2600, borderline(2600)),
                  (9, 19, 4100, threshold(4100))]
    for row, col, _, echo in aggressors:
        grid[row][col] = [echo]
    for row, col, range_bin, _ in aggressors:
        add_victims(build, config, grid, row, col, range_bin, rng)
    grid[0][0] = [true_echo(700)]
    grid[config.rows - 1][config.cols - 1] = [true_echo(900)]
    return trim(grid, build.echoes)


def build_review_commit_rewind(name, build, seed):
    """A commit whose frame is truncated in row 0 still holds afterwards."""
    scene = SceneBuilder(name, build, seed)
    rng = scene.rng
    head = 0
    first, second = rewind_settings()
    scene.program(head, first)

    def arm(row):
        if row == 1:
            scene.reconfigure(head, second, first)

    # Frame F on settings A, with B written and armed in its row 2
    scene.frame(head, halo_frame(build, first, rng), after_row=arm,
                frame_blank=REWIND_BLANK)

    # Frame F+1 commits B and is cut in row 0 by the next frame start
    truncated = rewind_grid(build, second, rng)
    for col in range(0, REWIND_COLUMNS, 4):
        truncated[0][col] = [borderline(3000 + col)]
    scene.frame(head, truncated, rows=0)
    for col in range(REWIND_COLUMNS):
        scene.pixel(head, truncated[0][col], frame_start=col == 0)

    # Frames F+2 and F+3 start unarmed
    scene.frame(head, rewind_grid(build, second, rng))
    scene.frame(head, rewind_grid(build, second, rng), tight=True)
    return scene.finish()


def build_review_abort_load(name, build, seed):
    """Head 0 truncated after row 9 while every other head streams.

    Head 0 keeps the four-head pixel interval and start cycle in every
    build, so its stimulus and records do not depend on NUM_HEADS.
    """
    heads = tuple(range(build.num_heads))
    widest = Build(4, build.max_cols, build.echoes, build.radius)
    scene = SceneBuilder(name, build, seed, heads=heads,
                         interval=pixel_interval(widest, 4))
    rng = scene.rng
    config = scene_config(12, 32)
    for head in heads:
        scene.program(head, config)
    scene.hold_frames_until(ABORT_START)

    # Head 0 first, so its frames come out of the generator the same way
    # whatever the build
    cut = exact_echoes(physical_frame(rng, build, config)[0], build.echoes)
    following = exact_echoes(physical_frame(rng, build, config)[0],
                             build.echoes)
    scene.frame(0, cut, rows=ABORT_ROWS)
    scene.frame(0, following)

    # Other heads in phase, full pixels
    for head in heads[1:]:
        for _ in range(2):
            grid = physical_frame(rng, build, config)[0]
            scene.frame(head, exact_echoes(grid, build.echoes))
    return scene.finish()


def build_review_after_complete(name, build, seed):
    """Stray line and ENABLE toggle after complete frames."""
    scene = SceneBuilder(name, build, seed)
    rng = scene.rng
    head = 0
    config = scene_config(8, 16)
    rows, cols = config.rows, config.cols
    scene.program(head, config)

    # Weak echoes in the last two rows at the stray line's range. They only
    # turn into ghosts if the stray pileups get into the frame's window.
    grid = halo_frame(build, config, rng)
    for row in (rows - 2, rows - 1):
        for col in range(5):
            grid[row][col] = [Echo(range=2000 + col, amp=40, width=4)]
    scene.frame(head, grid)

    # Stray line: the long-frame error only counts
    stream = scene.streams[head]
    stream.next_pixel = stream.last + STRAY_LINE_DELAY
    for col in range(cols):
        tuser = PIXEL_END | (LINE_END if col == cols - 1 else 0)
        scene.pixel(head, [pileup(2000 + col % 3)], tuser)

    # Next frame starts right after the stray line
    scene.frame(head, halo_frame(build, config, rng))

    # ENABLE cleared and set while that frame flushes
    scene.set_enable(head, False)
    scene.set_enable(head, True)
    scene.frame(head, halo_frame(build, config, rng, last_empty=True))
    return scene.finish()


def zero_amp_grid(build, config):
    grid = empty_grid(config.rows, config.cols)
    grid[2][4] = [pileup(1500)]
    grid[5][11] = [threshold(3000)]

    # Amplitude 0 at the aggressor's range, lit well above the floor
    grid[2][5] = [Echo(range=1500, amp=0, width=3)]
    grid[3][4] = [Echo(range=1501, amp=0, width=2)]
    grid[4][11] = [Echo(range=2999, amp=0, width=3)]

    # Amplitude 0 behind a placeholder beat, and past the range gate
    grid[1][3] = [PLACEHOLDER, Echo(range=1502, amp=0, width=2)]
    grid[2][6] = [Echo(range=1500 + config.range_gate + 1, amp=0, width=2)]

    # Lit echoes with an amplitude, one behind a nearer true surface
    grid[1][4] = [Echo(range=1500, amp=50, width=4)]
    grid[5][10] = [Echo(range=3002, amp=1, width=4),
                   true_echo(200, 600)]

    # Pile-up of amplitude 0 is saturated, so it scores 0
    grid[6][12] = [Echo(range=3001, amp=0, width=25, pileup=1)]

    # Amplitude 0 with no aggressor in reach
    grid[7][0] = [Echo(range=1500, amp=0, width=2)]
    grid[0][15] = [Echo(range=3000, amp=0, width=2)]
    return trim(grid, build.echoes)


def build_review_zero_amp(name, build, seed):
    """Amplitude 0 in a halo, first with MARGIN 0 and then with a margin."""
    scene = SceneBuilder(name, build, seed)
    config = scene_config(8, 16, mode=MODE_FLAG, margin=0)
    grid = zero_amp_grid(build, config)
    scene.program(0, config)
    scene.frame(0, grid, frame_blank=20)
    scene.reconfigure(0, config.with_(margin=0x18), config)
    scene.frame(0, grid)
    return scene.finish()
