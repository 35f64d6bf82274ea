"""Random frames and configurations that stress the arithmetic and framing."""

from ..config import Config
from ..fields import AMP_MAX, PLACEHOLDER, RANGE_MAX, Echo
from .builder import SceneBuilder


def random_config(rng, build, rows, cols):
    def byte():
        return rng.choice([0, 255, rng.randint(0, 255), rng.randint(0, 255),
                           rng.randint(0, 64)])

    return Config(
        rows=rows, cols=cols,
        mode=rng.randint(0, 2),
        amp_sat=rng.choice([AMP_MAX, rng.randint(500, AMP_MAX)]),
        width_sat=rng.randint(8, 31),
        t_min=rng.choice([0, rng.randint(0, 0x4000), rng.randint(0, 0x100),
                          rng.randint(0, 0xFFFFFF)]),
        margin=rng.choice([0, 0x10, 0xFF, rng.randint(0, 255)]),
        range_gate=rng.choice([0, RANGE_MAX, rng.randint(0, 300),
                               rng.randint(0, 3000)]),
        w_shift=rng.randint(0, 13),
        kernel=tuple(byte() for _ in range(24)),
        wtable=tuple(byte() for _ in range(16)),
        itable=tuple(rng.choice([0, 4095, rng.randint(0, 4095)])
                     for _ in range(32)))


def random_echo(rng, config, clusters):
    base = rng.choice(clusters)
    spread = rng.choice([0, 2, 16, 80, 400])
    amp = rng.choice([0, AMP_MAX, rng.randint(0, AMP_MAX), rng.randint(0, 64),
                      rng.randint(config.amp_sat, AMP_MAX)])
    width = rng.choice([rng.randint(0, 31), rng.randint(config.width_sat, 31)])
    return Echo(range=min(RANGE_MAX, max(0, base + rng.randint(-spread,
                                                                spread))),
                amp=amp, width=width, pileup=int(rng.random() < 0.08))


def random_pixel(rng, build, config, clusters):
    count = rng.randint(0, build.echoes)
    echoes = [random_echo(rng, config, clusters) for _ in range(count)]
    if echoes and len(echoes) < build.echoes and rng.random() < 0.15:
        echoes.insert(rng.randint(0, len(echoes)), PLACEHOLDER)
    return echoes


def random_grid(rng, build, config):
    clusters = [rng.randint(0, RANGE_MAX) for _ in range(rng.randint(1, 4))]
    return [[random_pixel(rng, build, config, clusters)
             for _ in range(config.cols)] for _ in range(config.rows)]


def build_random(name, build, seed, frames=3):
    """Frames of random geometry, content and configuration.

    Every frame brings a new configuration, armed while the previous frame
    streams, so frames can follow each other without blanking.
    """
    scene = SceneBuilder(name, build, seed)
    rng = scene.rng
    head = 0
    scene.spread = rng.choice([0, 1, 3])
    scene.sink = rng.choice(["always", f"random {rng.randint(50, 90)} "
                                       f"{rng.randint(1, 1000)}"])

    def geometry():
        return (rng.randint(build.min_rows, 12),
                rng.randint(16, min(32, build.max_cols)))

    rows, cols = geometry()
    config = random_config(rng, build, rows, cols)
    scene.program(head, config)
    for number in range(frames):
        grid = random_grid(rng, build, config)
        following = None
        if number + 1 < frames:
            following = random_config(rng, build, *geometry())

        def arm(row, following=following, current=config):
            if following is not None and row == 1:
                scene.reconfigure(head, following, current)

        blank = rng.choice([0, 0, 5, 40])
        scene.frame(head, grid, line_blank=lambda: rng.choice([0, 0, 3, 30]),
                    frame_blank=blank, after_row=arm)
        config = following
    return scene.finish()
