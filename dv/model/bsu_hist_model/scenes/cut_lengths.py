"""Runs of every length from 4 to 16 frames cut in a row between two group ends."""

from ..config import Config
from ..fifo import group_interval
from ..ingress import FRAME_START, GROUP_END, LINE_END, SHOT_END
from .builder import SceneBuilder, hit_word
from .cut import CutHead, LOW_STAMP, dense_shots, rule_shots, surface_stamp

# Cut frames in each run. The first run at the reference pace is six frames
# of one beat, the rest go from four to sixteen and then far past the hit
# FIFO's depth.
REFERENCE_RUNS = (6,) + tuple(range(4, 17)) + (80,)
DENSE_RUNS = tuple(range(4, 17)) + (80,)


def cut_beat(builder, head, hit):
    """A frame of one beat: its frame start, with or without a hit ahead of
    every surface, ending no shot."""
    rng = builder.rng
    lane = int(rng.integers(0, builder.build.group))
    stamp = int(rng.integers(LOW_STAMP, surface_stamp(builder.build, lane) - 8))
    word = hit_word(lane, stamp) if hit else lane << 14
    builder.streams[head].add(word, FRAME_START)


def reference_frame(builder, head, config, density):
    """A frame-start beat without a hit, then the rule's shots at one beat a
    cycle, group end and line end on the last beat."""
    stream = builder.streams[head]
    stream.add(0, FRAME_START)
    shots = dense_shots(builder.rng, builder.build,
                        rule_shots(builder.build, config), density)
    for number, words in enumerate(shots):
        for index, word in enumerate(words):
            tuser = 0
            if index == len(words) - 1:
                tuser = SHOT_END
                if number == len(shots) - 1:
                    tuser |= GROUP_END | LINE_END
            stream.add(word, tuser)
    builder.group_ends[head] = stream.last


def build_cut_run_reference(build, seed):
    """Runs of one-beat frames, each cut by the next frame start, right after
    a whole frame's group end at the reference pace. The whole frame after
    each run starts in the cycle after the run's last beat."""
    builder = SceneBuilder("cut_run_reference", build, seed)
    config = Config.reset(build).with_(cols=build.group, rows=1,
                                       pixel_gap=58)
    head = CutHead(builder, 0, config)
    reference_frame(builder, 0, config, 0.9)
    head.frames += 1
    for cuts in REFERENCE_RUNS:
        for _ in range(cuts):
            builder.unpolled_frame(0, head.frames - 1)
            cut_beat(builder, 0, builder.rng.random() < 0.5)
            head.frames += 1
        reference_frame(builder, 0, config, 0.9)
        head.frames += 1
    return head.scene()


def build_cut_run_dense(build, seed):
    """Runs of cut frames with a hit in every cycle, of none, one or two
    shots each, after a group end. The frame after each run has its first
    group end exactly the rule's interval after that group end."""
    builder = SceneBuilder("cut_run_dense", build, seed)
    config = Config.reset(build).with_(cols=2 * build.group, rows=1)
    head = CutHead(builder, 0, config)
    interval = group_interval(build, config)
    head.exact(builder.streams[0].next_cycle + interval - 1)
    for cuts in DENSE_RUNS:
        start = head.last_end()
        for number in range(cuts):
            head.cut_first(0 if cuts > 16 else number % 3)
        head.exact(start + interval)
    return head.scene()
