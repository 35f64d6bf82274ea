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
     - in the suite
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
     - in the suite; the narrower cases break the rate rule for narrower
       frames and fail, listed as known issues
   * - narrower, wider and equal frames without blanking at the rate rule's
       smallest interval, with R old line times of blanking, row R around
       the last sweep column, every head changing width at once, and the
       isolation case across a width change; the plain scenes run at
       ``NUM_HEADS x (1 + COLS_prev / COLS)``, one slot per pixel less than
       the rule, and the ``_spare`` variants at the rule itself
     - the flush pacing inside the rate rule and at its edges (``rate_*``)
     - in the suite; the runs that fall outside the rule, its second bound or
       the engine budget fail, listed as known issues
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
   * - ``ENABLE`` cleared by a write placed on a beat of the frame: in
       mid-frame, on the second beat of a pixel, on the frame's last line end
       and on its second pixel
     - the beat already sees ``ENABLE`` clear and is discarded with the rest
       of the frame (``disable_on_beat``)
     - in the suite
   * - frames without echoes, with the last pixel's echo only and with echoes
       in the last row only, with and without blanking
     - a frame whose first job comes after its last pixel
       (``work_at_last_line``)
     - in the suite
   * - a last line that lasts more than 2^20 cycles (about 11 ms)
     - the flush paced by the saturated line time (``slow_last_line``)
     - in the suite
   * - one case per reset epoch on every head: an empty last pixel with the
       interrupt masked, every echo flagged and then every echo removed, a
       short line during the previous frame's flush, an extra echo in row 0,
       ``ENABLE`` cleared inside the first pixel; counters read in cycle 0
       after each reset
     - exact statistics, counters and ``IRQ_STATUS`` of each case as software
       reads them (``stats_frames``)
     - in the suite
   * - a frame dropped whole once the reserve is full and ``POOL_SHARE`` is 0
     - zero admitted records, exact drop counts and drop status
       (``stats_drops``)
     - in the suite
   * - 16 frames without blanking, each armed with a one-field change, with
       borderline aggressors at pixel (0, 0) and at the last pixel
     - every pixel on its own frame's set, ``ARM`` set until its commit
       (``commit_edge``)
     - in the suite
   * - ``ENABLE`` set and cleared by writes placed on the frame-start beat, the
       beats around it and a line end
     - the beat sees the write of its own transfer cycle (``enable_edges``)
     - in the suite
   * - every abort cause in rows 0 to R, the next frame starting in the next
       cycle, with and without a flush running
     - no frame start refused after an abort, commits of a cut frame kept
       (``abort_restart``)
     - in the suite
   * - bursts at ``2 x NUM_HEADS`` in which one head leads and the others
       complete their windows together
     - finals and early work at their wait bounds at three and four heads
       (``final_bound``)
     - in the suite
   * - a wider frame two cycles after a narrower one, 600 one-beat frames
       each cut by the next, frames cut while a flush runs, a bursty head of
       weight 15 beside steady heads, 2,100 cut frames that send no record
     - no pixel FIFO overflow inside the rate rule, every cut counted as a
       truncation (``wider_*``, ``cut_frames``, ``flush_cuts_*``,
       ``burst_starve``, ``burst_starve_equal``, ``cut_run``)
     - in the suite
   * - 8 pixels of two to four echoes in a row, in one row or in R + 1 rows,
       on a head that streams one-echo pixels at P = 2 to 12 at one head, and
       beside other steady heads at 25 % to 75 % of the engine, at P = 4 to 6
       at two heads, P = 6 to 8 at three and P = 8 and 10 at four
     - where a burst with more echoes than the average overflows the pixel
       FIFO, bracketed per head count, load and burst rows
       (``burst_echoes_*``)
     - in the suite, 50 of 156 fail as listed known issues
   * - a 16-column frame one cycle after a 512-column frame whose last R
       rows carry echoes, its first R rows at the second bound of the rate
       rule for narrower frames, at 1.1 times it, or slow enough that one
       echo in every flushed center (sent at ``P = 4``) takes the whole
       engine budget; the flushed echoes spread evenly at 0.16 and 0.30 per
       pixel (50 and 94 % of the budget) or at 95 % of the budget, or in
       runs of eight two-echo pixels; at ECHOES 1 to 3, at two heads and at
       R = 1; and 200 or 257 columns after 512 at the first bound
     - the flush sweeps keep up while the flushed centers load the engine,
       and both frames complete without a head error (``flush_echoes*``)
     - in the suite, 1 of 15 fails in both simulators as a listed known issue
   * - the same 16-column frame at its second bound plus 0.5 % after a
       frame of MAX_COLS columns (512 or 1024) whose last R rows hold one
       beat per pixel, valid only in runs of seven or eight one-echo pixels
       every 48, or in runs of eight every 128 (120 with more heads) with
       one-echo pixels between them at 80 % of the budget; the first run 16
       to 40 pixels into the row or staggered by head; at one to four heads,
       with runs of eight every 32 at the bound plus 5 %, and controls at the
       bound plus 10 % and with runs 96 apart; at three and four heads also
       runs of eight with 11 or 13 valid echoes every 120, at the burst limit
       of flushed centers, with one-echo pixels between them at 60 % of the
       budget
     - runs inside the burst limit of flushed centers at their release
       interval, on every head at once, and every stretch inside the budget
       keep the pixel FIFO from overflowing, and both frames complete on
       every head (``flush_bursts_*``)
     - in the suite, every run passes in both simulators

