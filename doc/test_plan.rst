Test plan
=========

The reference model in ``dv/model`` writes every scene and its expected records
from the interface specification. The testbench in ``dv/tb`` replays scenes in
the four-state simulator (random start state, assertions on) and in Verilator,
and ``dv/tests/regression.txt`` lists the runs. Hard units also have
testbenches of their own under ``dv/unit``.

Top-level scenes
----------------

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
     - Status
   * - random scenes on fixed seeds
     - records bit for bit, statistics, one head end to end
     - in the suite
   * - aggressor at each frame corner
     - out-of-frame masking without replication
     - in the suite
   * - saturated pixel with a weaker second echo
     - summary choice, saturated echoes never ghosts
     - in the suite
   * - two aggressors at different ranges
     - range gate and w table per aggressor
     - in the suite
   * - last pixel without a return (DR-4)
     - statistics publish without a last record
     - in the suite
   * - modes off, flag and remove (DR-5)
     - last-of-pixel after removal
     - in the suite
   * - reset in mid-traffic, then an access and a beat in the first cycle
       after reset
     - reset isolation, first-cycle acceptance
     - in the suite
   * - default-size frame (512 x 128, one head, full rate)
     - full geometry, flush of a long line
     - in the suite
   * - two and four heads at full rate, windows completing together (DR-1)
     - latency target, final wait bound (``latency_in_phase``)
     - in the suite
   * - heads at different rates and phases
     - isolation of rates (``multi_rate``)
     - in the suite
   * - egress stalled for a whole frame, then released
     - order after a stall, drops equal counters (``stall_frame``)
     - in the suite
   * - isolation: egress at 5 %, head 0 three echoes, head 1 one (SR-1)
     - head 1 loses nothing, head 0 losses equal its counters (``isolation``)
     - in the suite; fails at four heads, listed as a known issue
   * - R = 1, four heads, mixed echo counts, egress free and throttled (DR-7)
     - one record per cycle into the egress (``r1_mixed``, ``r1_mixed_half``)
     - in the suite
   * - frames of 125 to 128 rows back to back (DR-3)
     - slot rings across frames (``rows_mod``)
     - in the suite
   * - every error cause, truncation in rows 0 to 2, disable in mid-frame
     - abort rule, counters (``errors``)
     - in the suite
   * - every error cause during a flush and right after a frame start, with
       another head streaming
     - isolation of errors between heads (``error_matrix``)
     - in the suite
   * - truncation while other heads are busy (SR-3)
     - the scored set does not depend on load (``review_abort_load``)
     - in the suite
   * - stray line after a complete frame, enable cleared during a flush (SR-4)
     - complete frames stay complete (``review_after_complete``)
     - in the suite
   * - reconfiguration between back-to-back frames (DR-2, DR-6)
     - commit travels with the frame (``reconfig``)
     - in the suite
   * - armed commit, then truncation in row 0, then unarmed frames (SR-2)
     - committed set survives the rewind (``review_commit_rewind``)
     - in the suite
   * - shadow write and arm write in the commit cycle (DR-10)
     - commit atomicity (``commit_race``)
     - in the suite
   * - frames of another width without blanking at ``P = 2 x NUM_HEADS``
     - flush sweeps meet the next frame (``b2b_narrower``, ``b2b_wider``,
       ``b2b_equal``, ``b2b_narrower_slow``)
     - in the suite; the narrower cases fail, listed as known issues
   * - reconfiguration, truncation in rows 0 to 2 and ``ENABLE`` toggles
       with another head streaming
     - isolation and commit per frame (``reconfig_b2b``, ``truncate_rows``,
       ``enable_toggle``)
     - in the suite
   * - last echo a ghost, in remove mode and under a ghost-first drop
     - last-of-pixel after removal and drops, exact drop counts
       (``ghost_last``, ``ghost_drop``)
     - in the suite
   * - resets at a frame start, in mid-frame, during a flush and with the
       egress stalled
     - reset isolation, ready, a beat and an access in the first cycle
       (``reset_matrix``)
     - in the suite
   * - amplitude zero with and without zero margin (DR-11)
     - confidence zero cases at the top (``review_zero_amp``)
     - in the suite

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Unit
     - What it shows
   * - ingress and classifier
     - each framing error, truncation on a one-beat pixel, overflow, commit
       alignment
   * - engine
     - scorer arithmetic against an independent implementation, final wait
       bound, no idle cycle
   * - egress
     - admission rule, ghost-first drops, last bit, order, reserve
   * - register file
     - reset values, access types, errors, commit, counters, interrupt

Coverage
--------

Every Verilator build of ``make test`` counts the design's lines, branches and
cover points, and every run writes its counts into the build folder
(``coverage/`` for the top-level scenes, ``unit/<unit>/coverage/`` for the unit
builds). ``make coverage`` only merges these files and reads the merged report
with ``dv/coverage.py``, so the regression runs once. Only passing runs count,
and the four-state runs count nothing.

A line is a source line of one of Verilator's statement blocks, and a branch is
one arm of an ``if``, a ``case`` or a ``?:``. Both are merged over instances,
builds and runs, and testbench code is not counted. Each RTL file and the total
must reach 90 % of their lines and of their branches. An exclusion names its
lines and gives its reason in ``dv/coverage_waivers.txt``, and the report lists
every line and arm still uncovered.

