"""Directed scenes: worked examples, framing, errors and configuration."""

from ..config import BINNING, COUNTS, GEOMETRY, OUTPUT, Config
from ..ingress import FRAME_START, GROUP_END, SHOT_END
from ..regs import CTRL, ERRORS, LONG_LINE, SHORT_LINE, STATUS, head_address
from .builder import Physics, SceneBuilder, hit_word, plain_shots


def small_config(build, groups=2, rows=2, **changes):
    return Config.reset(build).with_(cols=groups * build.group, rows=rows,
                                     **changes)


def clean_frame(builder, head, shots=24, **kwargs):
    """A whole frame of surfaces and ambient light."""
    build = builder.build
    config = builder.configs[head]
    physics = Physics(builder.rng, build, config)

    def pixels(row, number):
        return plain_shots(builder.rng, physics, build, shots, **kwargs)

    builder.frame(head, pixels, shots)


def background_heads(builder, frames=1):
    """Clean frames on every head but head 0, to show the heads are apart."""
    for head in range(1, builder.build.num_heads):
        builder.setup(head, small_config(builder.build, rows=1))
        for _ in range(frames):
            clean_frame(builder, head, shots=16)
    # Head 0 starts once the set-up writes are done, so that writes placed
    # on its beats find the bus free.
    builder.streams[0].wait_until(builder.apb.next + 24)


def build_hand_worked(build, seed):
    """Pixels small enough to work through by hand."""
    builder = SceneBuilder("hand_worked", build, seed)
    config = Config.reset(build).with_(cols=build.group, rows=1)
    builder.setup(0, config)
    builder.latency = True
    shots = []
    for shot in range(20):
        hits = [(1, 200)]
        if shot < 8:
            hits.append((2, 120))
        elif shot < 12:
            hits.append((2, 121))
        if shot < 10:
            hits.append((3, 80))
        elif shot < 18:
            hits.append((3, 300))
        shots.append(sorted(hits, key=lambda hit: hit[1]))
    builder.group(0, shots, frame_start=True, line_end=True)
    return builder.scene()


def _group_hits(builder, head, shots=12):
    """Shots of a group in which most lanes see a surface of their own."""
    rng = builder.rng
    build = builder.build
    shift = builder.configs[head].bin_shift
    result = []
    for _ in range(shots):
        hits = []
        for lane in range(build.group):
            if rng.random() < 0.6:
                position = (40 + 13 * lane) % (build.bins - 8) + 8
                stamp = (position + int(rng.integers(0, 2))) << shift
                hits.append((lane, stamp))
        result.append(sorted(hits, key=lambda hit: hit[1]))
    return result


def _partial(builder, head, shots, spaced=True, frame_start=False):
    """Shots of a group without its group end."""
    stream = builder.streams[head]
    if spaced:
        stream.wait_until(builder.spaced_start(head, shots))
    first = True
    for hits in shots:
        words = [hit_word(*hit) for hit in hits] or [0]
        for index, word in enumerate(words):
            tuser = SHOT_END if index == len(words) - 1 else 0
            if first and frame_start:
                tuser |= FRAME_START
            first = False
            stream.add(word, tuser)
    return len(stream.beats) - 1


def _beat(builder, head, tdata, tuser, gap=0):
    return builder.streams[head].add(tdata, tuser, gap)


def _gap_reads(builder, head, *offsets):
    """Reads between frames, clear of the head's beats."""
    stream = builder.streams[head]
    cycle = stream.next_cycle + 24
    for offset in offsets:
        builder.apb.read(head_address(head, offset), cycle)
        cycle = None
    stream.wait_until(builder.apb.next + 24)


def _leftovers(builder, head, count=3):
    """Beats of a frame that was cut, which the head must discard."""
    builder.after_abort(head)
    for number in range(count):
        _beat(builder, head, hit_word(number % builder.build.group, 100),
              SHOT_END | GROUP_END)


def apb_errors(builder):
    """Accesses that must end with pslverr and change nothing."""
    build = builder.build
    apb = builder.apb
    absent = head_address(build.num_heads, CTRL) if build.num_heads < 4 \
        else 0x500
    apb.write(0x010, 1)
    apb.read(0x0F0)
    apb.write(absent, 1)
    apb.read(absent)
    apb.write(0x000, 0)
    apb.write(head_address(0, STATUS), 0)
    apb.write(head_address(0, 0x44), 0)
    apb.write(head_address(0, CTRL), 1, strobes=0x7)
    apb.write(head_address(0, GEOMETRY), (build.group + 1) | 4 << 16)
    apb.write(head_address(0, GEOMETRY), build.group | 0 << 16)
    apb.write(head_address(0, BINNING), 9 << 8 | 5 << 16)
    apb.write(head_address(0, BINNING), (build.max_bin_shift + 1)
              | 4 << 8 | 5 << 16)
    apb.write(head_address(0, COUNTS), 4 | 4 << 8 | 0 << 16)
    apb.write(head_address(0, OUTPUT), 4 | (build.echoes + 1) << 4)
    apb.read(head_address(0, GEOMETRY))
    apb.read(head_address(0, 0x0C))


