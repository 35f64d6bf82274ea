"""Exact integer arithmetic of one lane: survival, windows, runs, echoes."""

from dataclasses import dataclass

import numpy as np

RANGE_MAX = 16383
AMP_MAX = 1023
WIDTH_MAX = 31
OFFSET_BITS = 5
OFFSET_FRAC = 6


def log_entry(n):
    """round(2048 x log2 n) + 2048, half up, in integers only.

    r = round(2048 log2 n) is the r with 2^(2r-1) <= n^4096 < 2^(2r+1), so it
    follows from the bit length of n^4096 without any floating point.
    """
    if n == 0:
        return 0
    return ((n ** 4096).bit_length() - 1 + 1) // 2 + 2048


LOG_TABLE = np.array([log_entry(n) for n in range(256)], dtype=np.int64)


@dataclass(frozen=True)
class Candidate:
    pos: int
    peak_bin: int
    y_max: int
    y_left: int
    y_right: int
    width: int
    pileup: bool


@dataclass(frozen=True)
class Echo:
    range: int
    amp: int
    width: int
    pileup: bool

    def tdata(self):
        return (self.range | self.amp << 14 | self.width << 24
                | int(self.pileup) << 29 | 1 << 30)


@dataclass
class LaneResult:
    ambient: int
    candidates: list
    echoes: list
    evicted: int


def survival(counts, shots, length):
    """n[0..length-1] for the counts of one or more lanes (last axis bins)."""
    counts = np.asarray(counts, dtype=np.int64)
    total = np.cumsum(counts, axis=-1)
    taken = np.zeros(counts.shape[:-1] + (length,), dtype=np.int64)
    taken[..., 1:counts.shape[-1] + 1] = total
    taken[..., counts.shape[-1] + 1:] = total[..., -1:]
    return np.maximum(shots - taken, 0)


def lane_windows(counts, shots, config, bins):
    """Survival, rates and window sums of one lane."""
    window = config.window
    n = survival(counts, shots, bins + window + 2)
    logs = LOG_TABLE[n]
    rate = logs[:bins + 1] - logs[1:bins + 2]
    y = logs[:bins + 1] - logs[window:bins + 1 + window]
    raw = n[:bins + 1] - n[window:bins + 1 + window]
    return n, logs, rate, y, raw


def ambient_of(logs, config):
    blind = 1 << config.amb_log2
    return (config.window * (int(logs[0]) - int(logs[blind]))) >> \
        config.amb_log2


def uncorrected_windows(counts, shots, config, bins):
    """The same quantities with the raw counts in place of the rates.

    This variant exists only in the model, to measure what the pile-up
    correction gains. The counts are put in the rates' log units as if every
    shot were still alive at each bin, T(N) - T(N - h[b]).
    """
    window = config.window
    n = survival(counts, shots, bins + window + 2)
    rate = np.zeros(bins + window + 1, dtype=np.int64)
    rate[:bins] = LOG_TABLE[shots] - LOG_TABLE[np.maximum(shots - counts, 0)]
    total = np.concatenate(([0], np.cumsum(rate)))
    y = total[window:bins + 1 + window] - total[:bins + 1]
    raw = n[:bins + 1] - n[window:bins + 1 + window]
    return n, total, rate[:bins + 1], y, raw


def find_candidates(counts, shots, config, bins, corrected=True):
    """Ambient and the candidates of one lane, in range order."""
    counts = np.asarray(counts, dtype=np.int64)
    if corrected:
        n, logs, rate, y, raw = lane_windows(counts, shots, config, bins)
        amb = ambient_of(logs, config)
    else:
        n, total, rate, y, raw = uncorrected_windows(counts, shots, config,
                                                     bins)
        blind = 1 << config.amb_log2
        amb = (config.window * int(total[blind])) >> config.amb_log2
    threshold = config.t_min + amb
    blind = 1 << config.amb_log2
    index = np.arange(bins + 1)
    passing = ((index >= blind) & (index <= bins - 1) & (y >= threshold)
               & (raw >= config.count_min)
               & (n[:bins + 1] >= config.survival_min))

    candidates = []
    flags = np.concatenate(([0], passing.astype(np.int8), [0]))
    edges = np.flatnonzero(np.diff(flags))
    padded_counts = np.concatenate((counts, np.zeros(2, dtype=np.int64)))
    for start, stop in zip(edges[::2], edges[1::2]):
        last = stop - 1
        if stop - start < config.min_run:
            continue
        run_y = y[start:stop]
        pos = start + int(np.argmax(run_y))
        run_rate = rate[start:stop]
        peak = start + int(np.argmax(run_rate))
        alive = n[start:stop] > 0
        width = int(np.count_nonzero(alive & (run_rate >= config.width_level)))
        heavy = padded_counts[start:stop] >= config.count_min
        saturated = ((run_rate >= config.pileup_level)
                     | (n[start + 1:last + 2] == 0))
        candidates.append(Candidate(
            pos=pos, peak_bin=peak, y_max=int(y[pos]), y_left=int(y[pos - 1]),
            y_right=int(y[pos + 1]), width=min(WIDTH_MAX, width),
            pileup=bool(np.any(heavy & saturated))))
    return amb, candidates


def echo_list(candidates, limit):
    """Final list in range order and the number of candidates lost."""
    kept = []
    evicted = 0
    for candidate in candidates:
        if len(kept) < limit:
            kept.append(candidate)
            continue
        evicted += 1
        weakest = min(range(len(kept)),
                      key=lambda i: (kept[i].y_max, -i))
        if candidate.y_max > kept[weakest].y_max:
            del kept[weakest]
            kept.append(candidate)
    return kept, evicted


def offset_quotient(d, m):
    """floor(32 m / d) for m < d, by restoring division, one bit a step."""
    remainder = m
    quotient = 0
    for _ in range(OFFSET_BITS):
        remainder <<= 1
        quotient <<= 1
        if remainder >= d:
            remainder -= d
            quotient |= 1
    return quotient


def sub_bin_offset(y_left, y_max, y_right, shift):
    d = 2 * y_max - y_left - y_right
    if d <= 0:
        return 0
    m = abs(y_right - y_left)
    q = 1 << OFFSET_BITS if m >= d else offset_quotient(d, m)
    magnitude = (q << shift) >> OFFSET_FRAC
    return magnitude if y_right >= y_left else -magnitude


def echo_fields(candidate, amb, config):
    shift = config.bin_shift
    amp = 0 if candidate.y_max < amb else min(
        (candidate.y_max - amb) >> config.amp_shift, AMP_MAX)
    if candidate.pileup:
        position = (candidate.peak_bin << shift) + ((1 << shift) >> 1)
    else:
        position = ((candidate.pos << shift) + ((config.window << shift) >> 1)
                    + sub_bin_offset(candidate.y_left, candidate.y_max,
                                     candidate.y_right, shift))
    return Echo(range=min(RANGE_MAX, position), amp=amp,
                width=candidate.width, pileup=candidate.pileup)


def scan_lane(counts, shots, config, bins, corrected=True):
    amb, candidates = find_candidates(counts, shots, config, bins, corrected)
    kept, evicted = echo_list(candidates, config.echo_limit)
    return LaneResult(ambient=amb, candidates=candidates,
                      echoes=[echo_fields(c, amb, config) for c in kept],
                      evicted=evicted)