The register-header test (``dv/header``, run by ``make test``) drives the block
through the C header over DPI at one, two and four heads. It touches every
register and field of the map, checks ``irq_o`` for each interrupt cause with
and without its enable bit, places a truncation at 28 offsets around a read, a
``W1C`` and a clearing write to check the event cycle, counts 300 truncations
past 8 bits, and checks every register at its reset value after a reset in
mid-traffic.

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
       bound, no idle cycle, and in dense runs at three and four heads every
       head's early and final waits equal to their bounds
   * - egress
     - admission rule, ghost-first drops, last bit, order, reserve
   * - register file
     - reset values, access types, errors, commit, counters, interrupt

Regression runs
---------------

``dv/run_tests.py`` treats scene generation, the Verilator builds and every run
as tasks of one pool of ``-j`` workers. A run starts as soon as its scene is
written and, in Verilator, its model is built. The first four-state run of each
build fills the simulator's cache before the other runs of that build start.
Among the ready tasks, the one with the longest chain of work behind it goes
first. The lengths come from ``run_times.json`` in the build folder, which
every run rewrites, or else from the scene's length in cycles, so the
performance scenes (``latency_in_phase``, ``isolation``, ``multi_rate`` and
``full_rate``) start early. ``dv/unit/run_units.py`` runs each Verilator build
of a unit as a make goal of its own, longest first.

The performance scenes take most of the Verilator run time, because counting
coverage makes a run about three times slower, yet they hit no line, branch or
point that the other runs miss. They still count it, because a second model of
their five builds without counters would cost about as much compile time as it
saves.

Coverage
--------

Every Verilator build of ``make test`` counts the design's lines, branches and
cover points, and every run writes its counts into the build folder
(``coverage/`` for the top-level scenes, ``unit/<unit>/coverage/`` for the unit
builds). ``make coverage`` runs in CI after ``make test``. It only merges these
files and reads the merged report with ``dv/coverage.py``, so the regression
runs once. Only passing runs count, and the four-state runs count nothing.

