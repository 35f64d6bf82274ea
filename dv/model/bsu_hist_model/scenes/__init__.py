"""Scene catalogue."""

from . import cut, cut_runs, directed, framing, physical, randomized, rate, review

SCENES = {
    "random": randomized.build_random,
    "physical": physical.build_physical,
    "hand_worked": directed.build_hand_worked,
    "errors": directed.build_errors,
    "hit_discards": framing.build_hit_discards,
    "enable_toggle": framing.build_enable_toggle,
    "commit_race": framing.build_commit_race,
    "reconfig": framing.build_reconfig,
    "back_to_back": framing.build_back_to_back,
    "reset": framing.build_reset,
    "stall": framing.build_stall,
    "empty_pixels": framing.build_empty_pixels,
    "extremes": framing.build_extremes,
    "wide_row": framing.build_wide_row,
    "echo_limit": framing.build_echo_limit,
    "pixel_gap": framing.build_pixel_gap,
    "overflow": rate.build_overflow,
    "rate_inside": rate.build_rate_inside,
    "rate_outside": rate.build_rate_outside,
    "review_hr1": review.build_review_hr1,
    "review_hr2": review.build_review_hr2,
    "review_hr3": review.build_review_hr3,
    "review_hr4": review.build_review_hr4,
    "review_hr5": review.build_review_hr5,
    "cut_reference": cut.build_cut_reference,
    "cut_dense": cut.build_cut_dense,
    "cut_shots": cut.build_cut_shots,
    "cut_shots_later": cut.build_cut_shots_later,
    "cut_end_starts": cut.build_cut_end_starts,
    "cut_chain": cut.build_cut_chain,
    "cut_chain_end_starts": cut.build_cut_chain_end_starts,
    "cut_run": cut.build_cut_run,
    "cut_runs_filed": cut_runs.build_cut_runs_filed,
    **{name: cut_runs.reference_builder(name)
       for name in cut_runs.REFERENCE_RUNS},
    "cut_runs_gaps": cut_runs.build_cut_runs_gaps,
    "cut_runs_long": cut_runs.build_cut_runs_long,
    "cut_runs_two_heads": cut_runs.build_cut_runs_two_heads,
    "cut_runs_stall": cut_runs.build_cut_runs_stall,
    "cut_run_reference": cut_runs.build_cut_run_reference,
    "cut_run_dense": cut_runs.build_cut_run_dense,
}


def build_scene(name, build, seed):
    if name not in SCENES:
        raise ValueError(f"unknown scene {name!r}")
    return SCENES[name](build, seed)
