"""Statistics, counters and interrupt status as software reads them."""

from .. import regs
from ..config import MODE_REMOVE
from ..fields import FRAME_START, LINE_END, PIXEL_END, Echo
from ..model import GUARD_CYCLES, SETTLE_CYCLES, beat_cycles, line_time
from .builder import SceneBuilder, scene_config
from .directed import empty_grid, halo_frame, true_echo

FRAME_SHAPE = (8, 16)
RESET_LENGTH = 4
FRAME_BLANK = 600
POLL_PERIOD = 64
HEAD_STAGGER = 29

# Bits of IRQ_STATUS per head
FRAME_DONE = 0
HEAD_ERROR = 4
EGRESS_DROP = 8

# Counters that a reset must bring back to zero, besides the statistics
COUNTERS = [regs.DISCARDED, regs.DROP_TOTAL] + regs.ERRORS
SHADOW_SAMPLE = [regs.GEOMETRY, regs.MODE, regs.T_MIN, regs.KERNEL0]


def irq_bits(heads, shift):
    return sum(1 << (shift + head) for head in heads)


def settled_cycle(scene):
    """First cycle by which the model holds every frame as published."""
    last = 0
    longest = 0
    for stream in scene.streams:
        if not stream.beats:
            continue
        cycles = beat_cycles(stream.beats)
        last = max(last, cycles[-1])
        longest = max(longest, line_time(stream.beats, cycles))
    return last + (scene.build.radius + 2) * longest + SETTLE_CYCLES


def read_published(scene, heads, cycle=None):
    """FRAME_COUNT and every statistic of the last published frame."""
    for head in heads:
        scene.read(regs.head_address(head, regs.FRAME_COUNT), cycle)
        cycle = None
        for offset in regs.STATISTICS:
            scene.read(regs.head_address(head, offset))


def read_counters(scene, heads, cycle=None):
    for head in heads:
        for offset in regs.ERRORS + [regs.DISCARDED]:
            scene.read(regs.head_address(head, offset), cycle)
            cycle = None


def end_epoch(scene, heads, clear_frame_done=False):
    """Reads once everything is published, then a reset.

    With clear_frame_done, the frame-done bits are cleared alone and the
    other bits must stay.
    """
    settle = settled_cycle(scene)
    scene.read(regs.IRQ_STATUS, settle)
    scene.read(regs.IRQ_ENABLE)
    read_published(scene, heads)
    read_counters(scene, heads)
    if clear_frame_done:
        scene.write(regs.IRQ_STATUS, irq_bits(heads, FRAME_DONE))
        scene.read(regs.IRQ_STATUS)
        scene.write(regs.IRQ_STATUS, irq_bits(heads, HEAD_ERROR))
        scene.read(regs.IRQ_STATUS)
    scene.reset_at(scene.apb_end() + GUARD_CYCLES + 20, RESET_LENGTH)


def read_reset_values(scene, heads):
    """Registers that a reset clears, read before any head is set up."""
    scene.read(regs.IRQ_ENABLE, 0)
    for head in heads:
        for offset in [regs.CTRL, regs.ARM, regs.STATUS] + SHADOW_SAMPLE:
            scene.read(regs.head_address(head, offset))
    read_counters(scene, heads)


def set_up(scene, heads, config, irq_enable):
    for head in heads:
        scene.program(head, config, cycle=scene.apb_end() + 1)
    scene.write(regs.IRQ_ENABLE, irq_enable)
    scene.hold_frames_until_apb()
    for head in heads:
        scene.delay_start(head, HEAD_STAGGER * head)


def zero_amplitude_frame(build, config):
    """Valid echoes of amplitude 0, which are ghosts at a floor of 0."""
    rows, cols = config.rows, config.cols
    grid = empty_grid(rows, cols)
    for row in range(rows):
        for col in range(cols):
            count = 1 + (row + col) % build.echoes
            if (row, col) == (2, 5):
                count = 0
            grid[row][col] = [Echo(range=400 + 40 * row + col + 7 * index,
                                   amp=0, width=3) for index in range(count)]
    return grid


def row_zero_pixels(scene, head, count, frame_start=True, range_bin=700):
    for col in range(count):
        echoes = [true_echo(range_bin + col + 13 * index)
                  for index in range(1 + col % scene.build.echoes)]
        scene.pixel(head, echoes, frame_start=frame_start and col == 0)


