"""Street-like frames with retroreflector disks and their flare halos."""

import math
from dataclasses import dataclass

from ..arith import summarize, weight_index
from ..fields import AMP_MAX, RANGE_MAX, Echo, Record

HALO = "halo"
TRUE = "true"

# Fraction of the kernel's prediction that the optics really throws, and the
# smallest amplitude the peak extractor reports.
FLARE_GAIN = 0.6
DETECT_THRESHOLD = 16
OPTICS_PEAK = 28


@dataclass
class Disk:
    row: float
    col: float
    radius: float
    range: int
    pileup: bool


def poisson(rng, mean):
    if mean <= 0:
        return 0
    if mean > 200:
        return max(0, round(rng.gauss(mean, math.sqrt(mean))))
    limit = math.exp(-mean)
    count = 0
    product = rng.random()
    while product > limit:
        count += 1
        product *= rng.random()
    return count


def surface_echo(rng, range_bin, reflectivity):
    amp = min(900, max(DETECT_THRESHOLD,
                       round(reflectivity * 4e7 / (range_bin + 400) ** 2)))
    width = min(19, 3 + amp // 60 + rng.randint(0, 2))
    return Echo(range=min(RANGE_MAX, range_bin), amp=amp, width=width)


def background(rng, rows, cols):
    """Sky, ground and a few boxes; every pixel gets a list of echoes."""
    grid = [[[] for _ in range(cols)] for _ in range(rows)]
    horizon = rng.randint(0, max(0, rows // 4))
    ground_range = [0] * rows
    for row in range(horizon, rows):
        depth = (row - horizon + 1) / (rows - horizon)
        ground_range[row] = int(9000 - 8200 * depth)

    boxes = []
    for _ in range(rng.randint(1, 3)):
        top = rng.randint(0, rows - 2)
        left = rng.randint(0, cols - 3)
        boxes.append((top, rng.randint(top + 1, rows),
                      left, rng.randint(left + 2, cols),
                      rng.randint(600, 7000), rng.uniform(0.3, 1.0)))

    for row in range(rows):
        for col in range(cols):
            echoes = []
            if row >= horizon and rng.random() > 0.06:
                echoes.append(surface_echo(rng, ground_range[row] +
                                           rng.randint(-6, 6),
                                           rng.uniform(0.1, 0.4)))
            for top, bottom, left, right, distance, albedo in boxes:
                if top <= row < bottom and left <= col < right:
                    edge = col in (left, right - 1) or row in (top,
                                                               bottom - 1)
                    front = surface_echo(rng, distance + rng.randint(-3, 3),
                                         albedo)
                    # Box edges split the beam, so the surface behind stays.
                    echoes = [front] + (echoes if edge else [])
            grid[row][col] = echoes
    return grid


def place_disks(rng, rows, cols, count):
    disks = []
    for _ in range(count):
        disks.append(Disk(row=rng.uniform(0, rows - 1),
                          col=rng.uniform(0, cols - 1),
                          radius=rng.choice([0.5, 0.8, 1.1, 1.5, 2.2]),
                          range=0, pileup=rng.random() < 0.5))
    return disks


def disk_pixels(disk, rows, cols):
    pixels = []
    reach = int(math.ceil(disk.radius))
    for row in range(int(disk.row) - reach, int(disk.row) + reach + 2):
        for col in range(int(disk.col) - reach, int(disk.col) + reach + 2):
            if 0 <= row < rows and 0 <= col < cols and \
                    (row - disk.row) ** 2 + (col - disk.col) ** 2 <= \
                    disk.radius ** 2:
                pixels.append((row, col))
    if not pixels:
        pixels.append((min(rows - 1, round(disk.row)),
                       min(cols - 1, round(disk.col))))
    return pixels


def physical_frame(rng, build, config, disk_count=None):
    """Grid of echo lists and the label of every echo.

    The disks sit in front of the background, further away than the range
    gate from every surface around them, so their halos and the true echoes
    inside the halos can be told apart by range.
    """
    rows, cols, radius = config.rows, config.cols, build.radius
    grid = background(rng, rows, cols)
    if disk_count is None:
        disk_count = max(2, min(rows * cols // 120, 80))
    disks = place_disks(rng, rows, cols, disk_count)

    saturated = {}
    optics = {}
    for disk in disks:
        spread = rng.uniform(0.8, 1.25)
        pixels = disk_pixels(disk, rows, cols)
        reach = radius + 1
        nearby = [echo.range for row, col in pixels
                  for r in range(row - reach, row + reach + 1)
                  for c in range(col - reach, col + reach + 1)
                  if 0 <= r < rows and 0 <= c < cols
                  for echo in grid[r][c]]
        nearest = min(nearby, default=4000)
        disk.range = nearest - config.range_gate - rng.randint(20, 400)
        if disk.range < 100:
            disk.range = max(nearby, default=0) + config.range_gate + \
                rng.randint(20, 400)
        width = rng.randint(max(config.width_sat, 18), 31)
        for row, col in pixels:
            if disk.pileup:
                echo = Echo(range=disk.range + rng.randint(-1, 1), amp=AMP_MAX,
                            width=max(12, width - rng.randint(0, 3)),
                            pileup=1)
            else:
                echo = Echo(range=disk.range + rng.randint(-1, 1),
                            amp=rng.randint(config.amp_sat, AMP_MAX),
                            width=rng.randint(config.width_sat, 31))
            behind = [e for e in grid[row][col] if rng.random() < 0.4]
            behind = [Echo(e.range, max(DETECT_THRESHOLD, e.amp // 3),
                           e.width, 0) for e in behind[:1]]
            grid[row][col] = [echo] + behind
            saturated[(row, col)] = True
            optics[(row, col)] = spread

    aggressors = {}
    for (row, col) in saturated:
        aggressor = summarize(grid[row][col], config)
        if aggressor is not None:
            aggressors[(row, col)] = aggressor

    # Halos follow the programmed kernel, scaled a little differently for
    # every disk because real optics are not that uniform.
    reach = radius
    halo = {}
    for row in range(rows):
        for col in range(cols):
            if (row, col) in saturated:
                continue
            by_range = {}
            for dy in range(-reach, reach + 1):
                for dx in range(-reach, reach + 1):
                    aggressor = aggressors.get((row + dy, col + dx))
                    if aggressor is None:
                        continue
                    strength = OPTICS_PEAK / (1 + dy * dy + dx * dx) * \
                        optics[(row + dy, col + dx)]
                    by_range.setdefault(aggressor.range // 64, []).append(
                        (strength, aggressor))
            for group in by_range.values():
                center = group[0][1].range + round(rng.gauss(0, 1.5))
                flare = 0.0
                for strength, aggressor in group:
                    range_diff = abs(center - aggressor.range)
                    if range_diff <= config.range_gate:
                        weight = config.wtable[weight_index(range_diff,
                                                            config)]
                        flare += strength * aggressor.intensity * weight
                amp = poisson(rng, FLARE_GAIN * flare / 65536)
                if amp >= DETECT_THRESHOLD:
                    halo.setdefault((row, col), []).append(
                        Echo(range=center, amp=min(AMP_MAX, amp),
                             width=rng.randint(2, 6)))

    labelled = [[[] for _ in range(cols)] for _ in range(rows)]
    labels = []
    for row in range(rows):
        for col in range(cols):
            echoes = [(echo, TRUE) for echo in grid[row][col]]
            echoes += [(echo, HALO) for echo in halo.get((row, col), [])]
            echoes.sort(key=lambda item: -item[0].amp)
            echoes = sorted(echoes[:build.echoes],
                            key=lambda item: item[0].range)
            labelled[row][col] = [echo for echo, _ in echoes]
            for index, (_, label) in enumerate(echoes):
                labels.append((row, col, index, label))
    return labelled, labels


def masked_shares(scene, labels_by_frame=None):
    """Shares of halo and true echoes masked, from expected records.

    Works for flag and remove mode: a flagged record or a missing record
    counts as masked.
    """
    sent = {}
    for head, parts in enumerate(scene.records):
        for part in parts:
            frame = 0
            previous = None
            for word in part:
                record = Record.unpack(word)
                position = (record.row, record.col)
                if previous is not None and position < previous:
                    frame += 1
                previous = position
                sent[(frame, head, record.row, record.col,
                      record.echo_index)] = record.ghost
    counts = {HALO: [0, 0], TRUE: [0, 0]}
    for label in scene.labels:
        key = (label.frame, label.head, label.row, label.col,
               label.echo_index)
        masked = sent.get(key, 1)
        counts[label.label][0] += masked
        counts[label.label][1] += 1
    return {name: (masked, total) for name, (masked, total) in
            counts.items()}
