"""Street-like frames with retroreflector disks and their flare halos."""

import math
from dataclasses import dataclass

from ..arith import summarize, weight_index
from ..config import MODE_FLAG
from ..fields import AMP_MAX, RANGE_MAX, Echo, Record
from .builder import SceneBuilder, pixel_interval, scene_config

HALO = "halo"
TRUE = "true"

# Fraction of the kernel's prediction that the optics really throws, and the
# smallest amplitude the peak extractor reports.
FLARE_GAIN = 0.6
DETECT_THRESHOLD = 16

# Aggressors closer than this in range throw one flare pulse between them.
PULSE_BINS = 6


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


def flare_pulses(group, rng, config):
    """Halo echoes that one pixel sees from the aggressors in its window.

    group holds (strength, aggressor) with strength the kernel entry scaled
    by its disk's optics. Aggressors within PULSE_BINS of each other in range
    make one pulse, and every aggressor in the gate adds to its amplitude.
    """
    group = sorted(group, key=lambda item: item[1].range)
    pulses = [[group[0]]]
    for item in group[1:]:
        if item[1].range - pulses[-1][-1][1].range <= PULSE_BINS:
            pulses[-1].append(item)
        else:
            pulses.append([item])

    echoes = []
    for pulse in pulses:
        strongest = max(pulse, key=lambda item: item[0] * item[1].intensity)
        center = max(0, strongest[1].range + round(rng.gauss(0, 1.5)))
        flare = 0.0
        for strength, aggressor in group:
            range_diff = abs(center - aggressor.range)
            if range_diff <= config.range_gate:
                weight = config.wtable[weight_index(range_diff, config)]
                flare += strength * aggressor.intensity * weight
        amp = poisson(rng, FLARE_GAIN * flare / 65536)
        if amp >= DETECT_THRESHOLD:
            echoes.append(Echo(range=center, amp=min(AMP_MAX, amp),
                               width=rng.randint(2, 6)))
    return echoes


def physical_frame(rng, build, config, disk_count=None):
    """Grid of echo lists and the label of every echo.

    The disks sit in front of the background, further away than the range
    gate from every surface around them, so their halos and the true echoes
    inside the halos can be told apart by range.
    """
    rows, cols = config.rows, config.cols
    surfaces = background(rng, rows, cols)
    grid = [[list(pixel) for pixel in line] for line in surfaces]
    if disk_count is None:
        disk_count = max(2, min(rows * cols // 120, 80))
    disks = place_disks(rng, rows, cols, disk_count)

    saturated = {}
    optics = {}
    for disk in disks:
        spread = rng.uniform(0.8, 1.25)
        pixels = disk_pixels(disk, rows, cols)
        reach = build.radius + 1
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
            # Only the surface can show through a disk. Taking an earlier
            # disk's echo here would put a true echo at an aggressor's range.
            behind = [e for e in surfaces[row][col] if rng.random() < 0.4]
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
    halo = {}
    for row in range(rows):
        for col in range(cols):
            if (row, col) in saturated:
                continue
            group = []
            for entry, dy, dx in build.kernel_entries:
                aggressor = aggressors.get((row + dy, col + dx))
                if aggressor is not None:
                    strength = config.kernel[entry] * \
                        optics[(row + dy, col + dx)]
                    group.append((strength, aggressor))
            if group:
                echoes = flare_pulses(group, rng, config)
                if echoes:
                    halo[(row, col)] = echoes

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


class LabelError(ValueError):
    """Records that do not line up with the labels of their head."""


def label_shares(records, labels, missing_masked):
    """Masked and total counts of halo and true echoes.

    records holds the 64-bit record words in arrival order, all heads mixed,
    and labels the scene's Label list. A head's records follow its labels in
    order, frame after frame, so we pair them up one by one. With
    missing_masked a record may be missing (remove mode) and the echo counts
    as masked; otherwise every labelled echo needs its record.
    """
    by_head = {}
    for word in records:
        record = Record.unpack(word)
        by_head.setdefault(record.head, []).append(record)
    labels_of = {}
    for label in labels:
        labels_of.setdefault(label.head, []).append(label)

    counts = {HALO: [0, 0], TRUE: [0, 0]}
    for head in sorted(set(by_head) | set(labels_of)):
        queue = labels_of.get(head, [])
        if not queue:
            raise LabelError(f"head {head} sent {len(by_head[head])} records "
                             f"but has no labels")
        position = 0
        for number, record in enumerate(by_head.get(head, [])):
            key = (record.row, record.col, record.echo_index)
            while position < len(queue):
                label = queue[position]
                position += 1
                if (label.row, label.col, label.echo_index) == key:
                    counts[label.label][0] += record.ghost
                    counts[label.label][1] += 1
                    break
                if not missing_masked:
                    raise LabelError(
                        f"head {head} record {number} is row {key[0]} column "
                        f"{key[1]} echo {key[2]}, but frame {label.frame} "
                        f"expects row {label.row} column {label.col} echo "
                        f"{label.echo_index}")
                counts[label.label][0] += 1
                counts[label.label][1] += 1
            else:
                raise LabelError(f"head {head} record {number} (row {key[0]} "
                                 f"column {key[1]} echo {key[2]}) has no "
                                 f"label left to match")
        missing = queue[position:]
        if missing and not missing_masked:
            raise LabelError(f"head {head} misses the records of "
                             f"{len(missing)} labelled echoes, from frame "
                             f"{missing[0].frame} row {missing[0].row} "
                             f"column {missing[0].col}")
        for label in missing:
            counts[label.label][0] += 1
            counts[label.label][1] += 1
    return {name: tuple(pair) for name, pair in counts.items()}


def masked_shares(scene):
    """Shares of halo and true echoes masked, from the model's records.

    In flag and remove mode alike, a flagged or missing record counts as
    masked. Heads without labels are left out.
    """
    labelled = {label.head for label in scene.labels}
    records = [word for head, parts in enumerate(scene.records)
               if head in labelled for part in parts for word in part]
    return label_shares(records, scene.labels, missing_masked=True)


def build_quality(name, build, seed, config, frames=2):
    """Physical frames on every head at once, all labelled.

    Each head keeps one committed configuration and its own frames. The
    egress is always ready, so every echo of a flag-mode frame has its
    record.
    """
    heads = tuple(range(build.num_heads))
    scene = SceneBuilder(name, build, seed, heads=heads,
                         interval=pixel_interval(build, len(heads)))
    rng = scene.rng
    for head in heads:
        scene.program(head, config)
    for _ in range(frames):
        for head in heads:
            grid, labels = physical_frame(rng, build, config)
            scene.frame(head, grid, labels=labels,
                        frame_blank=rng.randint(0, 200))
    return scene.finish()


def quality_config(build, rows, cols, **changes):
    """Configuration of the quality scenes, the usual set in flag mode."""
    return scene_config(rows, min(cols, build.max_cols), mode=MODE_FLAG,
                        **changes)
