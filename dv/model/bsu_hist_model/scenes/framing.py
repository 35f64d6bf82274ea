"""Directed scenes on hit judgement, ENABLE, commits and frame sequences."""

from ..config import BINNING, OUTPUT, Config
from ..ingress import FRAME_START, SHOT_END
from ..regs import ARM, CTRL, STATUS, head_address
from ..fifo import latency_bound
from .builder import Physics, SceneBuilder, hit_word, plain_shots
from .directed import (_beat, _gap_reads, _group_hits, _leftovers,
                       background_heads, small_config)


def build_hit_discards(build, seed):
    """Double hits, hits beyond the last bin and bad lanes, also on markers."""
    builder = SceneBuilder("hit_discards", build, seed)
    config = small_config(build, rows=1, bin_shift=2)
    builder.setup(0, config)
    background_heads(builder)
    beyond = build.bins << 2
    bad = build.group if build.group < 32 else None
    lane = build.group - 1

    shots = []
    # The frame-start beat's hit is beyond the last bin, and the lane's
    # second hit in that shot is a double hit.
    shots.append([hit_word(0, beyond + 5), hit_word(0, 40), hit_word(1, 44)])
    for number in range(10):
        words = [hit_word(lane, 400 + 4 * number), hit_word(lane, 404)]
        if bad is not None:
            words.append(hit_word(bad + number % (32 - bad), 200))
        words.append(hit_word(2, 300))
        words.append(hit_word(2, beyond + 100))
        shots.append(words)
    # A lane may hit again in the next shot, and a group end carries a hit
    shots.append([hit_word(1, 44)])
    shots.append([hit_word(1, 48), hit_word(1, 52)])
    builder.group(0, shots, frame_start=True)

    second = []
    for number in range(12):
        words = [hit_word(3, 600 + number % 3), hit_word(4, beyond - 1)]
        if number % 4 == 0:
            words.append(hit_word(4, 640))
        second.append(words)
    # The group end's own hit is a double hit of lane 3
    second.append([hit_word(3, 600), hit_word(3, 604)])
    builder.group(0, second, line_end=True)

    # An abort clears the lane record: the truncating frame start hits lane 5
    # again in the same shot and is accepted.
    builder.quiet(0)
    builder.group(0, [[hit_word(5, 100)] for _ in range(6)], frame_start=True)
    _beat(builder, 0, hit_word(5, 120), 0)
    _beat(builder, 0, hit_word(5, 124), FRAME_START | SHOT_END)
    builder.after_abort(0)
    builder.group(0, [[hit_word(5, 128)] for _ in range(8)], line_end=False)
    builder.group(0, [[hit_word(6, 128)] for _ in range(8)], line_end=True)
    return builder.scene()


def build_enable_toggle(build, seed):
    """ENABLE cleared and set around frame starts, group ends and frames."""
    builder = SceneBuilder("enable_toggle", build, seed)
    config = small_config(build)
    builder.setup(0, config, enable=False)
    background_heads(builder)
    apb = builder.apb
    stream = builder.streams[0]
    ctrl = head_address(0, CTRL)

    def frame(started=False, stop=None):
        for row in range(config.rows):
            for number in range(2):
                if (row, number) == stop:
                    return
                builder.group(0, _group_hits(builder, 0),
                              frame_start=(row, number) == (0, 0)
                              and not started,
                              line_end=number == 1)

    # A frame start while disabled is dropped, and so is its frame
    frame(stop=(0, 1))
    _gap_reads(builder, 0, STATUS)

    # ENABLE set by a write placed on the next frame-start beat
    start = len(stream.beats)
    frame()
    apb.write_on(0, start, ctrl, 1)
    _gap_reads(builder, 0, STATUS)

    # Cleared on a group-end beat: the open group is discarded with it
    frame(stop=(1, 0))
    end = builder.group(0, _group_hits(builder, 0))
    apb.write_on(0, end, ctrl, 0)
    _leftovers(builder, 0)
    stream.wait(30)
    apb.write(ctrl, 1, stream.next_cycle)
    stream.wait_until(apb.next + 24)

    # Cleared on the beat after a group end: the open group has no beat yet
    frame(stop=(0, 1))
    after = _beat(builder, 0, hit_word(3, 90), SHOT_END)
    apb.write_on(0, after, ctrl, 0)
    _leftovers(builder, 0)
    stream.wait(30)
    apb.write(ctrl, 1, stream.next_cycle)
    stream.wait_until(apb.next + 24)

    # Set one beat late: the frame start is dropped and the head stays out
    apb.write(ctrl, 0, stream.next_cycle + 20)
    stream.wait_until(apb.next + 24)
    start = len(stream.beats)
    frame(stop=(0, 1))
    apb.write_on(0, start + 1, ctrl, 1)
    _gap_reads(builder, 0, STATUS)

    # Cleared and set again between two frames
    frame()
    stream.wait(30)
    apb.write(ctrl, 0, stream.next_cycle)
    apb.write(ctrl, 1)
    stream.wait_until(apb.next + 24)
    frame()
    # A disable raises no head-error interrupt, so wait for frame done
    builder.irq_bits = 0x01
    return builder.scene()


