"""Frame boundaries without blanking: commits at the frame-start beat,
ENABLE writes placed on beats, and frames that restart right behind an
abort."""

from .. import regs
from ..config import MODE_FLAG, MODE_OFF, MODE_REMOVE
from ..fields import LINE_END, PIXEL_END, Echo
from ..scene import SceneError
from .builder import scene_config
from .directed import boundary_amp, empty_grid, flare_at, pileup, true_echo
from .matrix import CASE_GAP, POLL, Matrix, echoes_of, sparse_frame

# Commits at the frame-start beat
EDGE_SHAPE = (6, 16)
EDGE_WIDE = (8, 24)

# Saturated while AMP_SAT <= 990 and WIDTH_SAT <= 18, and not otherwise
BORDER_AMP = 990
BORDER_WIDTH = 18

FIRST_RANGE = 3000
LAST_RANGE = 6000

# Victim ranges from their aggressor: inside and outside a narrowed range
# gate, and on both sides of a W_SHIFT step
VICTIM_OFFSETS = (0, 3, 7, 30)


def edge_interval(build):
    """Fastest interval that keeps the rate rule when 24 columns go to 16."""
    return max(10, 4 * build.num_heads)


def edge_steps(base):
    """Settings in stream order, each a change of one or two fields."""
    on = base.with_(amp_sat=985, width_sat=17)
    itable = tuple(min(4095, value + 900) if width >= 10 else value
                   for width, value in enumerate(base.itable))
    kernel = tuple(min(255, value * 2) if entry % 3 else value // 3
                   for entry, value in enumerate(base.kernel))
    wtable = tuple(max(0, 255 - 25 * j) for j in range(len(base.wtable)))
    return [
        base,
        on,
        on.with_(itable=itable),
        on.with_(width_sat=20),
        on,
        on.with_(t_min=0x008000),
        on.with_(margin=0x30),
        on.with_(range_gate=20),
        on.with_(w_shift=0),
        on.with_(kernel=kernel),
        on.with_(wtable=wtable),
        on.with_(mode=MODE_REMOVE),
        on.with_(mode=MODE_OFF),
        on.with_(rows=EDGE_WIDE[0], cols=EDGE_WIDE[1]),
        on,
        base,
    ]


def corner_spots(config, corner):
    """Borderline pixel, hard aggressor and victims of one frame corner."""
    rows, cols = config.rows, config.cols
    if corner == "first":
        return ((0, 0), (1, 1),
                [(0, 1), (1, 0), (0, 2), (2, 0), (2, 1), (1, 2)])
    last_row, last_col = rows - 1, cols - 1
    return ((last_row, last_col), (last_row - 1, last_col - 1),
            [(last_row, last_col - 1), (last_row - 1, last_col),
             (last_row, last_col - 2), (last_row - 2, last_col),
             (last_row - 2, last_col - 1), (last_row - 1, last_col - 2)])


