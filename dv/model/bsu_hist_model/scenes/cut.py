"""Frames cut by the next frame start, each followed by a valid frame."""

from ..config import Config
from ..fifo import group_interval
from ..ingress import FRAME_START, SHOT_END
from .builder import SceneBuilder, hit_word

# Shots of the group that cut_shots cuts after every count from 0 on
CUT_GROUP_SHOTS = 8


def shot_words(rng, build, density=1.0, surface=False):
    """One beat per lane in lane order, a marker beat where a lane has no hit.

    With surface set, half of the hits come from a surface at a range of
    the lane's own, so that the pixels report echoes.
    """
    high = min(400, build.bins - 16)
    words = []
    for lane in range(build.group):
        stamp = int(rng.integers(40, high + 1))
        if surface and rng.random() < 0.5:
            stamp = 60 + (37 * lane) % (high - 80) + int(rng.integers(0, 4))
        if rng.random() < density:
            words.append(hit_word(lane, stamp))
        else:
            words.append(lane << 14)
    return words


def dense_shots(rng, build, count, density=1.0, surface=True):
    return [shot_words(rng, build, density, surface) for _ in range(count)]


def rule_shots(build, config):
    """Shots of one beat a cycle that span the rule's interval."""
    return -(-group_interval(build, config) // build.group)


def open_shots(builder, head, shots, frame_start=False):
    """Beats of shots without a group end. A frame start without shots
    sends one beat that ends no shot."""
    stream = builder.streams[head]
    if not shots and frame_start:
        stream.add(hit_word(0, 60), FRAME_START)
        return
    for number, words in enumerate(shots):
        for index, word in enumerate(words):
            tuser = SHOT_END if index == len(words) - 1 else 0
            if frame_start and number == 0 and index == 0:
                tuser |= FRAME_START
            stream.add(word, tuser)


def full_frame(builder, head, config, density=1.0, surface=True):
    """Every group at one beat a cycle, each group end at the rule."""
    build = builder.build
    groups = config.cols // build.group
    for row in range(config.rows):
        for number in range(groups):
            shots = dense_shots(builder.rng, build,
                                rule_shots(build, config), density, surface)
            builder.group(head, shots, frame_start=(row, number) == (0, 0),
                          line_end=number == groups - 1, spaced=False)


def build_cut_reference(build, seed):
    """A frame cut after six shots between two frames at the reference pace."""
    builder = SceneBuilder("cut_reference", build, seed)
    config = Config.reset(build).with_(cols=build.group, rows=1,
                                       pixel_gap=58)
    builder.setup(0, config)
    rng = builder.rng

    # Complete frame
    full_frame(builder, 0, config, density=0.9, surface=False)

    # Six shots, 10 cycles after its group end
    builder.idle(0, 9)
    builder.unpolled_frame(0, 0)
    open_shots(builder, 0, dense_shots(rng, build, 6, 0.9, surface=False),
               frame_start=True)

    # Cutting frame, whole
    full_frame(builder, 0, config, density=0.9, surface=False)
    return builder.scene()


def build_cut_dense(build, seed):
    """A frame of four hits cut 100 cycles before a dense frame."""
    builder = SceneBuilder("cut_dense", build, seed)
    config = Config.reset(build).with_(cols=build.group, rows=1)
    builder.setup(0, config)
    rng = builder.rng
    stream = builder.streams[0]

    # Four shots
    builder.group(0, dense_shots(rng, build, 4), frame_start=True,
                  line_end=True, spaced=False)

    # The cut frame starts late enough that the group end of the frame after
    # it keeps the rule, which needs a few cycles at the default build.
    tail = 4 + 100 + 30 * build.group - 1
    builder.idle(0, max(0, group_interval(build, config) - tail - 1))
    builder.unpolled_frame(0, 0)
    stream.add(0, FRAME_START)
    for lane in range(4):
        stream.add(hit_word(lane, 60 + 40 * lane), 0)

    # Thirty shots, 100 cycles after the last hit
    builder.idle(0, 99)
    builder.group(0, dense_shots(rng, build, 30), frame_start=True,
                  line_end=True, spaced=False)
    return builder.scene()


def build_cut_shots(build, seed):
    """Frames cut after every shot count of their first group and of a
    later group, then a cut right behind another cut."""
    builder = SceneBuilder("cut_shots", build, seed)
    config = Config.reset(build).with_(cols=2 * build.group, rows=1)
    builder.setup(0, config)
    rng = builder.rng
    frames = 0

    full_frame(builder, 0, config)
    frames += 1

    # Cuts in group 0, each published right behind the frame before it
    for count in range(CUT_GROUP_SHOTS + 1):
        builder.unpolled_frame(0, frames - 1)
        open_shots(builder, 0, dense_shots(rng, build, count),
                   frame_start=True)
        full_frame(builder, 0, config)
        frames += 2

    # Cuts in group 1, after group 0 is sealed
    for count in range(CUT_GROUP_SHOTS + 1):
        builder.group(0, dense_shots(rng, build, rule_shots(build, config)),
                      frame_start=True, spaced=False)
        open_shots(builder, 0, dense_shots(rng, build, count))
        full_frame(builder, 0, config)
        frames += 2

    # Two cuts in a row
    builder.unpolled_frame(0, frames - 1)
    builder.unpolled_frame(0, frames)
    open_shots(builder, 0, dense_shots(rng, build, 3), frame_start=True)
    open_shots(builder, 0, dense_shots(rng, build, 2), frame_start=True)
    full_frame(builder, 0, config)
    return builder.scene()
