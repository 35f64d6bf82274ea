"""Scene catalogue."""

from functools import partial

from . import (burst_echoes, coverage, cut_runs, directed, edges, fifo_rate,
               flush_aborts, flush_bursts, flush_echoes, matrix, multihead,
               random_multihead, randomized, rate, review, row_r_aborts,
               software)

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
    "isolation": multihead.build_isolation,
    "latency_in_phase": multihead.build_latency_in_phase,
    "latency_slow_head": multihead.build_latency_slow_head,
    "multi_rate": multihead.build_multi_rate,
    "stall_frame": multihead.build_stall_frame,
    "r1_mixed": multihead.build_r1_mixed,
    "r1_mixed_half": partial(multihead.build_r1_mixed, sink_percent=50),
    "final_bound": multihead.build_final_bound,
    "review_commit_rewind": review.build_review_commit_rewind,
    "review_abort_load": review.build_review_abort_load,
    "review_after_complete": review.build_review_after_complete,
    "review_zero_amp": review.build_review_zero_amp,
    "b2b_narrower": partial(matrix.build_b2b, kind="narrower"),
    "b2b_wider": partial(matrix.build_b2b, kind="wider"),
    "b2b_equal": partial(matrix.build_b2b, kind="equal"),
    "b2b_narrower_slow": partial(matrix.build_b2b, kind="narrower_slow"),
    "random_multihead": random_multihead.build_random_multihead,
    "random_multihead_drops": partial(random_multihead.build_random_multihead,
                                      drops=True),
    "random_multihead_wide": partial(random_multihead.build_random_multihead,
                                     wide=True),
    "flush_narrow": random_multihead.build_flush_narrow,
    "rate_narrower": rate.build_rate_narrower,
    "rate_blanked": rate.build_rate_blanked,
    "rate_wider": rate.build_rate_wider,
    "rate_equal": rate.build_rate_equal,
    "rate_row_r": rate.build_rate_row_r,
    "rate_row_r_early": partial(rate.build_rate_row_r, early=True),
    "rate_all_heads": rate.build_rate_all_heads,
    "rate_isolation": rate.build_rate_isolation,
    "rate_narrower_spare": partial(rate.build_rate_narrower, spare=True),
    "rate_blanked_spare": partial(rate.build_rate_blanked, spare=True),
    "rate_equal_spare": partial(rate.build_rate_equal, spare=True),
    "rate_all_heads_spare": partial(rate.build_rate_all_heads, spare=True),
    "rate_isolation_spare": partial(rate.build_rate_isolation, spare=True),
    "disable_on_beat": coverage.build_disable_on_beat,
    "work_at_last_line": coverage.build_work_at_last_line,
    "slow_last_line": coverage.build_slow_last_line,
    "error_matrix": matrix.build_error_matrix,
    "reconfig_b2b": matrix.build_reconfig_b2b,
    "truncate_rows": matrix.build_truncate_rows,
    "enable_toggle": matrix.build_enable_toggle,
    "commit_race": matrix.build_commit_race,
    "ghost_last": matrix.build_ghost_last,
    "ghost_drop": matrix.build_ghost_drop,
    "reset_matrix": matrix.build_reset_matrix,
    "stats_frames": software.build_stats_frames,
    "stats_drops": software.build_stats_drops,
    "commit_edge": edges.build_commit_edge,
    "enable_edges": edges.build_enable_edges,
    "abort_restart": edges.build_abort_restart,
    "flush_aborts": flush_aborts.build_flush_aborts,
    "flush_aborts_narrow": partial(flush_aborts.build_flush_aborts,
                                   narrow=True),
    "b2b_fastest": flush_aborts.build_b2b_fastest,
    "b2b_fastest_dense": partial(flush_aborts.build_b2b_fastest, dense=True),
    "cut_run": cut_runs.build_cut_run,
    "event_cycle": flush_aborts.build_event_cycle,
    "ingress_framing": flush_aborts.build_ingress_framing,
}

SCENES.update({f"rate_row_r_spare_{part + 1}":
               partial(rate.build_rate_row_r, spare=True, part=part,
                       parts=rate.ROW_R_PARTS)
               for part in range(rate.ROW_R_PARTS)})
SCENES.update({f"wider_{narrow}_{wide}":
               partial(fifo_rate.build_wider, widths=(narrow, wide))
               for narrow, wide in fifo_rate.WIDER_PAIRS})
SCENES["wider_16_40_half"] = partial(fifo_rate.build_wider, widths=(16, 40),
                                     density=0.5)
SCENES["cut_frames"] = fifo_rate.build_cut_frames
SCENES.update({f"flush_cuts_{cuts}":
               partial(fifo_rate.build_flush_cuts, cuts=cuts)
               for cuts in fifo_rate.FLUSH_CUTS})
SCENES["burst_starve"] = fifo_rate.build_burst_starve
SCENES["burst_starve_equal"] = partial(fifo_rate.build_burst_starve,
                                       equal=True)
SCENES.update({shape.name: partial(burst_echoes.build_burst_echoes,
                                   shape=shape)
               for shape in burst_echoes.SHAPES})
SCENES["rate_row_r_full"] = partial(rate.build_rate_row_r, spare="full", part=0,
                                    parts=rate.ROW_R_PARTS)
SCENES.update({case.name: partial(flush_echoes.build_flush_echoes, case=case)
               for case in flush_echoes.CASES})
SCENES.update({case.name: partial(flush_bursts.build_flush_bursts, case=case)
               for case in flush_bursts.CASES})
SCENES.update({name: partial(row_r_aborts.build_row_r_aborts, cuts=cuts)
               for name, cuts in row_r_aborts.SCENE_CUTS.items()})
SCENES["row_r_heads"] = row_r_aborts.build_row_r_heads


def build_scene(name, build, seed):
    if name not in SCENES:
        raise KeyError(f"unknown scene {name}")
    return SCENES[name](name, build, seed)
