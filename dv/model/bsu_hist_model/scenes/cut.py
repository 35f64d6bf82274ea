"""Frames cut by the next frame start, each followed by a valid frame."""

from ..config import Config
from ..fifo import group_interval
from ..ingress import FRAME_START, GROUP_END, SHOT_END
from ..scene import SceneError
from .builder import SceneBuilder, hit_word

# Earliest timestamp of any hit
LOW_STAMP = 40

# Share of a whole frame's hits that come from the lane's surface
SURFACE_SHARE = 0.6

# Runs of a cut frame and a whole frame in cut_chain, more than the hit
# FIFO has entries
CHAIN_RUNS = 72
CHAIN_SHOTS = 5

# Frames cut in a row in the runs of cut_run
RUN_CUTS = (2, 3, 4, 5)


def surface_stamp(build, lane):
    """Timestamp of a lane's surface, late in the gate.

    Every other hit of a lane comes before its surface, so each one changes
    the survivors at the surface and with them the echo. A hit that leaks
    from a cut frame or is lost from the next one therefore always shows.
    """
    top = min(400, build.bins - 16)
    return top - 48 - (11 * lane) % 48


def shot_words(rng, build, density=1.0, surface=True):
    """One beat per lane in lane order, a marker beat where a lane has no hit.

    With surface clear, every hit lies ahead of the lane's surface, as the
    hits of a cut frame do.
    """
    words = []
    for lane in range(build.group):
        edge = surface_stamp(build, lane)
        if surface and rng.random() < SURFACE_SHARE:
            stamp = edge + int(rng.integers(0, 4))
        else:
            stamp = int(rng.integers(LOW_STAMP, edge - 8))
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