def build_commit_race(build, seed):
    """Shadow and ARM writes in the acceptance and commit cycles."""
    builder = SceneBuilder("commit_race", build, seed)
    base = small_config(build, groups=1, rows=1)
    builder.setup(0, base)
    background_heads(builder)
    apb = builder.apb
    stream = builder.streams[0]
    binning = head_address(0, BINNING)
    output = head_address(0, OUTPUT)
    arm = head_address(0, ARM)
    # Bin 600 is beyond the last bin at BIN_SHIFT 0 for BINS 512 and 256
    stamp = min(build.bins + 88, 0x3FFF)

    def frame(config, writes=()):
        """One-group frame whose first two beats are one cycle apart."""
        builder.configs[0] = config
        shots = [[hit_word(1, stamp), hit_word(2, 64)]] + \
            _group_hits(builder, 0)[1:]
        start = len(stream.beats)
        builder.group(0, shots, frame_start=True, line_end=True)
        for offset, addr, data in writes:
            apb.write_on(0, start + offset, addr, data)

    shifted = base.with_(bin_shift=1)
    frame(base)

    # ARM set in a gap, the shift written in the acceptance cycle: committed
    apb.write(arm, 1, stream.next_cycle + 20)
    stream.wait_until(apb.next + 24)
    frame(shifted, [(0, binning, shifted.words()[BINNING])])

    # A shadow write in the commit cycle waits for the next commit
    limited = shifted.with_(echo_limit=1)
    apb.write(arm, 1, stream.next_cycle + 20)
    stream.wait_until(apb.next + 24)
    frame(shifted, [(1, output, limited.words()[OUTPUT])])
    _gap_reads(builder, 0, ARM, OUTPUT)

    # Unarmed: the committed set stays even though the shadow differs
    frame(shifted)

    # ARM in the acceptance cycle commits; ARM again in the commit cycle of
    # the next frame stays set, so the frame after that commits once more.
    frame(limited, [(0, arm, 1)])
    apb.write(arm, 1, stream.next_cycle + 20)
    stream.wait_until(apb.next + 24)
    frame(limited, [(1, arm, 1)])
    _gap_reads(builder, 0, ARM)
    apb.write(binning, base.words()[BINNING], stream.next_cycle + 20)
    stream.wait_until(apb.next + 24)
    frame(limited.with_(bin_shift=0))
    _gap_reads(builder, 0, ARM)
    frame(limited.with_(bin_shift=0))
    return builder.scene()


FIELD_STEPS = [
    ("cols", lambda build: 2 * build.group),
    ("rows", lambda build: 2),
    ("bin_shift", lambda build: 1),
    ("window", lambda build: 8),
    ("amb_log2", lambda build: 3),
    ("t_min", lambda build: 300),
    ("count_min", lambda build: 2),
    ("survival_min", lambda build: 12),
    ("min_run", lambda build: 5),
    ("width_level", lambda build: 100),
    ("pileup_level", lambda build: 1500),
    ("amp_shift", lambda build: 0),
    ("echo_limit", lambda build: 1),
    ("pixel_gap", lambda build: 58),
    ("amb_log2", lambda build: 6),
]


def build_reconfig(build, seed):
    """One field changed at every frame start, frames without blanking."""
    builder = SceneBuilder("reconfig", build, seed)
    config = small_config(build, groups=1, rows=1)
    builder.setup(0, config)
    background_heads(builder)
    stream = builder.streams[0]
    rng = builder.rng
    configs = [config]
    for name, value in FIELD_STEPS:
        configs.append(configs[-1].with_(**{name: value(build)}))
    configs.append(small_config(build, groups=1, rows=1, bin_shift=2,
                                window=2, amb_log2=4, t_min=700, count_min=3,
                                survival_min=2, min_run=1, width_level=900,
                                pileup_level=3000, amp_shift=2,
                                echo_limit=build.echoes, pixel_gap=3))

    for number, config in enumerate(configs):
        physics = Physics(rng, build, config)
        groups = config.cols // build.group
        start = len(stream.beats)
        for row in range(config.rows):
            for index in range(groups):
                shots = plain_shots(rng, physics, build, 30, ambient=0.004,
                                    photons=rng.uniform(0.2, 1.5))
                builder.group(0, shots, frame_start=(row, index) == (0, 0),
                              line_end=index == groups - 1,
                              hold_after_first=True)
        # Program the next frame while this one streams
        if number + 1 < len(configs):
            builder.arm_during(0, configs[number + 1],
                               stream.cycles[start] + 30)
    return builder.scene()