Cover points
~~~~~~~~~~~~

Cover points are ``BSU_COVER`` properties in the RTL and cover groups in
``dv/tb/bsu_tb_cover.sv``, which is bound into the top-level testbench. Verilator
counts both. The target fails on every point of this table that is missing from
the data or never hit. A pattern with ``*`` stands for every point or bin that
it matches, and a bin that no build can reach is waived by name.

A property inside a ``for`` generate loop is one point in Verilator's data, so a
point that must be hit per head is written as a cross with the head.

The error cross samples the ingress at the beat (or the cycle) that raises the
error, and takes its phase in this order:

* ``flush`` when the head's window former is running the flush of a frame,
* ``after_start`` when the frame in progress has not yet finished row 0,
* ``mid_frame`` when it has.

Errors outside a frame (a long frame, or a frame start refused without a frame
in progress) have no phase bin. A long-frame error always meets a complete
frame, so its ``mid_frame`` and ``after_start`` bins are waived.

.. list-table::
   :header-rows: 1

   * - Point
     - What it shows
     - Hit by
   * - ``cg_head_error.x_cause_phase.*``
     - every error cause in mid-frame, during a flush and right after a frame
       start
     - ``error_matrix``, ``enable_toggle`` and ``random_multihead``
   * - ``cov_commit_same_cycle_write``
     - a commit in the same cycle as a shadow write
     - ``commit_race``
   * - ``cov_shadow_write_at_commit``
     - a shadow write in the cycle of an armed commit
     - ``commit_race``, register-file unit test
   * - ``cov_arm_write_at_commit``
     - an arm write in the cycle of an armed commit
     - ``commit_race``, register-file unit test
   * - ``cov_unarmed_frame``
     - a frame start without an armed shadow
     - ``b2b_equal``
   * - ``cov_abort_behind_flush``
     - an abort parked behind a flush
     - not in the RTL yet
   * - ``cov_write_behind_sweep``
     - a write of the next frame behind a flush sweep
     - not in the RTL yet
   * - ``cov_flush_dda``
     - the paced flush path
     - not in the RTL yet
   * - ``cov_final_wait_bound``
     - a final that waits within one cycle of its bound
     - ``latency_in_phase``
   * - ``cov_early_wait_bound``
     - early work that waits within one cycle of its bound
     - ``latency_in_phase``
   * - ``cg_egress_drop.x_head_kind.*``
     - ghost-first and whole-pixel drops of every head
     - ``ghost_drop`` and ``stall_frame`` at four heads, except head 3
   * - ``cov_drop_ghost``
     - a ghost-first drop
     - ``ghost_drop``
   * - ``cov_drop_pixel``
     - a whole-pixel drop
     - ``ghost_drop``
   * - ``cov_page_reuse``
     - a freed egress page taken again
     - ``latency_in_phase``
   * - ``cov_cut_through``
     - a record that leaves through the cut-through path
     - ``latency_in_phase``
   * - ``cov_prefetch``
     - a pixel that leaves through the prefetch path
     - ``ghost_drop``
   * - ``cov_mode_off_ghost``
     - a ghost in mode off
     - ``modes``
   * - ``cov_mode_flag_ghost``
     - a ghost in mode flag
     - ``modes``
   * - ``cov_mode_remove_ghost``
     - a ghost in mode remove
     - ``modes``
   * - ``cov_conf_0``
     - confidence 0
     - ``review_zero_amp``
   * - ``cov_conf_128``
     - confidence 128
     - ``review_zero_amp``
   * - ``cov_conf_255``
     - confidence 255
     - ``review_zero_amp``
   * - ``cov_abort_with_start``
     - an abort marker and a frame-start beat in the same cycle
     - ``errors``, ``truncate_rows``
   * - ``cov_marker_waits``
     - an abort marker that waits for room in the pixel FIFO
     - ``error_matrix``, ingress unit test
   * - ``cov_refused_start``
     - a frame start refused for lack of room
     - ingress unit test
   * - ``cov_partial_pixel_thrown``
     - an abort that throws away valid beats of a partial pixel
     - ``error_matrix``, ingress unit test
   * - ``cov_discard_backlog``
     - discard pulses that are held back and counted later
     - ``error_matrix``, ingress unit test
   * - ``cov_disable_with_beat``
     - an enable clear in the cycle of a beat of the frame
     - none yet
   * - ``cov_start_line_end``
     - a line end on a frame-start beat, which is ignored
     - ``error_matrix``, ingress unit test
   * - ``cov_watch_ended``
     - a beat while disabled that ends the long-frame check
     - ``enable_toggle``, ingress unit test
   * - ``cov_intensity_tie``
     - two saturated echoes of equal intensity
     - ``sat_second_echo``
   * - ``cov_irq_clear_meets_event``
     - an interrupt clear in the cycle of a new event
     - register-file unit test
   * - ``cov_count_clear_meets_error``
     - an error-counter clear in the cycle of an error
     - register-file unit test
