"""One scene for each finding of the design review, HR-1 to HR-5."""

import numpy as np

from ..config import Config
from ..ingress import FRAME_START, SHOT_END
from ..regs import CTRL, ERRORS, STATUS, head_address
from .builder import Physics, SceneBuilder, hit_word, plain_shots
from .directed import _beat, _group_hits, _leftovers, _partial, small_config
from .rate import burst, burst_config, check_and_reset, drain, fill_hits

# Reference head: group interval by GROUP at 512 x 128 pixels, 25 frames/s
REFERENCE_INTERVAL = {8: 469, 16: 937, 32: 1875}
REFERENCE_BINS = {8: 256, 16: 512, 32: 1024}


def ambient_lanes(build):
    """Lanes that see a surface; the others see ambient light only."""
    return [lane for lane in range(build.group) if lane % 2 == 0]


def build_review_hr1(build, seed):
    """Strong ambient light at 9 and 255 shots, with and without surfaces."""
    builder = SceneBuilder("review_hr1", build, seed)
    config = Config.reset(build).with_(cols=build.group, rows=6)
    builder.setup(0, config)
    rng = builder.rng
    physics = Physics(rng, build, config)
    row = 0
    for shots in (9, 255):
        for ambient in (0.01, 0.05, 0.25):
            lanes = ambient_lanes(build)
            positions = {lane: 40 + (lane * 7) % 50 for lane in lanes}
            rates = physics.flat(ambient)
            for lane in lanes:
                physics.add_pulse(rates, lane, positions[lane], 3.0)
            builder.group(0, physics.shoot(rates, shots),
                          frame_start=row == 0, line_end=True)
            row += 1
    return builder.scene()


def reflector_positions(build):
    """Reflector centers between bins, near, mid and far in the gate."""
    return tuple(int(share * build.bins) + 0.3 for share in (0.3, 0.6, 0.88))


def build_review_hr2(build, seed):
    """A retroreflector swept from faint to far beyond saturation."""
    builder = SceneBuilder("review_hr2", build, seed)
    config = Config.reset(build).with_(cols=build.group, rows=3)
    builder.setup(0, config)
    physics = Physics(builder.rng, build, config)
    strengths = np.geomspace(0.1, 400.0, build.group)
    for row, position in enumerate(reflector_positions(build)):
        rates = physics.flat(0.0005)
        for lane, photons in enumerate(strengths):
            physics.add_pulse(rates, lane, position, photons, sigma=2.0)
        builder.group(0, physics.shoot(rates, 64), frame_start=row == 0,
                      line_end=True)
    return builder.scene()


def build_review_hr3(build, seed):
    """An error in mid-group for every cause, then a clean frame each time."""
    builder = SceneBuilder("review_hr3", build, seed)
    config = small_config(build, groups=2, rows=1)
    builder.setup(0, config)
    stream = builder.streams[0]
    rng = builder.rng
    physics = Physics(rng, build, config)

    def clean():
        for index in range(2):
            builder.group(0, plain_shots(rng, physics, build, 24,
                                         photons=1.0),
                          frame_start=index == 0, line_end=index == 1)

    def opened():
        """Group 0 sealed, then a few shots of hits in group 1."""
        builder.group(0, _group_hits(builder, 0), frame_start=True)
        builder.quiet(0)
        _partial(builder, 0, _group_hits(builder, 0, shots=3), spaced=False)

    clean()
    # Short line on group 0, long line on group 1, both full of hits
    builder.group(0, _group_hits(builder, 0), frame_start=True,
                  line_end=True)
    _leftovers(builder, 0)
    clean()
    opened()
    builder.group(0, _group_hits(builder, 0, shots=4), spaced=False)
    _leftovers(builder, 0)
    clean()
    # Truncation
    opened()
    _beat(builder, 0, hit_word(1, 300), FRAME_START | SHOT_END)
    builder.after_abort(0)
    builder.group(0, plain_shots(rng, physics, build, 24, photons=1.0))
    builder.group(0, plain_shots(rng, physics, build, 24, photons=1.0),
                  line_end=True)
    # Long frame, then too many shots
    _leftovers(builder, 0)
    clean()
    opened()
    _partial(builder, 0, [[] for _ in range(256 - 3)], spaced=False)
    _leftovers(builder, 0)
    clean()
    # Disable
    opened()
    builder.apb.write_on(0, len(stream.beats) - 2, head_address(0, CTRL), 0)
    _leftovers(builder, 0)
    builder.idle(0, 40)
    builder.apb.write(head_address(0, CTRL), 1, stream.next_cycle)
    stream.wait_until(builder.apb.next + 24)
    clean()
    # Overflow of the hit FIFO in mid-group, in a frame of its own geometry.
    # The beat that overflows is only known within a few, so the epoch ends
    # with a reset and the clean frame follows in the next one.
    drain(builder, 0)
    builder.arm_during(0, burst_config(build, rows=8), stream.next_cycle)
    stream.wait_until(builder.apb.next + 24)
    burst(builder, 0, 5)
    fill_hits(builder, 0, 70)
    check_and_reset(builder, 0, offsets=(STATUS,) + ERRORS)
    builder.setup(0, config)
    physics = Physics(rng, build, config)
    clean()
    return builder.scene()


