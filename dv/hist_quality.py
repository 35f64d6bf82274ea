#!/usr/bin/env python3
"""Echo quality of the histogram engine on street-like frames with known truth."""

import argparse
import sys
from dataclasses import dataclass
from pathlib import Path

DV = Path(__file__).resolve().parent
sys.path.insert(0, str(DV / "model"))
import numpy as np  # noqa: E402
from bsu_hist_model.arith import scan_lane  # noqa: E402
from bsu_hist_model.build import Build  # noqa: E402
from bsu_hist_model.scenes.builder import Physics  # noqa: E402
from bsu_hist_model.scenes.physical import (PULSE_SIGMA, physical_config,  # noqa: E402
                                            pixel_rates, place_retros, street)

BUILD = Build()
SEEDS = (301, 302, 303, 304, 305, 306)
ROWS = 8
GROUPS = 4
RETROS = 6

# A reported range matches a surface within one coarse bin. A piled-up
# return is reported where the survivors run out, on the leading edge, so a
# retroreflector also matches up to three pulse widths early.
SURFACE_TOLERANCE = 1.0
RETRO_EARLY = 3 * PULSE_SIGMA + 1.0

# Pairs of surfaces for the second-echo figure: a first return bright
# enough to pile up (at least one photon per shot) that still lets some
# shots through, and a second one well behind it
PAIR_SEEDS = (401, 402, 403, 404)
PAIR_GROUPS = 16
PAIR_SHOTS = 64
FIRST_PHOTONS = (1.0, 3.0)
SECOND_PHOTONS = (0.4, 2.0)
SECOND_GAP = (20, 200)


@dataclass
class Pixel:
    truth: list
    corrected: list


def echo_positions(echoes, shift):
    return [echo.range / (1 << shift) for echo in echoes]


def frame_pixels(seed):
    rng = np.random.default_rng(seed)
    config = physical_config(BUILD, GROUPS, ROWS)
    physics = Physics(rng, BUILD, config, gate_bins=BUILD.bins + 24)
    grid = street(rng, ROWS, config.cols, BUILD.bins)
    place_retros(rng, grid, RETROS, BUILD.bins)
    ambient = rng.uniform(0.0005, 0.006)
    shots = int(rng.choice([32, 48, 64]))
    pixels = []
    for row in range(ROWS):
        for number in range(GROUPS):
            lanes = grid[row][number * BUILD.group:(number + 1) * BUILD.group]
            rates, _ = pixel_rates(rng, physics, lanes, ambient)
            counts = np.zeros((BUILD.group, BUILD.bins), dtype=np.int64)
            for hits in physics.shoot(rates, shots):
                for lane, stamp in hits:
                    time_bin = stamp >> config.bin_shift
                    if time_bin < BUILD.bins:
                        counts[lane, time_bin] += 1
            for lane, surfaces in enumerate(lanes):
                result = scan_lane(counts[lane], shots, config, BUILD.bins)
                pixels.append(Pixel(
                    truth=surfaces,
                    corrected=echo_positions(result.echoes,
                                             config.bin_shift)))
    return pixels


def pair_pixels(seed):
    rng = np.random.default_rng(seed)
    config = physical_config(BUILD, 1, PAIR_GROUPS)
    physics = Physics(rng, BUILD, config)
    pixels = []
    for _ in range(PAIR_GROUPS):
        rates = physics.flat(0.0005)
        pairs = []
        for lane in range(BUILD.group):
            first = rng.uniform(60, BUILD.bins // 2)
            second = first + rng.uniform(*SECOND_GAP)
            pairs.append((first, second))
            physics.add_pulse(rates, lane, first, rng.uniform(*FIRST_PHOTONS),
                              sigma=PULSE_SIGMA)
            physics.add_pulse(rates, lane, second,
                              rng.uniform(*SECOND_PHOTONS), sigma=PULSE_SIGMA)
        counts = np.zeros((BUILD.group, BUILD.bins), dtype=np.int64)
        for hits in physics.shoot(rates, PAIR_SHOTS):
            for lane, stamp in hits:
                counts[lane, stamp >> config.bin_shift] += 1
        for lane, (first, second) in enumerate(pairs):
            found = []
            for corrected in (True, False):
                result = scan_lane(counts[lane], PAIR_SHOTS, config,
                                   BUILD.bins, corrected)
                positions = echo_positions(result.echoes, config.bin_shift)
                found.append(any(abs(p - second) <= SURFACE_TOLERANCE
                                 for p in positions))
            pixels.append(found)
    return pixels


def matches(position, surface):
    if surface.reflectivity < 0:
        return (surface.position - RETRO_EARLY <= position
                <= surface.position + SURFACE_TOLERANCE)
    return abs(position - surface.position) <= SURFACE_TOLERANCE


def figures(pixels):
    surfaces = found = false = 0
    for pixel in pixels:
        for surface in pixel.truth:
            if surface.reflectivity >= 0:
                surfaces += 1
                found += any(matches(p, surface) for p in pixel.corrected)
        false += sum(not any(matches(p, s) for s in pixel.truth)
                     for p in pixel.corrected)
    return surfaces, found, false


def share(part, whole):
    return f"{100.0 * part / whole:.1f} %" if whole else "n/a"


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=str(DV.parent / "build" /
                                                  "quality_hist"))
    args = parser.parse_args(argv)

    pixels = []
    for seed in SEEDS:
        pixels += frame_pixels(seed)
    surfaces, found, false = figures(pixels)
    pairs = []
    for seed in PAIR_SEEDS:
        pairs += pair_pixels(seed)
    cases = len(pairs)
    recovered = sum(corrected for corrected, _ in pairs)
    recovered_raw = sum(raw for _, raw in pairs)
    if not pixels or not surfaces or not cases:
        print("hist_quality: the frames hold no surface or no second echo "
              "to measure", file=sys.stderr)
        return 1

    lines = [
        "Figures of the reference model's arithmetic, which matches the RTL "
        "bit for bit on the regression's scenes.",
        f"Build {BUILD.line()}, {len(pixels)} pixels in {len(SEEDS)} frames "
        f"of {ROWS} x {GROUPS * BUILD.group}, seeds "
        f"{', '.join(str(seed) for seed in SEEDS)}.",
        f"true surfaces reported within one bin: {share(found, surfaces)} "
        f"({found} of {surfaces} surfaces)",
        f"false echoes per pixel: {false / len(pixels):.4f} "
        f"({false} echoes in {len(pixels)} pixels)",
        f"Second echoes: {cases} pixels of {len(PAIR_SEEDS)} frames with a "
        f"first return of {FIRST_PHOTONS[0]} to {FIRST_PHOTONS[1]} photons "
        f"per shot and a second of {SECOND_PHOTONS[0]} to "
        f"{SECOND_PHOTONS[1]}, {SECOND_GAP[0]} to {SECOND_GAP[1]} bins "
        f"behind, {PAIR_SHOTS} shots.",
        f"second echoes behind a piled-up first echo, with the correction: "
        f"{share(recovered, cases)} ({recovered} of {cases} pixels)",
        f"second echoes behind a piled-up first echo, without the correction "
        f"(a variant that exists only in the model and takes the raw counts "
        f"h[b] as T(N) - T(N - h[b]) in place of lambda[b]): "
        f"{share(recovered_raw, cases)} ({recovered_raw} of {cases} pixels)",
    ]
    build_dir = Path(args.build_dir)
    build_dir.mkdir(parents=True, exist_ok=True)
    (build_dir / "hist_quality.txt").write_text("\n".join(lines) + "\n",
                                                encoding="ascii")
    for line in lines:
        print(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