def edge_grid(build, config, rng):
    """Borderline aggressors at pixel (0, 0) and at the last pixel, each
    beside a hard aggressor and ringed by victims.

    Every beat of a borderline pixel is a victim of the hard aggressor too,
    so its own record shows how it was classified.
    """
    grid = empty_grid(config.rows, config.cols)
    for corner, base_range in (("first", FIRST_RANGE), ("last", LAST_RANGE)):
        border, hard, _ = corner_spots(config, corner)
        grid[hard[0]][hard[1]] = [pileup(base_range + 1)]
        grid[border[0]][border[1]] = [
            Echo(range=base_range + 2 * number, amp=BORDER_AMP,
                 width=BORDER_WIDTH) for number in range(build.echoes)]
    for corner, base_range in (("first", FIRST_RANGE), ("last", LAST_RANGE)):
        _, _, victims = corner_spots(config, corner)
        for spot, (row, col) in enumerate(victims):
            pixel = []
            for number in range(build.echoes):
                offset = VICTIM_OFFSETS[(spot + number) % len(VICTIM_OFFSETS)]
                victim_range = base_range + offset
                edge = boundary_amp(flare_at(build, config, grid, row, col,
                                             victim_range), config)
                pixel.append(Echo(range=victim_range,
                                  amp=max(1, edge // 2 + rng.randint(-2, 2)),
                                  width=4))
            grid[row][col] = pixel
    middle = config.rows // 2
    grid[middle][config.cols // 2] = [true_echo(rng.randint(200, 9000))]
    return grid


def build_commit_edge(name, build, seed):
    """Frames follow each other without blanking, each armed with a change,
    and the change shows at both sides of the frame-start beat.

    Pixel (0, 0) of each frame and the last pixel of the frame before it
    hold borderline echoes, so the classifier fields must switch exactly
    with the frame-start beat. The last R rows of the frame before are
    flushed while the next frame streams, and their victims must still be
    judged with that frame's own set.
    """
    matrix = Matrix(name, build, seed, interval=edge_interval(build))
    scene = matrix.scene
    scene.poll = POLL
    steps = edge_steps(scene_config(*EDGE_SHAPE, mode=MODE_FLAG))
    arm_reg = regs.head_address(matrix.test, regs.ARM)
    matrix.program(steps[0])
    for number, current in enumerate(steps):
        grid = edge_grid(build, current, matrix.rng)
        if number + 1 == len(steps):
            scene.frame(matrix.test, grid, tight=True)
            break

        def arm(row, following=steps[number + 1], previous=current):
            if row == 1:
                # ARM reads 0 once the frame start committed, and 1 while
                # the next commit is pending
                scene.read(arm_reg, cycle=scene.streams[matrix.test].last + 1)
                scene.reconfigure(matrix.test, following, previous)
                scene.read(arm_reg)
                scene.hold_frames_until_apb([matrix.test])

        scene.frame(matrix.test, grid, after_row=arm, tight=True)
    return matrix.finish()


# ENABLE written on beats
ENABLE_SHAPE = (7, 20)
STRAY_GAP = 40


def build_enable_edges(name, build, seed):
    """ENABLE set by writes placed on beats around frame starts, while the
    other head streams.

    A write whose access acts as a beat is accepted is seen by that beat,
    so ENABLE set on a frame-start beat, or on the beat before it, begins
    the frame. Set on the beat after it, the frame start is missed and the
    whole frame is discarded without an error. A frame stopped by a
    disable restarts at the next frame start once ENABLE is set again. A
    clear on a frame-start beat aborts the frame in progress as a disable,
    not a truncation.
    """
    matrix = Matrix(name, build, seed)
    scene = matrix.scene
    scene.poll = POLL
    head = matrix.test
    ctrl = regs.head_address(head, regs.CTRL)
    config = scene_config(*ENABLE_SHAPE, mode=MODE_FLAG)
    matrix.program(config)
    rng = matrix.rng

    def enable_on(offset):
        return lambda beat: scene.write_on_beat(head, beat + offset, ctrl, 1)

    def strays(count):
        for number in range(count):
            scene.pixel(head, echoes_of(rng, 1 + number % build.echoes))

    # A first frame with ENABLE set, then cleared between frames
    scene.frame(head, matrix.grid(config))
    scene.set_enable(head, False)

    # Set on the frame-start beat, which begins the frame
    scene.frame(head, matrix.grid(config), on_start=enable_on(0))
    scene.set_enable(head, False)

    # Set on the beat after the frame start, so the frame is discarded
    # whole and the next one, right behind it, begins
    grid = matrix.grid(config)
    if build.echoes > 1:
        grid[0][0] = [true_echo(700), true_echo(900)]
    starts = []
    scene.frame(head, grid, on_start=starts.append)
    scene.write_on_beat(head, starts[0] + 1, ctrl, 1)
    scene.frame(head, matrix.grid(config), tight=True)
    scene.set_enable(head, False)

    # Set on the last stray beat right before a frame start
    strays(4)
    beat = scene.next_beat(head) - 1
    scene.write_on_beat(head, beat, ctrl, 1)
    scene.frame(head, matrix.grid(config), tight=True)
    scene.set_enable(head, False)

    # Set on a line end in the middle of a frame that started while
    # disabled; its remaining lines are discarded without a line error
    grid = matrix.grid(config)
    scene.frame(head, grid, rows=2)
    line_end = scene.next_beat(head) - 1
    scene.write_on_beat(head, line_end, ctrl, 1)
    for row in range(2, config.rows):
        for col in range(config.cols):
            tuser = PIXEL_END | (LINE_END if col == config.cols - 1 else 0)
            scene.pixel(head, grid[row][col] or echoes_of(rng, 1), tuser)
    scene.frame(head, matrix.grid(config), tight=True)

    # Cleared in mid-frame, and set again on the next frame-start beat
    matrix.send(matrix.grid(config), 3, 9)
    scene.set_enable(head, False)
    strays(3)
    scene.idle(head, STRAY_GAP)
    scene.frame(head, matrix.grid(config), on_start=enable_on(0))

    # Cleared on a frame-start beat that would truncate the frame in
    # progress: the frame aborts as disabled and the beat begins nothing
    matrix.send(matrix.grid(config), 2, 7)
    scene.frame(head, matrix.grid(config), rows=1, on_start=lambda beat:
                scene.write_on_beat(head, beat, ctrl, 0))
    scene.idle(head, STRAY_GAP)
    scene.frame(head, matrix.grid(config), on_start=enable_on(0))
    return matrix.finish()


# Frames that start right behind an abort
RESTART_SHAPE = (7, 20)
RESTART_CAUSES = ("extra echo", "short line", "long line", "disable")


def restart_rows(build):
    """Rows before R, and row R itself, where an abort can hit."""
    return sorted({0, build.radius - 1, build.radius})


def abort_at(matrix, cause, config, row, tight):
    """Sends a frame up to its error in the given row and breaks it there.

    A tight frame starts right behind the frame before it, so the error
    may meet that frame's flush. Returns True after a disable, when the next
    frame start must set ENABLE again.
    """
    scene, head, build = matrix.scene, matrix.test, matrix.build
    rng = matrix.rng
    grid = sparse_frame(build, config, rng)
    if cause == "long line":
        matrix.send(grid, row, config.cols - 1, tight=tight)
        scene.pixel(head, echoes_of(rng, 1), PIXEL_END)
        return False
    col = 5
    matrix.send(grid, row, col, tight=tight)
    if cause == "extra echo":
        beats = [(echo, 0) for echo in echoes_of(rng, build.echoes + 1)]
        scene.beats(head, beats)
    elif cause == "short line":
        scene.pixel(head, echoes_of(rng, 1), PIXEL_END | LINE_END)
    elif cause == "disable":
        beat = scene.next_beat(head)
        scene.pixel(head, echoes_of(rng, 1))
        scene.write_on_beat(head, beat, regs.head_address(head, regs.CTRL),
                            0)
        # One discarded beat before ENABLE is set again, so the head sees
        # it clear in a cycle of its own
        scene.pixel(head, echoes_of(rng, 1))
        return True
    else:
        raise SceneError(f"no restart case for {cause}")
    return False


def build_abort_restart(name, build, seed):
    """Every abort cause in rows 0 to R, with the next frame start in the
    cycle right after the error beat, or as soon as ENABLE can be set again.

    The aborted frame either follows a complete frame without blanking, so
    its flush runs, or comes after a quiet gap. Each restarted frame must
    begin and complete: an abort before row R hands back the former's
    resources, and it must never make the next frame start be refused.
    Last, frame starts truncate frames in rows 0 to R and commit the set
    armed during the cut frame, which keeps its own set.
    """
    matrix = Matrix(name, build, seed)
    scene = matrix.scene
    scene.poll = POLL
    head = matrix.test
    ctrl = regs.head_address(head, regs.CTRL)
    config = scene_config(*RESTART_SHAPE, mode=MODE_FLAG)
    matrix.program(config)
    for cause in RESTART_CAUSES:
        for row in restart_rows(build):
            for behind_flush in (True, False):
                if behind_flush:
                    scene.frame(head, matrix.grid(config))
                disable = abort_at(matrix, cause, config, row,
                                   tight=behind_flush)
                on_start = None
                if disable:
                    def on_start(beat):
                        scene.write_on_beat(head, beat, ctrl, 1)
                scene.frame(head, matrix.grid(config), tight=not disable,
                            on_start=on_start)
                matrix.gap(CASE_GAP + 2 * build.radius * config.cols *
                           matrix.interval)

    # A frame start that truncates the frame in progress and commits the
    # set armed during it, at each row up to R
    armed = config.with_(rows=config.rows + 2, margin=0x30, mode=MODE_REMOVE,
                         amp_sat=985, width_sat=17)
    previous = config
    for row in restart_rows(build):
        for following in (armed, config):
            truncate_with_commit(matrix, previous, following, row)
            previous = following
    return matrix.finish()


def truncate_with_commit(matrix, config, following, row):
    """A frame armed early in row 0 and cut in the given row by the next
    frame start, which commits the armed set; the next frame completes."""
    scene, head = matrix.scene, matrix.test
    grid = sparse_frame(matrix.build, config, matrix.rng)
    armed_at, cut_col = 4, config.cols - 4
    matrix.send(grid, 0, armed_at)
    scene.reconfigure(head, following, config)
    for index in range(armed_at, row * config.cols + cut_col):
        row_number, col = divmod(index, config.cols)
        tuser = PIXEL_END | (LINE_END if col == config.cols - 1 else 0)
        scene.pixel(head, grid[row_number][col], tuser)
    # The next frame waits for this one's flush, so both publish apart
    scene.frame(head, sparse_frame(matrix.build, following, matrix.rng),
                tight=True, frame_blank=CASE_GAP + 2 * matrix.build.radius *
                following.cols * matrix.interval)