def build_reset(build, seed):
    """Resets in mid-frame and while groups are sent, then a fresh set-up."""
    builder = SceneBuilder("reset", build, seed)
    rng = builder.rng
    config = small_config(build)
    for head in range(build.num_heads):
        builder.setup(head, config)
    physics = Physics(rng, build, config)

    def frame(head, groups=4):
        for number in range(groups):
            builder.group(head, plain_shots(rng, physics, build, 24,
                                            photons=1.0),
                          frame_start=number == 0, line_end=number % 2 == 1)

    for head in range(build.num_heads):
        frame(head)
    # Cut in the middle of the next frame, groups still being scanned
    for head in range(build.num_heads):
        frame(head, 3)
    stream = builder.streams[0]
    cut = stream.cycles[-1] - 40
    builder.reset(cut, 6)

    # A beat and an access in cycle 0: the beat is dropped, ENABLE being clear
    _beat(builder, 0, hit_word(0, 50), FRAME_START | SHOT_END)
    for head in range(build.num_heads):
        builder.setup(head, config)
        frame(head)
    stream = builder.streams[0]
    # Cut again while the last group is sent
    cut = stream.cycles[-1] + 200
    for head in range(build.num_heads):
        builder.streams[head].wait_until(cut + 1)
    builder.reset(cut, 3)
    for head in range(build.num_heads):
        builder.setup(head, config.with_(rows=1))
        frame(head, 2)
    return builder.scene()


def build_empty_pixels(build, seed):
    """Groups without any hit, with ambient light only, and of one shot."""
    builder = SceneBuilder("empty_pixels", build, seed)
    config = small_config(build, groups=1, rows=4)
    builder.setup(0, config)
    builder.latency = True
    builder.idle_groups = True
    physics = Physics(builder.rng, build, config)
    builder.group(0, [[] for _ in range(20)], frame_start=True, line_end=True)
    builder.group(0, physics.shoot(physics.flat(0.001), 40), line_end=True)
    builder.group(0, [[(lane, 100 + lane) for lane in range(build.group)]],
                  line_end=True)
    shots = [[] for _ in range(30)]
    shots[7] = [(3, 77)]
    builder.group(0, shots, line_end=True)
    return builder.scene()


def halving_shots(build, lanes, shots=64, window=4):
    """Surfaces that each take half of the survivors at their bin.

    T(2n) - T(n) is exactly 2048, so every such surface has the same y_max
    and the list's tie rules decide.
    """
    result = [[] for _ in range(shots)]
    for lane, surfaces in lanes.items():
        shot = 0
        alive = shots
        for position, share in surfaces:
            count = alive // 2 if share == "half" else alive - share
            for _ in range(count):
                result[shot].append((lane, position))
                shot += 1
            alive -= count
    return [sorted(hits, key=lambda hit: hit[1]) for hits in result]


def build_echo_limit(build, seed):
    """More candidates than the list holds, with equal and larger y_max."""
    builder = SceneBuilder("echo_limit", build, seed)
    rng = builder.rng
    limited = small_config(build, groups=1, rows=2, echo_limit=1)
    builder.setup(0, limited)
    lanes = {
        0: [(60, "half"), (120, "half"), (180, "half")],
        1: [(60, "half"), (120, "half"), (180, "half"), (240, 1)],
        2: [(90, "half"), (150, 1)],
        3: [(90, "half"), (150, "half"), (200, "half"), (260, "half"),
            (320, 1)],
        4: [(70, 16), (140, "half"), (210, "half")],
    }
    shots = halving_shots(build, lanes)
    physics = Physics(rng, build, limited)
    many = plain_shots(rng, physics, build, 40, photons=0.6)
    builder.group(0, shots, frame_start=True, line_end=True)
    builder.group(0, many, line_end=True)
    full = limited.with_(echo_limit=build.echoes)
    builder.setup(0, full)
    builder.group(0, shots, frame_start=True, line_end=True)
    builder.group(0, many, line_end=True)
    return builder.scene()