def build_errors(build, seed):
    """Every framing error at the first group, in mid-frame and at the end."""
    builder = SceneBuilder("errors", build, seed)
    config = small_config(build)
    apb_errors(builder)
    builder.setup(0, config)
    background_heads(builder)
    head = 0
    groups = 2

    def frame_until(stop_row, stop_group, started=False):
        """Complete groups of the frame up to (not including) a position."""
        for row in range(config.rows):
            for number in range(groups):
                if (row, number) == (stop_row, stop_group):
                    return
                builder.group(head, _group_hits(builder, head),
                              frame_start=(row, number) == (0, 0)
                              and not started,
                              line_end=number == groups - 1)

    def enable_again():
        stream = builder.streams[head]
        builder.apb.write(head_address(head, CTRL), 1, stream.next_cycle)
        stream.wait_until(builder.apb.next + 24)

    def truncate():
        """A frame start in the group in progress, on a beat with a hit."""
        _beat(builder, head, hit_word(2, 150), FRAME_START | SHOT_END)
        builder.after_abort(head)

    # Short line in the group of the frame-start beat, and in row 1
    for row in (0, 1):
        frame_until(row, 0)
        error = builder.group(head, _group_hits(builder, head),
                              frame_start=row == 0, line_end=True)
        if row == 0:
            # Clear the counter in the error's event cycle: it ends at 1
            _beat(builder, head, 0, SHOT_END)
            clear = _beat(builder, head, 0, SHOT_END)
            builder.apb.write_on(head, clear,
                                 head_address(head, ERRORS[SHORT_LINE - 1]), 0)
            assert clear == error + 2
        _leftovers(builder, head)
        _gap_reads(builder, head, STATUS, ERRORS[SHORT_LINE - 1])

    # Long line at the end of row 0 and at the frame's last group
    for row in (0, 1):
        frame_until(row, 1)
        builder.group(head, _group_hits(builder, head), line_end=False)
        _leftovers(builder, head)
        _gap_reads(builder, head, STATUS, ERRORS[LONG_LINE - 1])

    # Truncation inside the first group, then in the frame's last group
    _partial(builder, head, _group_hits(builder, head, shots=3),
             frame_start=True)
    truncate()
    frame_until(2, 0, started=True)
    frame_until(1, 1)
    builder.quiet(head)
    _partial(builder, head, _group_hits(builder, head, shots=2), spaced=False)
    truncate()
    frame_until(2, 0, started=True)

    # Too many shots: a shot end in group 0, a group end in row 0 group 1.
    # The first frame is cut in its first group and publishes right behind
    # the frame before, so that frame must be done and polled first.
    builder.quiet(head)
    shots = [[] for _ in range(255)] + [[(3, 90)]]
    _partial(builder, head, [[(1, 70)]] + shots[1:], frame_start=True)
    _leftovers(builder, head)
    frame_until(0, 1)
    builder.group(head, shots, line_end=True)
    _leftovers(builder, head)
    _gap_reads(builder, head, STATUS)

    # Disable on a beat in mid-group, then on a frame-start beat
    frame_until(0, 1)
    beat = _partial(builder, head, _group_hits(builder, head, shots=2))
    builder.apb.write_on(head, beat - 3, head_address(head, CTRL), 0)
    _leftovers(builder, head)
    builder.idle(head, 40)
    enable_again()
    frame_until(0, 1)
    start = len(builder.streams[head].beats)
    _partial(builder, head, _group_hits(builder, head, shots=2),
             frame_start=True)
    builder.apb.write_on(head, start, head_address(head, CTRL), 0)
    _leftovers(builder, head)
    builder.idle(head, 40)
    enable_again()

    # Disable by a write that is not placed on a beat, between groups
    frame_until(0, 1)
    builder.idle(head, 60)
    builder.apb.write(head_address(head, CTRL), 0,
                      builder.streams[head].next_cycle)
    builder.apb.write(head_address(head, CTRL), 1)
    builder.streams[head].wait_until(builder.apb.next + 24)
    _leftovers(builder, head)
    _gap_reads(builder, head, STATUS, ERRORS[6])

    # A stray line after a complete frame, with ENABLE set and clear
    frame_until(2, 0)
    _leftovers(builder, head)
    _gap_reads(builder, head, STATUS, ERRORS[3])
    frame_until(2, 0)
    builder.idle(head, 30)
    builder.apb.write(head_address(head, CTRL), 0,
                      builder.streams[head].next_cycle)
    builder.streams[head].wait_until(builder.apb.next + 24)
    _leftovers(builder, head, 1)
    builder.idle(head, 30)
    builder.apb.write(head_address(head, CTRL), 1,
                      builder.streams[head].next_cycle)
    builder.streams[head].wait_until(builder.apb.next + 24)
    _leftovers(builder, head, 2)

    # A clean frame at the end, checked whole, then the head-error interrupt
    frame_until(2, 0)
    builder.irq_bits = 0x10
    return builder.scene()
