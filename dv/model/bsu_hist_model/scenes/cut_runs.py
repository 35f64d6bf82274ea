"""Runs of frames cut one after another between two group ends."""

from ..config import Config
from ..fifo import LATENCY_MARGIN, group_interval, latency_bound
from ..ingress import FRAME_START
from ..scene import SceneError
from .builder import SceneBuilder
from .cut import (CutHead, check_spacing, dense_shots, open_shots,
                  rule_shots, shot_words)

# Share of the beats of a whole frame that carry a hit at the reference pace
REFERENCE_DENSITY = 0.9

# One-beat cuts of the filed case, in cycles 1 to 6 after a group end
FILED_CUTS = 6

# Runs of one-beat cuts at the reference pace, one scene each
REFERENCE_RUNS = {
    "cut_runs_4": 4,
    "cut_runs_5": 5,
    "cut_runs_8": 8,
    "cut_runs_16": 16,
    "cut_runs_64": 64,
}

# Cut frames at a beat every cycle, taken in turn: a frame-start beat with a
# hit or without one, a few beats of the first shot, or a few whole shots
MIXED = ("hit", "marker", "beats", "hit", "shots", "marker", "beats", "hit",
         "marker")

# Beats of a "beats" cut and shots of a "shots" cut
CUT_BEATS = 3
CUT_SHOTS = 3

# Cuts of cut_runs_long, more than the hit FIFO has entries
LONG_RUN = 96

# Cuts of the two heads in cut_runs_two_heads, in the same cycles
TWO_HEAD_RUNS = (8, 16)

# Light frames of cut_runs_stall. With the output held low the model only
# knows the FIFO fill from its bounds, which place everything of a group
# that is not certainly done in the hit FIFO, so a group keeps well below
# its 64 entries.
LIGHT_SHOTS = 6
LIGHT_LANES = 8

# Cuts of cut_runs_stall
STALL_RUN = ("hit", "marker", "beats", "hit", "marker", "beats")

# Runs of cut_run_reference and cut_run_dense, every length from four to
# sixteen and one far past the hit FIFO's depth
LENGTH_RUNS = tuple(range(4, 17)) + (80,)


def mixed_run(count):
    return [MIXED[number % len(MIXED)] for number in range(count)]


def gap_runs():
    """Runs of cut_runs_gaps. An "end" cut holds every beat of its group but
    the group end, in whose cycle the next frame starts."""
    return [mixed_run(4), ["end"] + mixed_run(4), mixed_run(8),
            mixed_run(15) + ["end"]]


def reference_config(build):
    return Config.reset(build).with_(cols=build.group, rows=1, pixel_gap=58)


def dense_config(build):
    return Config.reset(build).with_(cols=2 * build.group, rows=1)


class RunHead(CutHead):
    """Whole frames of one head and the runs of cut frames between them."""

    def __init__(self, builder, head, config):
        super().__init__(builder, head, config)
        self.cuts = 0

    @property
    def stream(self):
        return self.builder.streams[self.head]

    def reference(self):
        """A frame-start beat without a hit, then one group of the rule's
        shots at the reference density, group end and line end last."""
        build = self.builder.build
        self.stream.add(0, FRAME_START)
        shots = dense_shots(self.builder.rng, build,
                            rule_shots(build, self.config),
                            REFERENCE_DENSITY)
        self.builder.group(self.head, shots, line_end=True, spaced=False)
        self.frames += 1

    def light(self):
        """A frame of one group with hits on a few lanes only."""
        build = self.builder.build
        step = build.group // LIGHT_LANES
        shots = [shot_words(self.builder.rng, build)[::step]
                 for _ in range(LIGHT_SHOTS)]
        self.builder.group(self.head, shots, frame_start=True,
                           line_end=True, spaced=False)
        self.frames += 1

    def cut(self, kind):
        """One frame cut in its first group by the next frame start."""
        build = self.builder.build
        rng = self.builder.rng
        self.builder.unpolled_frame(self.head, self.frames - 1)
        if kind in ("hit", "marker"):
            lane = self.cuts % build.group
            word = shot_words(rng, build, surface=False)[lane]
            word = word if kind == "hit" else lane << 14
            self.stream.add(word, FRAME_START)
        elif kind == "beats":
            words = shot_words(rng, build, surface=False)[:CUT_BEATS]
            for number, word in enumerate(words):
                self.stream.add(word, FRAME_START if number == 0 else 0)
        elif kind == "shots":
            open_shots(self.builder, self.head,
                       dense_shots(rng, build, CUT_SHOTS, surface=False),
                       frame_start=True)
        elif kind == "end":
            shots = dense_shots(rng, build, rule_shots(build, self.config),
                                surface=False)
            open_shots(self.builder, self.head, shots[:-1], frame_start=True)
            for word in shots[-1][:-1]:
                self.stream.add(word, 0)
        else:
            raise SceneError(f"unknown cut {kind!r}")
        self.frames += 1
        self.cuts += 1

    def run(self, kinds):
        for kind in kinds:
            self.cut(kind)


