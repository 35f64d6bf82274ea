"""Scenes at the edge of the group-interval rule, and certain overflows."""

from ..config import Config
from ..fifo import LATENCY_MARGIN, group_interval, latency_bound
from ..ingress import FRAME_START, GROUP_END, LINE_END, SHOT_END
from ..regs import ERRORS, OVERFLOW, STATUS, head_address
from .builder import Physics, SceneBuilder, hit_word, plain_shots
from .directed import _beat, background_heads

# Group ends this far apart are far outside the rule at every build, and
# early enough that no bank can have been freed by the scan.
BURST_SPACING = 24


def burst_config(build, rows=16):
    """One group per row, so a burst needs no particular column count."""
    return Config.reset(build).with_(cols=build.group, rows=rows)


def burst(builder, head, groups, hits=0):
    """A frame start and then group ends far faster than the scan.

    The first two groups go into the two banks; the third can only pop once
    the first bank has been scanned, so descriptors queue from then on.
    """
    stream = builder.streams[head]
    _beat(builder, head, hit_word(0, 60), FRAME_START | SHOT_END)
    for number in range(groups):
        words = [hit_word(lane, 50 + lane) for lane in range(hits)] or [0]
        for index, word in enumerate(words):
            last = index == len(words) - 1
            stream.add(word, (SHOT_END | GROUP_END | LINE_END) if last else 0,
                       BURST_SPACING if index == 0 else 0)


def fill_hits(builder, head, count):
    """Accepted hits of the open group, distinct lanes within each shot."""
    group = builder.build.group
    for number in range(count):
        lane = number % group
        tuser = SHOT_END if lane == group - 1 else 0
        _beat(builder, head, hit_word(lane, 100 + lane), tuser)


def drain(builder, head):
    """Wait until every queue behind a burst has certainly drained."""
    config = builder.configs[head]
    builder.idle(head, 12 * (latency_bound(builder.build, config)
                             + LATENCY_MARGIN))
    builder.group_ends[head] = None


def check_and_reset(builder, head, sink="always",
                    offsets=(STATUS, ERRORS[OVERFLOW - 1])):
    """Read the overflow count and STATUS, then reset soon after.

    Which beat overflowed is only known within a few beats, so the outputs
    of this epoch are compared as a prefix. The reset comes before the
    aborted frame can publish its statistics.
    """
    stream = builder.streams[head]
    cycle = stream.next_cycle + 24
    for offset in offsets:
        builder.apb.read(head_address(head, offset), cycle)
        cycle = None
    builder.reset(builder.apb.next + 24, 4, sink)


def build_overflow(build, seed):
    """Overflows of the descriptor FIFO, of the hit FIFO and behind a
    stalled output, each ended by a reset."""
    builder = SceneBuilder("overflow", build, seed)
    config = burst_config(build, rows=32)
    heads = range(build.num_heads)

    # A group end finds two descriptors waiting after its own place
    builder.setup(0, config)
    burst(builder, 0, 6)
    check_and_reset(builder, 0)

    # The hit FIFO fills behind waiting seals
    builder.setup(0, config)
    burst(builder, 0, 5)
    fill_hits(builder, 0, 70)
    stall = ["always"] * build.num_heads
    stall[0] = "stall -3 1000000"
    check_and_reset(builder, 0, stall)

    # The output stalled for the whole epoch: groups at the rule's spacing
    # pile up until a beat finds no room
    builder.setup(0, config)
    background_heads(builder)
    physics = Physics(builder.rng, build, config)
    stream = builder.streams[0]
    spacing = group_interval(build, config)
    for row in range(24):
        shots = plain_shots(builder.rng, physics, build, 4, photons=0.3)
        builder.group(0, shots, frame_start=row == 0, line_end=True,
                      start=stream.next_cycle + spacing - 4 * build.group,
                      spaced=False)
    check_and_reset(builder, 0)

    # A clean frame after the last reset, checked whole
    builder.setup(0, config.with_(rows=4))
    for head in heads:
        if head:
            builder.setup(head, config.with_(rows=2))
    for head in heads:
        physics = Physics(builder.rng, build, builder.configs[head])
        for row in range(builder.configs[head].rows):
            builder.group(head, plain_shots(builder.rng, physics, build, 20),
                          frame_start=row == 0, line_end=True)
    return builder.scene()


def build_rate_inside(build, seed):
    """Dense groups whose ends follow each other at exactly the rule."""
    builder = SceneBuilder("rate_inside", build, seed)
    config = Config.reset(build).with_(
        cols=min(build.max_cols, 4 * build.group), rows=3, pixel_gap=9)
    builder.setup(0, config)
    physics = Physics(builder.rng, build, config)
    interval = group_interval(build, config)
    groups = config.cols // build.group
    for row in range(config.rows):
        for number in range(groups):
            shots = plain_shots(builder.rng, physics, build, 60,
                                ambient=0.003, photons=0.8)
            while sum(max(1, len(s)) for s in shots) > interval - 8:
                shots.pop()
            builder.group(0, shots, frame_start=(row, number) == (0, 0),
                          line_end=number == groups - 1)
    return builder.scene()


def build_rate_outside(build, seed):
    """Group ends far faster than the scan: a counted overflow."""
    builder = SceneBuilder("rate_outside", build, seed)
    config = burst_config(build, rows=8)
    builder.setup(0, config)
    stream = builder.streams[0]
    _beat(builder, 0, hit_word(0, 60), FRAME_START | SHOT_END)
    for number in range(config.rows):
        hits = [hit_word(lane, 40 + 7 * lane) for lane in range(3)]
        for index, word in enumerate(hits):
            tuser = SHOT_END | GROUP_END | LINE_END if index == 2 else 0
            stream.add(word, tuser, BURST_SPACING if index == 0 else 0)
    check_and_reset(builder, 0)

    builder.setup(0, config)
    physics = Physics(builder.rng, build, config)
    for row in range(config.rows):
        builder.group(0, plain_shots(builder.rng, physics, build, 20),
                      frame_start=row == 0, line_end=True)
    return builder.scene()