The target fails when the top level or a unit left no data, when a run's data
or the merged result cannot be parsed, when a file or the total misses the
threshold below, and when a point of the cover-point table is missing or never
hit. ``dv/coverage.py --runs PATTERN`` lists every run that hits the matching
points.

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
     - ``error_matrix``, ``enable_toggle`` (disable during a flush) and
       ``disable_on_beat`` (disable right after a frame start)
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
     - ``b2b_equal``, ``commit_race`` and most scenes with several frames
   * - ``cov_abort_behind_flush``
     - an abort parked behind a flush
     - ``error_matrix``, ``truncate_rows``, ``enable_toggle``, former unit test
   * - ``cov_write_behind_sweep``
     - a write of the next frame behind a flush sweep
     - ``b2b_equal``, ``b2b_wider``, ``error_matrix``
   * - ``cov_flush_dda``
     - the paced flush path
     - ``b2b_equal``, ``b2b_wider``, ``error_matrix``
   * - ``cov_final_wait_bound``
     - a final that waits within one cycle of its bound
     - see the table of wait bounds below
   * - ``cov_early_wait_bound``
     - early work that waits within one cycle of its bound
     - see the table of wait bounds below
   * - ``cov_short_wait_bound``
     - early work of a head with a filling pixel FIFO that waits within one
       cycle of its short bound
     - ``burst_starve`` at two and four heads, engine unit test
   * - ``cg_egress_drop.x_head_kind.*``
     - ghost-first and whole-pixel drops of every head
     - ``ghost_drop`` at two heads (head 0) and at four heads on seeds 89 (head
       1) and 91 (head 3), ``stall_frame`` at four heads (head 2)
   * - ``cov_drop_ghost``
     - a ghost-first drop
     - ``ghost_drop``, ``stall_drops``, egress unit test
   * - ``cov_drop_pixel``
     - a whole-pixel drop
     - ``ghost_drop``, ``stall_drops``, egress unit test
   * - ``cov_page_reuse``
     - a freed egress page taken again
     - ``latency_in_phase``, ``full_rate``, ``b2b_equal``
   * - ``cov_cut_through``
     - a record that leaves through the cut-through path
     - ``latency_in_phase`` and nearly every scene
   * - ``cov_prefetch``
     - a pixel that leaves through the prefetch path
     - ``ghost_drop``, ``stall``, ``r1_mixed_half``
   * - ``cov_mode_off_ghost``
     - a ghost in mode off
     - ``modes``
   * - ``cov_mode_flag_ghost``
     - a ghost in mode flag
     - ``modes`` and most scenes
   * - ``cov_mode_remove_ghost``
     - a ghost in mode remove
     - ``modes``, ``ghost_last``
   * - ``cov_conf_0``
     - confidence 0
     - ``review_zero_amp``, ``hand_worked``
   * - ``cov_conf_128``
     - confidence 128
     - ``review_zero_amp`` and most scenes
   * - ``cov_conf_255``
     - confidence 255
     - ``review_zero_amp``, ``ghost_last``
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
     - ``error_matrix``, ``disable_on_beat``, ingress unit test
   * - ``cov_discard_bound``
     - an abort that discards ECHOES + 1 beats in one cycle (a full pixel and
       its extra echo)
     - ingress unit test, register file unit test
   * - ``cov_disable_with_beat``
     - an enable clear in the cycle of a beat of the frame
     - ``disable_on_beat``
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
   * - ``cov_every_head_requests``
     - every head asks for the line store in the same cycle
     - ``latency_in_phase`` and every multi-head scene
   * - ``cov_write_then_read``
     - a line-store read granted right after a write
     - ``b2b_equal``, ``error_matrix``, ``ghost_drop``
   * - ``c_abort_no_pixel``
     - an abort of a frame that has no pixel in the former
     - ``error_matrix``, ``truncate_rows``, former unit test
   * - ``c_abort_waits_park``
     - an abort parked while another one is parked
     - ``error_matrix``, ``errors``, former unit test
   * - ``c_bank_wait``
     - a frame start that waits for its bank
     - former unit test
   * - ``c_forced_step``
     - a sweep column forced by a waiting pixel or abort
     - former unit test (one head, R = 1, one echo)
   * - ``c_rewind``
     - an abort before row R, which hands back parity and slots
     - ``review_commit_rewind``, ``truncate_rows``, ``disable_on_beat``
   * - ``c_partial_drop``
     - an aborted center that is scored for some echoes only
     - ``error_matrix``, ``enable_toggle``, ``empty_last``
   * - ``c_step_on_take``
     - a window step in the cycle that a job is taken
     - ``b2b_equal`` and most scenes

Wait bounds
~~~~~~~~~~~

A final waits at most ``(NUM_HEADS - 1) x ECHOES`` cycles for its first echo,
and early work waits at most the sum of ``2 x ECHOES x SCHED_WEIGHT`` over the
other heads. ``a_final_wait_bound`` and ``a_early_wait_bound`` check both in
every run. The cover points only show that a wait came within one cycle of its
bound, and because they merge over builds, a single-head build (bound 0) hits
``cov_final_wait_bound`` in every scene. The runs below reach each bound at
each head count. Note that at four heads only h4_c512_e3_r2 brings a final
within one cycle of its bound at the top level.