def exact_group(builder, head, end, frame_start=False, line_end=False):
    """A group of hits on every beat from the next free cycle, its group end
    transferred in cycle end. The last shot may be short."""
    build = builder.build
    stream = builder.streams[head]
    length = end - stream.next_cycle + 1
    if length < build.group:
        raise SceneError(f"no room for a group ending at {end}")
    shots = dense_shots(builder.rng, build, length // build.group)
    if length % build.group:
        shots.append(shot_words(builder.rng, build)[:length % build.group])
    builder.group(head, shots, frame_start=frame_start, line_end=line_end,
                  spaced=False)


def group_ends(builder, head):
    """Cycles of the group ends that count, frame-start beats excluded."""
    stream = builder.streams[head]
    return [cycle for cycle, beat in zip(stream.cycles, stream.beats)
            if beat.tuser & GROUP_END and not beat.tuser & FRAME_START]


def check_spacing(builder, head, config):
    """Refuse the scene unless every group end keeps the rule.

    A frame start that cuts a frame is no group end, so the first group end
    after a cut is spaced from the last one before it.
    """
    interval = group_interval(builder.build, config)
    ends = group_ends(builder, head)
    for before, after in zip(ends, ends[1:]):
        if after - before < interval:
            raise SceneError(f"{builder.name}: group end at {after} is "
                             f"{after - before} cycles after the one before, "
                             f"the rule needs {interval}")


class CutHead:
    """Whole and cut frames of one head, numbered so that the frames that
    publish right ahead of a cut frame's discard group are marked."""

    def __init__(self, builder, head, config):
        self.builder = builder
        self.head = head
        self.config = config
        self.frames = 0
        builder.setup(head, config)

    def whole(self, density=1.0):
        full_frame(self.builder, self.head, self.config, density)
        self.frames += 1

    def exact(self, first_end):
        """A whole frame with its group ends exactly the rule apart, the
        first in cycle first_end."""
        build = self.builder.build
        interval = group_interval(build, self.config)
        groups = self.config.cols // build.group
        end = first_end
        for row in range(self.config.rows):
            for number in range(groups):
                exact_group(self.builder, self.head, end,
                            frame_start=(row, number) == (0, 0),
                            line_end=number == groups - 1)
                end += interval
        self.frames += 1

    def cut_first(self, shots, density=1.0):
        """A frame start and shots of group 0, then the next frame start."""
        self.builder.unpolled_frame(self.head, self.frames - 1)
        open_shots(self.builder, self.head,
                   dense_shots(self.builder.rng, self.builder.build, shots,
                               density, surface=False),
                   frame_start=True)
        self.frames += 1

    def cut_later(self, shots):
        """A frame with group 0 sealed at one beat a cycle, then shots of
        group 1."""
        build = self.builder.build
        self.builder.group(
            self.head,
            dense_shots(self.builder.rng, build,
                        rule_shots(build, self.config)),
            frame_start=True, spaced=False)
        open_shots(self.builder, self.head,
                   dense_shots(self.builder.rng, build, shots,
                               surface=False))
        self.frames += 1

    def last_end(self):
        return self.builder.group_ends[self.head]

    def scene(self):
        check_spacing(self.builder, self.head, self.config)
        return self.builder.scene()


def build_cut_reference(build, seed):
    """A frame cut after six shots between two frames at the reference pace."""
    builder = SceneBuilder("cut_reference", build, seed)
    config = Config.reset(build).with_(cols=build.group, rows=1,
                                       pixel_gap=58)
    head = CutHead(builder, 0, config)

    # Complete frame
    head.whole(density=0.9)

    # Six shots, 10 cycles after its group end
    builder.idle(0, 9)
    head.cut_first(6, density=0.9)

    # Cutting frame, whole
    head.whole(density=0.9)
    return head.scene()


def build_cut_dense(build, seed):
    """A frame of four hits cut 100 cycles before a dense frame."""
    builder = SceneBuilder("cut_dense", build, seed)
    config = Config.reset(build).with_(cols=build.group, rows=1)
    head = CutHead(builder, 0, config)
    stream = builder.streams[0]

    # Four shots
    builder.group(0, dense_shots(builder.rng, build, 4), frame_start=True,
                  line_end=True, spaced=False)
    head.frames += 1

    # The cut frame starts late enough that the group end of the frame after
    # it keeps the rule, which needs a few cycles at the default build.
    tail = 4 + 100 + 30 * build.group - 1
    builder.idle(0, max(0, group_interval(build, config) - tail - 1))
    builder.unpolled_frame(0, 0)
    stream.add(0, FRAME_START)
    for lane in range(4):
        stream.add(hit_word(lane, 60 + 20 * lane), 0)
    head.frames += 1

    # Thirty shots, 100 cycles after the last hit
    builder.idle(0, 99)
    builder.group(0, dense_shots(builder.rng, build, 30), frame_start=True,
                  line_end=True, spaced=False)
    head.frames += 1
    return head.scene()


def two_group_head(name, build, seed):
    builder = SceneBuilder(name, build, seed)
    config = Config.reset(build).with_(cols=2 * build.group, rows=1)
    return builder, CutHead(builder, 0, config)


def build_cut_shots(build, seed):
    """Frames cut after every shot count of their first group, then a cut
    right behind another cut, each followed by a whole frame."""
    builder, head = two_group_head("cut_shots", build, seed)
    head.whole()

    # Each cut frame publishes right behind the frame before it
    for count in range(rule_shots(build, head.config) + 1):
        head.cut_first(count)
        head.whole()

    # Two cuts in a row
    head.cut_first(3)
    head.cut_first(2)
    head.whole()
    return head.scene()


def build_cut_shots_later(build, seed):
    """Frames cut after every shot count of group 1, from right after the
    group end of group 0 to the last shot of group 1 without its group end."""
    builder, head = two_group_head("cut_shots_later", build, seed)
    head.whole()
    for count in range(rule_shots(build, head.config) + 1):
        head.cut_later(count)
        head.whole()
    return head.scene()


def build_cut_end_starts(build, seed):
    """A group end, then frame starts on the next two cycles."""
    builder, head = two_group_head("cut_end_starts", build, seed)
    head.whole()

    # Group 0 sealed, then a frame of one beat that ends no shot
    head.cut_later(0)
    head.cut_first(0)
    head.whole()
    return head.scene()


def build_cut_chain(build, seed):
    """Frames cut after five shots, each followed at once by a whole frame,
    with a hit in every cycle."""
    builder, head = two_group_head("cut_chain", build, seed)
    head.whole()
    for _ in range(CHAIN_RUNS):
        head.cut_first(CHAIN_SHOTS)
        head.whole()
    return head.scene()


def build_cut_chain_end_starts(build, seed):
    """GROUP earlier cuts in pairs, then a group end and one shot followed
    by frame starts on two cycles in a row."""
    builder, head = two_group_head("cut_chain_end_starts", build, seed)
    head.whole()
    for _ in range(build.group // 2):
        head.cut_first(CHAIN_SHOTS)
        head.cut_first(CHAIN_SHOTS)
        head.whole()
    head.cut_later(1)
    head.cut_first(0)
    head.whole()
    return head.scene()


def build_cut_run(build, seed):
    """Several frames cut in a row after a group end, and a frame whose first
    group end comes exactly the rule's interval after that group end."""
    builder, head = two_group_head("cut_run", build, seed)
    interval = group_interval(build, head.config)
    head.exact(builder.streams[0].next_cycle + interval - 1)
    for cuts in RUN_CUTS:
        start = head.last_end()
        for _ in range(cuts):
            head.cut_first(1)
        head.exact(start + interval)
    return head.scene()