def alternate(count):
    """One-beat cuts, the first of every two with a hit."""
    return ["hit" if number % 2 == 0 else "marker" for number in range(count)]


def reference_run(name, build, seed, cuts):
    builder = SceneBuilder(name, build, seed)
    head = RunHead(builder, 0, reference_config(build))
    head.reference()
    head.run(alternate(cuts))
    head.reference()
    return head.scene()


def build_cut_runs_filed(build, seed):
    """Six one-beat frames cut in the cycles after a group end at the
    reference pace, then a whole frame."""
    return reference_run("cut_runs_filed", build, seed, FILED_CUTS)


def reference_builder(name):
    cuts = REFERENCE_RUNS[name]

    def build_scene(build, seed):
        return reference_run(name, build, seed, cuts)

    build_scene.__doc__ = (f"{cuts} one-beat frames cut in a row at the "
                           "reference pace.")
    return build_scene


def build_cut_runs_gaps(build, seed):
    """Runs of 4, 5, 8 and 16 cuts of every kind in the gaps between whole
    frames, at a beat every cycle."""
    builder = SceneBuilder("cut_runs_gaps", build, seed)
    head = RunHead(builder, 0, dense_config(build))
    head.whole()
    for kinds in gap_runs():
        head.run(kinds)
        head.whole()
    return head.scene()


def build_cut_runs_long(build, seed):
    """A run of many short cuts between two whole frames, at a beat every
    cycle."""
    builder = SceneBuilder("cut_runs_long", build, seed)
    head = RunHead(builder, 0, dense_config(build))
    head.whole()
    head.run(mixed_run(LONG_RUN))
    head.whole()
    return head.scene()


def build_cut_runs_two_heads(build, seed):
    """Heads 0 and 1 with the same runs of cuts in the same cycles."""
    if build.num_heads < 2:
        raise SceneError("cut_runs_two_heads needs two heads")
    builder = SceneBuilder("cut_runs_two_heads", build, seed)
    heads = [RunHead(builder, number, dense_config(build))
             for number in range(2)]

    # Both heads start together once both are set up
    start = max(head.stream.next_cycle for head in heads)
    for head in heads:
        head.stream.wait_until(start)
    for head in heads:
        head.whole()
        for count in TWO_HEAD_RUNS:
            head.run(mixed_run(count))
            head.whole()
    for head in heads:
        if head.stream.cycles != heads[0].stream.cycles:
            raise SceneError("the two heads' beats are not in the same cycles")
        check_spacing(builder, head.head, head.config)
    return builder.scene()


def build_cut_runs_stall(build, seed):
    """Cuts between two light frames while the output is held low.

    The model can only be certain of the room under back-pressure when
    each cut comes once the groups before the one before it are certainly
    done, so the cuts of this run are spaced by twice the latency bound.
    """
    builder = SceneBuilder("cut_runs_stall", build, seed)
    config = Config.reset(build).with_(cols=build.group, rows=1)
    head = RunHead(builder, 0, config)
    head.light()

    # Output held low from the cycle after the group end for one latency
    hold = latency_bound(build, config) + LATENCY_MARGIN
    end = builder.group_ends[0]
    builder.sinks[0][-1] = f"stall {end + 1} {end + hold}"

    for number, kind in enumerate(STALL_RUN):
        if number:
            builder.idle(0, 2 * hold)
        head.cut(kind)
    head.light()
    return head.scene()


def build_cut_run_reference(build, seed):
    """Runs of one-beat cut frames of every length, each right after a whole
    frame's group end at the reference pace and followed at once by the next
    whole frame."""
    builder = SceneBuilder("cut_run_reference", build, seed)
    head = RunHead(builder, 0, reference_config(build))
    head.reference()
    for cuts in (FILED_CUTS,) + LENGTH_RUNS:
        head.run(alternate(cuts))
        head.reference()
    return head.scene()


def build_cut_run_dense(build, seed):
    """Runs of cut frames of every length with a hit in every cycle, of none,
    one or two shots each, after a group end. The frame after each run has
    its first group end exactly the rule's interval after that group end."""
    builder = SceneBuilder("cut_run_dense", build, seed)
    config = dense_config(build)
    head = RunHead(builder, 0, config)
    interval = group_interval(build, config)
    head.exact(builder.streams[0].next_cycle + interval - 1)
    for cuts in LENGTH_RUNS:
        start = head.last_end()
        for number in range(cuts):
            head.cut_first(0 if cuts > 16 else number % 3)
        head.exact(start + interval)
    return head.scene()
