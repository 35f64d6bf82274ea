"""Scalar arithmetic of classification, flare, ghost test and confidence."""

from dataclasses import dataclass

from .config import MODE_FLAG, MODE_OFF, MODE_REMOVE

SOURCE_THRESHOLD = 0
SOURCE_PILEUP = 1


@dataclass(frozen=True)
class Aggressor:
    range: int
    intensity: int
    source: int


def log2_eighths(value):
    if value <= 0:
        raise ValueError("L(x) is defined for x > 0 only")
    msb = value.bit_length() - 1
    if msb >= 3:
        frac = (value >> (msb - 3)) & 7
    else:
        frac = (value << (3 - msb)) & 7
    return 8 * msb + frac


def is_saturated(echo, config):
    if not echo.valid:
        return False
    return bool(echo.pileup) or (echo.amp >= config.amp_sat
                                 and echo.width >= config.width_sat)


def summarize(echoes, config):
    """Aggressor summary of one pixel, or None without a saturated echo."""
    best = None
    for echo in echoes:
        if not is_saturated(echo, config):
            continue
        intensity = config.itable[echo.width]
        # Strictly larger only, so the earlier beat keeps a tie.
        if best is None or intensity > best.intensity:
            source = SOURCE_PILEUP if echo.pileup else SOURCE_THRESHOLD
            best = Aggressor(echo.range, intensity, source)
    return best


def weight_index(range_diff, config):
    return min(range_diff >> config.w_shift, 15)


def flare_term(center_range, kernel_entry, aggressor, config):
    range_diff = abs(center_range - aggressor.range)
    if range_diff > config.range_gate:
        return 0
    weight = config.wtable[weight_index(range_diff, config)]
    return config.kernel[kernel_entry] * aggressor.intensity * weight


def flare(center_range, neighbours, config):
    """F for one center echo; neighbours holds (kernel entry, Aggressor)."""
    return sum(flare_term(center_range, entry, aggressor, config)
               for entry, aggressor in neighbours)


def confidence(amp, flare_sum, config):
    product = flare_sum * config.margin
    if product > 0 and amp > 0:
        value = 128 + log2_eighths(product) - log2_eighths(amp) - 160
        return max(0, min(255, value))
    if product > 0:
        return 255
    if amp == 0:
        return 128
    return 0


def judge(echo, saturated, flare_sum, config):
    """Ghost flag and confidence of a valid echo before the mode applies."""
    if saturated or flare_sum < config.t_min << 8:
        return 0, 0
    ghost = int(echo.amp << 20 <= flare_sum * config.margin)
    return ghost, confidence(echo.amp, flare_sum, config)


def apply_mode(ghost, conf, mode):
    """Ghost and confidence as sent, and whether the record is sent at all."""
    if mode == MODE_OFF:
        return 0, 0, True
    if mode == MODE_FLAG:
        return ghost, conf, True
    if mode == MODE_REMOVE:
        return 0, conf, not ghost
    raise ValueError(f"mode {mode} is not defined")
