"""Scoring of one frame: flare, ghost test, records and frame statistics."""

from dataclasses import dataclass

import numpy as np

from .arith import apply_mode, flare, is_saturated, judge, summarize
from .config import MODE_FLAG, MODE_REMOVE
from .fields import Record
from .regs import FrameStats


@dataclass
class FrameResult:
    records: list
    stats: FrameStats


def scored_centers(rows, cols, accepted, radius, complete):
    """Raster indices of the centers that are scored.

    In an aborted frame, center (r, c) is scored once pixel
    (r + R, min(c + R, cols - 1)) was accepted, and pixels are accepted as a
    raster prefix, so a comparison of raster indices is enough.
    """
    if complete:
        return range(rows * cols)
    scored = []
    for index in range(min(accepted, rows * cols)):
        row, col = divmod(index, cols)
        trigger = (row + radius) * cols + min(col + radius, cols - 1)
        if row + radius < rows and trigger < accepted:
            scored.append(index)
    return scored


def summaries(pixels, config):
    return [summarize(echoes, config) for echoes in pixels]


def flare_scalar(build, config, pixels, aggressors, index):
    """F of every echo of one center, from plain window arithmetic."""
    row, col = divmod(index, config.cols)
    neighbours = []
    for entry, dy, dx in build.kernel_entries:
        r, c = row + dy, col + dx
        if not (0 <= r < config.rows and 0 <= c < config.cols):
            continue
        position = r * config.cols + c
        if position < len(aggressors) and aggressors[position] is not None:
            neighbours.append((entry, aggressors[position]))
    return [flare(echo.range, neighbours, config) for echo in pixels[index]]


def flare_frame(build, config, pixels, aggressors):
    """F of every echo slot of the frame at once, as an int64 array.

    Shape (rows, cols, ECHOES). Pixels that were never accepted have no
    aggressor, which matches out-of-frame masking for every scored center.
    """
    rows, cols, radius = config.rows, config.cols, build.radius
    present = np.zeros((rows + 2 * radius, cols + 2 * radius), dtype=bool)
    agg_range = np.zeros(present.shape, dtype=np.int64)
    intensity = np.zeros(present.shape, dtype=np.int64)
    center_range = np.zeros((rows, cols, build.echoes), dtype=np.int64)
    for index, echoes in enumerate(pixels):
        row, col = divmod(index, cols)
        aggressor = aggressors[index]
        if aggressor is not None:
            present[row + radius, col + radius] = True
            agg_range[row + radius, col + radius] = aggressor.range
            intensity[row + radius, col + radius] = aggressor.intensity
        for slot, echo in enumerate(echoes):
            center_range[row, col, slot] = echo.range

    kernel = np.array(config.kernel, dtype=np.int64)
    wtable = np.array(config.wtable, dtype=np.int64)
    total = np.zeros(center_range.shape, dtype=np.int64)
    for entry, dy, dx in build.kernel_entries:
        window = (slice(radius + dy, radius + dy + rows),
                  slice(radius + dx, radius + dx + cols))
        near = present[window][:, :, None]
        range_diff = np.abs(center_range - agg_range[window][:, :, None])
        index = np.minimum(range_diff >> config.w_shift, 15)
        term = kernel[entry] * intensity[window][:, :, None] * wtable[index]
        total += np.where(near & (range_diff <= config.range_gate), term, 0)
    return total


def score_frame(build, head, config, pixels, complete, vectorized=True):
    """Records and statistics of one frame.

    pixels holds the accepted pixels in raster order, each a list of its
    beats as Echo values (placeholders included).
    """
    aggressors = summaries(pixels, config)
    stats = FrameStats()
    for echoes, aggressor in zip(pixels, aggressors):
        stats.echoes_in += sum(echo.valid for echo in echoes)
        stats.sat_pixels += aggressor is not None

    centers = scored_centers(config.rows, config.cols, len(pixels),
                             build.radius, complete)
    scored = set(centers)
    for index, echoes in enumerate(pixels):
        if index not in scored:
            stats.drop_abort += sum(echo.valid for echo in echoes)

    flare_all = None
    if vectorized and centers:
        flare_all = flare_frame(build, config, pixels, aggressors)

    records = []
    for index in centers:
        row, col = divmod(index, config.cols)
        echoes = pixels[index]
        if flare_all is not None:
            sums = [int(flare_all[row, col, slot])
                    for slot in range(len(echoes))]
        else:
            sums = flare_scalar(build, config, pixels, aggressors, index)
        pixel_records = []
        for slot, echo in enumerate(echoes):
            if not echo.valid:
                continue
            ghost, conf = judge(echo, is_saturated(echo, config), sums[slot],
                                config)
            sent_ghost, sent_conf, sent = apply_mode(ghost, conf, config.mode)
            if config.mode == MODE_FLAG:
                stats.ghosts_flagged += ghost
            if config.mode == MODE_REMOVE:
                stats.ghosts_removed += ghost
            if sent:
                pixel_records.append(Record(echo, sent_ghost, sent_conf, head,
                                            row, col, slot))
        if pixel_records:
            last = pixel_records[-1]
            pixel_records[-1] = Record(last.echo, last.ghost, last.confidence,
                                       last.head, last.row, last.col,
                                       last.echo_index, 1)
        records += [record.pack() for record in pixel_records]
    stats.admitted = len(records)
    return FrameResult(records, stats)