def build_stats_frames(name, build, seed):
    """Frames that publish unusual statistics, one case per reset epoch.

    Each epoch ends with its case as the last published frame, so every
    statistic of it is read exactly, and the epoch after a reset first reads
    the counters back at zero. The last epoch has no traffic and reads the
    published statistics and the interrupt status after the reset.
    """
    heads = tuple(range(build.num_heads))
    scene = SceneBuilder(name, build, seed, heads=heads)
    scene.poll = POLL_PERIOD
    rng = scene.rng
    flag = scene_config(*FRAME_SHAPE)
    every_cause = (irq_bits(heads, FRAME_DONE) | irq_bits(heads, HEAD_ERROR)
                   | irq_bits(heads, EGRESS_DROP))

    # Last pixel empty, interrupts masked, so the status alone shows them
    set_up(scene, heads, flag, 0)
    for head in heads:
        scene.frame(head, halo_frame(build, flag, rng), frame_blank=FRAME_BLANK)
        scene.frame(head, halo_frame(build, flag, rng, last_empty=True))
    end_epoch(scene, heads)

    # Every echo a ghost of amplitude 0: flagged, then all removed, so the
    # second frame sends no record at all
    read_reset_values(scene, heads)
    zero_floor = flag.with_(t_min=0)
    removing = zero_floor.with_(mode=MODE_REMOVE)
    set_up(scene, heads, zero_floor, every_cause)
    for head in heads:
        scene.frame(head, zero_amplitude_frame(build, zero_floor),
                    frame_blank=FRAME_BLANK)
    for head in heads:
        scene.reconfigure(head, removing, zero_floor)
        scene.frame(head, zero_amplitude_frame(build, removing))
    end_epoch(scene, heads)

    # Complete frame, then a short line in row 0 of the next frame while
    # the first one is still flushing
    read_reset_values(scene, heads)
    set_up(scene, heads, flag, every_cause)
    for head in heads:
        scene.frame(head, halo_frame(build, flag, rng))
        row_zero_pixels(scene, head, 5)
        scene.pixel(head, [], PIXEL_END | LINE_END)
    end_epoch(scene, heads, clear_frame_done=True)

    # Extra echo in row 0 of a first frame, with valid beats in the lost pixel
    read_reset_values(scene, heads)
    set_up(scene, heads, flag, every_cause)
    for head in heads:
        row_zero_pixels(scene, head, 3)
        scene.beats(head, [(true_echo(1500 + index), 0)
                           for index in range(build.echoes + 1)])
        scene.beats(head, [(true_echo(1600), PIXEL_END)] * 2)
    end_epoch(scene, heads)

    # ENABLE cleared inside the first pixel of a frame: cause 7, zero counts
    # and no head-error status
    read_reset_values(scene, heads)
    set_up(scene, heads, flag, every_cause)
    for head in heads:
        scene.frame(head, halo_frame(build, flag, rng), frame_blank=FRAME_BLANK)
        scene.beats(head, [(true_echo(1700), FRAME_START)])
    for head in heads:
        scene.set_enable(head, False)
    end_epoch(scene, heads)

    # Nothing after the reset: statistics, status and counters at reset
    read_reset_values(scene, heads)
    scene.read(regs.IRQ_STATUS, 2 * SETTLE_CYCLES)
    read_published(scene, heads)
    return scene.finish()


def build_stats_drops(name, build, seed):
    """A frame whose records are all dropped at admission.

    The egress takes nothing until every frame has published, and no head
    may take a pool page, so the first frame fills the head's reserve
    exactly and the second finds no room at all. Its ghost-only pixels are
    ghost drops, every other pixel a whole-pixel drop.
    """
    heads = tuple(range(build.num_heads))
    scene = SceneBuilder(name, build, seed, heads=heads)
    scene.drops = True
    rows, cols = FRAME_SHAPE
    fill_rows = 16
    config = scene_config(fill_rows, cols)
    dropped = config.with_(rows=rows)

    for head in heads:
        scene.write(regs.head_address(head, regs.POOL_SHARE), 0)
    set_up(scene, heads, config, irq_bits(heads, EGRESS_DROP))

    # One true echo per pixel, 256 records per head
    fill = [[[true_echo(2000 + 16 * row + col)] for col in range(cols)]
            for row in range(fill_rows)]
    for head in heads:
        scene.frame(head, fill, frame_blank=FRAME_BLANK)
        scene.reconfigure(head, dropped, config)
        scene.frame(head, halo_frame(build, dropped, scene.rng,
                                     last_all_ghosts=True))

    # The reads wait until the held records could have drained as well
    settle = settled_cycle(scene)
    scene.sink = f"stall 0 {settle}"
    records = len(heads) * (fill_rows + rows) * cols * build.echoes
    scene.read(regs.IRQ_STATUS, 2 * settle + records)
    read_published(scene, heads)
    for head in heads:
        scene.read(regs.head_address(head, regs.DROP_TOTAL))
    return scene.finish()
