"""Street-like frames drawn photon by photon."""

from dataclasses import dataclass

from ..config import Config
from .builder import Physics, SceneBuilder

# Photons per shot of a white surface at bin 100, falling with range squared
SURFACE_GAIN = 15.0

# Retroreflectors return far more than any surface and saturate the pixel
RETRO_PHOTONS = (8.0, 60.0)

# Width of every return in bins, the laser pulse and the SPAD's jitter
PULSE_SIGMA = 0.9


@dataclass
class Surface:
    position: float
    reflectivity: float


def street(rng, rows, cols, bins):
    """Per pixel, the surfaces a beam meets: ground, boxes, a second return."""
    grid = [[[] for _ in range(cols)] for _ in range(rows)]
    horizon = int(rng.integers(0, max(1, rows // 2)))
    boxes = []
    for _ in range(int(rng.integers(1, 3))):
        top = int(rng.integers(0, rows))
        left = int(rng.integers(0, cols - 2))
        boxes.append((top, int(rng.integers(top + 1, rows + 1)), left,
                      int(rng.integers(left + 2, cols + 1)),
                      rng.uniform(0.2 * bins, 0.7 * bins),
                      rng.uniform(0.2, 0.9)))
    for row in range(rows):
        depth = (row - horizon + 1) / max(1, rows - horizon)
        ground = bins * (0.95 - 0.6 * depth)
        for col in range(cols):
            surfaces = []
            if row >= horizon and rng.random() > 0.08:
                surfaces.append(Surface(ground + rng.normal(0, 1.5),
                                        rng.uniform(0.1, 0.4)))
            for top, bottom, left, right, distance, albedo in boxes:
                if top <= row < bottom and left <= col < right:
                    edge = col in (left, right - 1)
                    front = Surface(distance + rng.normal(0, 1.0), albedo)
                    # A beam split by the box edge keeps the surface behind
                    surfaces = [front] + (surfaces if edge else [])
            grid[row][col] = surfaces
    return grid


def place_retros(rng, grid, count, bins):
    rows, cols = len(grid), len(grid[0])
    for _ in range(count):
        row, col = int(rng.integers(0, rows)), int(rng.integers(0, cols))
        position = rng.uniform(30, 0.8 * bins)
        for dc in range(-int(rng.integers(0, 2)), int(rng.integers(1, 3))):
            if 0 <= col + dc < cols:
                grid[row][col + dc] = [Surface(position, -1.0)] + \
                    [s for s in grid[row][col + dc] if s.position > position]


def pixel_rates(rng, physics, surfaces_of, ambient):
    """Rates of a group, and the photons per shot of every surface."""
    rates = physics.flat(ambient)
    photons_of = []
    for lane, surfaces in enumerate(surfaces_of):
        photons_of.append([])
        for surface in surfaces:
            if surface.reflectivity < 0:
                photons = rng.uniform(*RETRO_PHOTONS)
            else:
                photons = (SURFACE_GAIN * surface.reflectivity
                           * (100.0 / max(40.0, surface.position)) ** 2)
            photons_of[-1].append(photons)
            physics.add_pulse(rates, lane, surface.position, photons,
                              sigma=PULSE_SIGMA)
    return rates, photons_of


def physical_config(build, groups, rows):
    return Config.reset(build).with_(
        cols=groups * build.group, rows=rows, window=4, amb_log2=5,
        t_min=900, count_min=4, survival_min=4, min_run=2, pixel_gap=2)


def build_physical(build, seed, frames=1):
    builder = SceneBuilder("physical", build, seed)
    rng = builder.rng
    groups = min(4, build.max_cols // build.group)
    config = physical_config(build, groups, 2)
    for head in range(build.num_heads):
        builder.setup(head, config)
    for head in range(build.num_heads):
        for _ in range(frames):
            physics = Physics(rng, build, config, gate_bins=build.bins + 24)
            grid = street(rng, config.rows, config.cols, build.bins)
            place_retros(rng, grid, int(rng.integers(1, 4)), build.bins)
            ambient = rng.uniform(0.0005, 0.006)
            shots = int(rng.choice([32, 48, 64]))
            for row in range(config.rows):
                for number in range(groups):
                    lanes = grid[row][number * build.group:
                                      (number + 1) * build.group]
                    rates, _ = pixel_rates(rng, physics, lanes, ambient)
                    builder.group(head, physics.shoot(rates, shots),
                                  frame_start=(row, number) == (0, 0),
                                  line_end=number == groups - 1)
    return builder.scene()
