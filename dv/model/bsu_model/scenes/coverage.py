"""Directed scenes for cover points and branches that the other scenes miss."""

from .. import regs
from ..config import MODE_FLAG
from ..fields import LINE_END, PIXEL_END, Echo
from ..scene import SceneError
from .builder import SceneBuilder, scene_config
from .directed import boundary_amp, empty_grid, flare_at, pileup, true_echo
from .matrix import POLL, Matrix, echoes_of

# ENABLE cleared on a beat of the frame
DISABLE_SHAPE = (8, 20)


def build_disable_on_beat(name, build, seed):
    """CTRL writes whose access phase is the cycle in which a beat of the
    frame is accepted, while the other head streams.

    The write acts at the end of that cycle, so the beat already sees ENABLE
    clear. It is discarded with the rest of the frame, and the frame aborts
    with the disable cause.
    """
    matrix = Matrix(name, build, seed)
    scene = matrix.scene
    scene.poll = POLL
    head = matrix.test
    ctrl = regs.head_address(head, regs.CTRL)
    config = scene_config(*DISABLE_SHAPE, mode=MODE_FLAG)
    matrix.program(config)
    rng = matrix.rng

    def disable_on(beat):
        scene.write_on_beat(head, beat, ctrl, 0)
        scene.idle(head, 20)
        scene.pixel(head, echoes_of(rng, 1))
        scene.set_enable(head, True)

    # Pixel-end beat in row 3
    matrix.send(matrix.grid(config), 3, 6)
    beat = scene.next_beat(head)
    scene.pixel(head, echoes_of(rng, 1))
    disable_on(beat)
    matrix.gap()

    # Second beat of a pixel, so the first is thrown away with it
    if build.echoes > 1:
        matrix.send(matrix.grid(config), 2, 11)
        beat = scene.next_beat(head) + 1
        scene.pixel(head, echoes_of(rng, 2))
        disable_on(beat)
        matrix.gap()

    # Line end of the frame's last pixel, so the frame never completes
    matrix.send(matrix.grid(config), config.rows - 1, config.cols - 1)
    beat = scene.next_beat(head)
    scene.pixel(head, echoes_of(rng, 1), PIXEL_END | LINE_END)
    disable_on(beat)
    matrix.gap()

    # Second pixel of the frame
    matrix.send(matrix.grid(config), 0, 1)
    beat = scene.next_beat(head)
    scene.pixel(head, echoes_of(rng, 1))
    disable_on(beat)
    matrix.gap()

    scene.frame(head, matrix.grid(config))
    return matrix.finish()


# Frames whose first job comes after their last pixel
LATE_SHAPE = (6, 24)
LATE_RANGE = 3000


def last_row_grid(build, config):
    """Echoes in the last row only, an aggressor and ghosts around it."""
    rows, cols = config.rows, config.cols
    grid = empty_grid(rows, cols)
    last = rows - 1
    grid[last][cols // 2] = [pileup(LATE_RANGE)]
    for col in range(cols):
        if grid[last][col]:
            continue
        edge = boundary_amp(flare_at(build, config, grid, last, col,
                                     LATE_RANGE), config)
        grid[last][col] = [Echo(range=LATE_RANGE, amp=max(1, edge // 2),
                                width=4) if edge else true_echo(700 + col)]
    grid[last][cols - 1] = [true_echo(LATE_RANGE + 4000)]
    return grid


def build_work_at_last_line(name, build, seed):
    """Frames that issue no job before their last pixel reaches the former:
    a frame without echoes, one whose only echo is its last pixel, and one
    with echoes in its last row only, back to back and with gaps."""
    scene = SceneBuilder(name, build, seed)
    config = scene_config(*LATE_SHAPE, mode=MODE_FLAG)
    scene.program(0, config)
    rows, cols = config.rows, config.cols

    only_last = empty_grid(rows, cols)
    only_last[rows - 1][cols - 1] = [true_echo(LATE_RANGE)]
    frames = [empty_grid(rows, cols), only_last, last_row_grid(build, config),
              empty_grid(rows, cols)]
    for tight in (False, True):
        for grid in frames:
            scene.frame(0, grid, tight=tight, frame_blank=0 if tight else 300)
    return scene.finish()


# A last line longer than the flush pacing can measure
LINE_TIME_LIMIT = 1 << 20
SLOW_SHAPE = (5, 16)
SLOW_MARGIN = 5000


def build_slow_last_line(name, build, seed):
    """A frame whose last line takes longer than the saturated line time.

    The flush is then paced by the saturated time, so it runs faster than
    the line arrived. We wait for the frame-done interrupt before the final
    reads, because the model's settle estimate does not count a last line.
    """
    if build.num_heads != 1:
        raise SceneError("this scene needs NUM_HEADS of 1")
    scene = SceneBuilder(name, build, seed)
    rows, cols = SLOW_SHAPE
    config = scene_config(max(rows, build.min_rows), cols, mode=MODE_FLAG)
    scene.program(0, config)
    scene.write(regs.IRQ_ENABLE, 1 << 0 | 1 << 4)
    scene.hold_frames_until_apb()

    grid = empty_grid(config.rows, cols)
    last = config.rows - 1
    grid[last - 1][3] = [pileup(LATE_RANGE)]
    for col in range(cols):
        edge = boundary_amp(flare_at(build, config, grid, last, col,
                                     LATE_RANGE), config)
        grid[last][col] = [Echo(range=LATE_RANGE, amp=max(1, edge // 2),
                                width=4) if edge else true_echo(900 + col)]

    def stall(row):
        if row == last - 1:
            scene.pixel(0, grid[last][0], PIXEL_END)
            scene.idle(0, LINE_TIME_LIMIT + SLOW_MARGIN)

    scene.frame(0, grid, rows=last, after_row=stall)
    for col in range(1, cols):
        tuser = PIXEL_END | (LINE_END if col == cols - 1 else 0)
        scene.pixel(0, grid[last][col], tuser)
    scene.wait_irq()
    finished = scene.finish()

    # Each flush sweep may last as long as the saturated line time
    finished.watchdog += 2 * build.radius * LINE_TIME_LIMIT
    return finished
