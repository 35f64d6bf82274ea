"""Scene catalogue."""

from functools import partial

from . import directed, randomized

SCENES = {
    "random": randomized.build_random,
    "physical": directed.build_physical,
    "corners": directed.build_corners,
    "sat_second_echo": directed.build_sat_second_echo,
    "two_ranges": directed.build_two_ranges,
    "empty_last": directed.build_empty_last,
    "modes": directed.build_modes,
    "reset": directed.build_reset,
    "errors": directed.build_errors,
    "reconfig": directed.build_reconfig,
    "rows_mod": directed.build_rows_mod,
    "stall": directed.build_stall,
    "stall_drops": partial(directed.build_stall, drops=True),
    "full_rate": directed.build_full_rate,
    "hand_worked": directed.build_hand_worked,
    "two_heads": directed.build_two_heads,
}


def build_scene(name, build, seed):
    if name not in SCENES:
        raise KeyError(f"unknown scene {name}")
    return SCENES[name](name, build, seed)