def build_pixel_gap(build, seed):
    """PIXEL_GAP 0 and 58, with the latency target checked."""
    builder = SceneBuilder("pixel_gap", build, seed)
    rng = builder.rng
    builder.latency = True
    builder.idle_groups = True
    for gap in (0, 58):
        config = small_config(build, groups=2, rows=1, pixel_gap=gap)
        builder.setup(0, config)
        physics = Physics(rng, build, config)
        for number in range(2):
            builder.group(0, plain_shots(rng, physics, build, 30,
                                         photons=1.2),
                          frame_start=number == 0, line_end=number == 1)
    return builder.scene()


def build_back_to_back(build, seed):
    """Frames on every head that follow without blanking."""
    builder = SceneBuilder("back_to_back", build, seed)
    rng = builder.rng
    for head in range(build.num_heads):
        config = small_config(build, groups=2, rows=1,
                              pixel_gap=int(rng.choice([0, 3, 20])))
        builder.setup(head, config)
        physics = Physics(rng, build, config)
        for frame in range(4):
            for number in range(2):
                builder.group(head, plain_shots(rng, physics, build, 24),
                              frame_start=number == 0, line_end=number == 1,
                              hold_after_first=True)
    return builder.scene()


def build_stall(build, seed):
    """The output held low across two groups, then free again."""
    builder = SceneBuilder("stall", build, seed)
    rng = builder.rng
    config = small_config(build, groups=2, rows=3)
    spacing = 2 * (latency_bound(build, config) + 100)
    first = 300 + 100 * build.num_heads + spacing
    sinks = ["always"] * build.num_heads
    sinks[0] = f"stall {first} {first + spacing + 100}"
    builder.sinks = [[sink] for sink in sinks]
    builder.setup(0, config)
    background_heads(builder)
    physics = Physics(rng, build, config)
    stream = builder.streams[0]
    # Light groups, because as far as the model can tell everything sealed
    # during the stall stays in the FIFOs
    for number in range(6):
        shots = plain_shots(rng, physics, build, 6, ambient=0.0, photons=3.0,
                            lanes=range(0, build.group, 8))
        builder.group(0, shots, frame_start=number == 0,
                      line_end=number % 2 == 1,
                      start=max(stream.next_cycle,
                                first - spacing // 2 + spacing * number),
                      spaced=False)
    return builder.scene()


EXTREME_SETTINGS = [
    dict(t_min=0, count_min=1, survival_min=0, min_run=1, window=1,
         width_level=0, pileup_level=0),
    dict(t_min=0x7FFF, count_min=255, min_run=15, window=8, amb_log2=6),
    dict(t_min=200, count_min=2, min_run=1, window=2, width_level=40,
         pileup_level=0x7FFF, amp_shift=0),
    dict(window=8, amb_log2=3, width_level=0x7FFF, amp_shift=15,
         pixel_gap=255),
]


def build_extremes(build, seed):
    """Settings at the ends of their ranges, and pulses wide enough to
    saturate the width."""
    builder = SceneBuilder("extremes", build, seed)
    rng = builder.rng
    stream = builder.streams[0]
    for number, changes in enumerate(EXTREME_SETTINGS):
        config = small_config(build, groups=1, rows=2,
                              bin_shift=build.max_bin_shift
                              if number % 2 else 0,
                              echo_limit=build.echoes, **changes)
        builder.setup(0, config)
        physics = Physics(rng, build, config)
        for row in range(config.rows):
            rates = physics.flat(0.001)
            for lane in range(build.group):
                sigma = 1.0 + 14.0 * lane / build.group
                if lane % 2:
                    # A return in the last bins, where windows run past BINS
                    physics.add_pulse(rates, lane, physics.gate - 3, 2.0,
                                      sigma=1.0)
                    continue
                physics.add_pulse(rates, lane, physics.gate * 0.3, 2.5,
                                  sigma=sigma)
                physics.add_pulse(rates, lane, physics.gate * 0.75, 0.6,
                                  sigma=sigma / 2 + 0.5)
            builder.group(0, physics.shoot(rates, 40 if row else 255),
                          frame_start=row == 0, line_end=True)
        stream.wait(100)
    return builder.scene()


def build_wide_row(build, seed):
    """One row of MAX_COLS columns, so every group index is used."""
    builder = SceneBuilder("wide_row", build, seed)
    config = Config.reset(build).with_(cols=build.max_cols, rows=1)
    builder.setup(0, config)
    physics = Physics(builder.rng, build, config)
    groups = build.max_cols // build.group
    for number in range(groups):
        shots = plain_shots(builder.rng, physics, build, 6, ambient=0.0,
                            photons=2.0, lanes=[number % build.group])
        builder.group(0, shots, frame_start=number == 0,
                      line_end=number == groups - 1)
    return builder.scene()
