"""Random frames, settings and hit patterns on a fixed seed."""

from ..config import Config
from ..regs import CTRL, head_address
from .builder import Physics, SceneBuilder, hit_word
from ..ingress import FRAME_START, SHOT_END
from .directed import _beat, _partial


def random_config(rng, build, rows=None):
    groups = int(rng.integers(1, min(4, build.max_cols // build.group) + 1))
    return Config(
        cols=groups * build.group,
        rows=rows or int(rng.integers(1, 3)),
        bin_shift=int(rng.integers(0, build.max_bin_shift + 1)),
        window=int(rng.integers(1, 9)),
        amb_log2=int(rng.integers(3, 7)),
        t_min=int(rng.integers(200, 2500)),
        count_min=int(rng.integers(1, 9)),
        survival_min=int(rng.integers(0, 9)),
        min_run=int(rng.integers(1, 5)),
        width_level=int(rng.integers(0, 2000)),
        pileup_level=int(rng.integers(1500, 9000)),
        amp_shift=int(rng.integers(0, 7)),
        echo_limit=int(rng.integers(1, build.echoes + 1)),
        pixel_gap=int(rng.choice([0, 1, 2, 5, 20, 58])),
    )


def random_rates(rng, physics, build):
    """Ambient light and up to three surfaces per pixel, some saturated."""
    rates = physics.flat(rng.uniform(0.0, 0.01))
    for lane in range(build.group):
        for _ in range(int(rng.integers(0, 4))):
            photons = float(rng.choice([0.05, 0.2, 0.6, 1.5, 6.0]))
            physics.add_pulse(rates, lane, rng.uniform(0, physics.gate),
                              photons, sigma=rng.uniform(0.5, 2.5))
    return rates


def add_junk(rng, shots, build, config):
    """Bad lanes, second hits of a lane and hits beyond the last bin."""
    for hits in shots:
        if not hits or rng.random() > 0.08:
            continue
        kind = rng.integers(0, 3)
        if kind == 0 and build.group < 32:
            lane = int(rng.integers(build.group, 32))
            hits.append(hit_word(lane, int(rng.integers(0, 1 << 14))))
        elif kind == 1:
            lane, stamp = hits[0] if not isinstance(hits[0], int) else (0, 0)
            hits.append((lane, min(0x3FFF, stamp + 3)))
        elif (build.bins << config.bin_shift) < (1 << 14):
            low = build.bins << config.bin_shift
            lane = int(rng.integers(0, build.group))
            hits.insert(0, (lane, int(rng.integers(low, 1 << 14))))
    return shots


def random_group(rng, physics, build, config):
    count = int(rng.choice([1, 3, 12, 40, 90]))
    shots = physics.shoot(random_rates(rng, physics, build), count)
    return add_junk(rng, shots, build, config)


def break_frame(builder, head, kind, line_end):
    """End the frame in progress with an error of the given kind."""
    rng = builder.rng
    stream = builder.streams[head]
    ctrl = head_address(head, CTRL)
    if kind == "line":
        builder.group(head, [[(0, 64)]] * 3, line_end=not line_end)
    elif kind == "shots":
        builder.group(head, [[]] * 255 + [[(1, 80)]], line_end=line_end)
    elif kind == "disable":
        beat = _partial(builder, head, [[(2, 90), (3, 91)]] * 3)
        builder.apb.write_on(head, beat - int(rng.integers(0, 4)), ctrl, 0)
        stream.wait(30)
        builder.apb.write(ctrl, 1, stream.next_cycle)
        stream.wait_until(builder.apb.next + 24)
    elif kind == "truncate":
        builder.quiet(head)
        _partial(builder, head, [[(4, 100)]] * 2, spaced=False)
        # The next frame's start truncates this one
        return
    builder.after_abort(head)


def build_random(build, seed):
    builder = SceneBuilder("random", build, seed)
    rng = builder.rng
    for head in range(build.num_heads):
        frames = int(rng.integers(2, 4))
        config = random_config(rng, build)
        builder.setup(head, config)
        truncating = False
        for frame in range(frames):
            physics = Physics(rng, build, config, gate_bins=build.bins + 64)
            groups = config.cols // build.group
            last = frame == frames - 1
            kind = None if last else rng.choice(
                [None, None, "line", "shots", "disable", "truncate"])
            stop = int(rng.integers(0, config.rows * groups)) if kind else -1
            if truncating:
                # The frame start cuts the frame before; the rest of its
                # group waits until the abort seal has been dealt with.
                _beat(builder, head, hit_word(0, 70), FRAME_START | SHOT_END)
                builder.after_abort(head)
            for number in range(config.rows * groups):
                if number == stop:
                    break_frame(builder, head, kind,
                                number % groups == groups - 1)
                    break
                builder.group(head, random_group(rng, physics, build, config),
                              frame_start=number == 0 and not truncating,
                              line_end=number % groups == groups - 1)
            truncating = kind == "truncate"
            if not last:
                config = random_config(rng, build)
                if truncating:
                    builder.arm_during(head, config,
                                       builder.streams[head].next_cycle)
                    builder.streams[head].wait_until(builder.apb.next + 24)
                else:
                    builder.setup(head, config)
    return builder.scene()