def build_review_hr4(build, seed):
    """A head at the reference rate with the reference settings keeps up."""
    builder = SceneBuilder("review_hr4", build, seed)
    interval = REFERENCE_INTERVAL[build.group]
    cols = min(512, build.max_cols)
    config = Config.reset(build).with_(
        cols=cols, rows=2, window=8, echo_limit=min(3, build.echoes),
        pixel_gap=58)
    builder.setup(0, config)
    rng = builder.rng
    physics = Physics(rng, build, config)
    stream = builder.streams[0]
    groups = cols // build.group
    last_end = None
    for row in range(config.rows):
        for number in range(groups):
            shots = plain_shots(rng, physics, build, 64, ambient=0.002,
                                photons=rng.uniform(0.3, 2.0))
            while sum(max(1, len(s)) for s in shots) > interval - 16:
                shots.pop()
            length = sum(max(1, len(s)) for s in shots)
            start = None
            if last_end is not None:
                start = last_end + interval - length + 1
            builder.group(0, shots, frame_start=(row, number) == (0, 0),
                          line_end=number == groups - 1, start=start,
                          spaced=False)
            last_end = stream.last
    return builder.scene()


def build_review_hr5(build, seed):
    """Frames cut one after another, each with new settings, while the last
    group of the previous frame is still scanned and sent."""
    builder = SceneBuilder("review_hr5", build, seed)
    rng = builder.rng
    config = small_config(build, groups=2, rows=2)
    builder.setup(0, config)
    stream = builder.streams[0]
    settings = [
        dict(window=8, pixel_gap=20),
        dict(bin_shift=1, echo_limit=1, amp_shift=0),
        dict(window=2, t_min=400, min_run=1, pixel_gap=0),
        dict(amb_log2=3, count_min=2, width_level=100, pileup_level=1500),
        dict(window=5, echo_limit=build.echoes, amp_shift=6, pixel_gap=58),
    ]
    for number, changes in enumerate(settings):
        physics = Physics(rng, build, config)
        start = len(stream.beats)
        builder.group(0, plain_shots(rng, physics, build, 30,
                                     photons=rng.uniform(0.4, 3.0)),
                      frame_start=number == 0)
        # The last group is light, and the one before it done, so that the
        # truncating frame start certainly finds room for the abort seal.
        builder.quiet(0)
        builder.group(0, plain_shots(rng, physics, build, 8, ambient=0.0,
                                     photons=4.0,
                                     lanes=range(0, build.group, 5)),
                      line_end=True, spaced=False)
        config = config.with_(**changes)
        builder.arm_during(0, config, stream.cycles[start] + 30)
        stream.wait_until(builder.apb.next + 24)
        # The next frame starts right after the last group end: the open
        # group of row 1 is discarded without a beat, and the new settings
        # commit while the group before it is being scanned.
        _beat(builder, 0, hit_word(2, 90), FRAME_START | SHOT_END)
        builder.after_abort(0)
        if number == len(settings) - 1:
            for row in range(config.rows):
                for index in range(2):
                    builder.group(0, plain_shots(rng, physics, build, 30),
                                  line_end=index == 1)
    return builder.scene()