.. list-table::
   :header-rows: 1

   * - Heads
     - Final wait bound reached by
     - Early wait bound reached by
   * - 1
     - every single-head scene
     - every single-head scene at R = 2
   * - 2
     - ``latency_in_phase`` (h2_c512_e3_r2, h2_c512_e4_r2), ``b2b_equal``,
       ``commit_race``, engine unit test (2 heads, 3 echoes)
     - ``latency_in_phase`` (h2_c512_e3_r2, h2_c512_e4_r2), ``b2b_equal``,
       ``isolation``
   * - 3
     - ``final_bound`` (h3_c256_e2_r1), engine unit test (3 heads, 2 echoes;
       3 echoes aligned; dense at 2 and 3 echoes)
     - ``final_bound`` (h3_c512_e3_r2), engine unit test (3 heads dense,
       3 echoes with weights 1, 3, 15 and 2 echoes with weights 1, 15, 3)
   * - 4
     - ``final_bound`` (h4_c512_e3_r2), engine unit test (4 heads, 1 and 4
       echoes; 3 echoes dense)
     - ``latency_in_phase`` (h4_c512_e3_r2, h4_c512_e4_r2), ``final_bound``
       (h4_c512_e3_r2, h4_c512_e4_r2), ``stall_frame``,
       ``review_abort_load``, engine unit test (4 heads, 3 and 4 echoes;
       3 echoes dense with weights 1, 3, 7, 15)

Histogram engine
----------------

The engine's reference model (``dv/model/bsu_hist_model``, scenes listed in
``dv/model/hist_README.rst``) writes every scene's expected output beats,
statistics and error counters from the engine's specification. The testbench in
``dv/tb_hist`` replays them in both simulators, and ``dv/tests/hist_regression.txt``
lists the runs. The accumulator and the lane have testbenches of their own
under ``dv/unit``, and ``dv/hist_header`` tests the register header through
DPI.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
     - Status
   * - random and physical scenes on fixed seeds, every parameter at both ends
     - output beats bit for bit, statistics, error counters
     - in the suite
   * - every error cause at several points of a frame and a group
     - discard groups, statistics of aborted frames, other heads untouched
     - in the suite (``errors``, ``review_hr3``)
   * - hit discards of all three kinds
     - judgement order and counts
     - in the suite (``hit_discards``)
   * - ``ENABLE`` toggled, commits with writes in the acceptance and commit
       cycles, every field changed at a frame start
     - commit cycle and per-group configuration
     - in the suite (``enable_toggle``, ``commit_race``, ``reconfig``,
       ``review_hr5``)
   * - back-to-back frames, empty pixels, many candidates at
       ``ECHO_LIMIT`` 1, ``PIXEL_GAP`` 0 and 58
     - echo list, valid-clear beats, pacing
     - in the suite (``back_to_back``, ``empty_pixels``, ``echo_limit``,
       ``pixel_gap``)
   * - back-pressure that ends in an overflow, reset in mid-traffic
     - counted overflow, reset values, in-order prefixes
     - in the suite (``overflow``, ``stall``, ``reset``)
   * - the group-interval rule, inside and outside
     - keeps up inside, counted overflow outside
     - in the suite (``rate_inside``, ``rate_outside``, ``review_hr4``)
   * - a frame cut at every shot count of its group, at the reference pace
       and dense, followed by a frame that keeps the rule
     - the cut counted as a truncation, the next frame whole
       (``cut_reference``, ``cut_dense``, ``cut_shots``)
     - in the suite
   * - runs of 4 to 96 frames cut between two group ends: one-beat cuts at
       the reference pace (6 in the cycles right after a group end, 4, 5,
       8, 16 and 64, and every length from 4 to 16 and 80 in one scene),
       cuts of every kind at a beat every cycle in several gaps of one frame
       sequence and in one run of 96, every length from 4 to 16 and 80 with
       a hit in every cycle, the same runs on
       two heads in the same cycles, and six cuts with the output held low
       across the first, each twice the latency bound after the one before
       because the model cannot be certain of the room for closer cuts
       under back-pressure
     - every cut counted in ``ERR_TRUNCATED`` and in ``FRAME_COUNT`` as an
       aborted frame of cause 3, the frames before and after each run whole
       and bit for bit (``cut_runs_filed``, ``cut_runs_4`` to
       ``cut_runs_64``, ``cut_runs_gaps``, ``cut_runs_long``,
       ``cut_runs_two_heads``, ``cut_runs_stall``, ``cut_run_reference``,
       ``cut_run_dense``)
     - in the suite
   * - few and many shots in strong ambient light, a reflector swept past
       saturation
     - count guards, width and pile-up range
     - in the suite (``review_hr1``, ``review_hr2``)
   * - latency after a group end
     - the specification's bound
     - in the suite (``latency`` lines of ``hand_worked``, ``empty_pixels``,
       ``pixel_gap``)
   * - the engine chained into the suppressor
     - suppressor records against the chained model
     - not written yet
