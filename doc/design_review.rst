Design review
=============

The suppressor's plan was reviewed twice before design work, each time by
reviewers who had no part in it and worked concrete cases through it, and the
histogram engine's plan once. Every finding below was checked against the plan
and the plan was changed. The last column names the test or run that covers
the case, or says that it is not in the suite yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Heads whose windows complete in the same cycle make whole-pixel jobs
       wait for each other, and the block's own delay (56 to 58 cycles)
       exceeds the 42 cycles left after two line times.
     - missed requirement
     - Split scoring: 16 positions issued one column step early with per-head
       partial sums, the last 8 after the window completes. Finals have strict
       priority. Egress cut-through.
     - Scenes ``latency_in_phase`` at two and four heads, three and four
       echoes; ``dv/measure.py`` reports the worst figures.
   * - DR-2
     - New geometry committed while the previous frame's flush sweeps run
       makes the flush use the wrong column count.
     - data corruption
     - Geometry lives in the frame bank, and the former works with the bank of
       the frame it is finishing.
     - Scene ``reconfig`` (geometry larger and smaller between frames without
       blanking).
   * - DR-3
     - Row counts that are not a multiple of 2R make row 0 of the next frame
       overwrite a slot that the flush still needs.
     - data corruption
     - Ring pointers that advance at every line end and are never reset at a
       frame start. A concurrent assertion in the former checks that no slot is
       written before its last flush read.
     - Scene ``rows_mod`` (125 to 128 rows back to back) and the assertion in
       every top-level run.
   * - DR-4
     - A frame whose last pixel gives no record, or is aborted, never publishes
       its statistics.
     - hang
     - End-of-frame token through the scheduler, scorer and egress, also for
       aborted frames.
     - Scenes ``empty_last`` and ``errors`` (aborted frames publish).
   * - DR-5
     - Removal or a ghost-first drop deletes the record that carried
       last-of-pixel, so the pixel never closes on the output.
     - data corruption, hang
     - Pixel-end item with a record count from the scorer; admission sets last
       on the last record written.
     - Scenes ``modes`` (remove mode) and ``stall_drops``; ghost-first drops in
       the egress unit test.
   * - DR-6
     - A commit at the ingress while the old frame's last pixel is still in the
       classifier classifies it with the new thresholds.
     - data corruption
     - The commit travels with the frame-start beat and each stage switches as
       the beat passes it.
     - Scene ``reconfig`` (thresholds and width table change with no
       blanking).
   * - DR-7
     - With R = 1 records can arrive every cycle and overrun a one-record
       staging register.
     - data corruption
     - Staging FIFO of at least 2 x ECHOES records; records alternate between
       the two buffer macros.
     - Scenes ``r1_mixed`` and ``r1_mixed_half`` (four heads, R = 1, egress
       free and at 50 %); egress unit test.
   * - DR-8
     - An enable clear in mid-frame leaves pending centers uncounted and the
       next frame waiting for a flush that never starts.
     - hang
     - Enable clear takes the abort path with its own cause.
     - Scenes ``errors`` (disable in mid-frame) and ``review_after_complete``
       (enable cleared during a flush).
   * - DR-9
     - A frame truncated in its first rows while the previous flush runs made
       the plan refuse the next frame start.
     - missed requirement
     - A frame aborted before its row R rewinds its bank parity and ring
       pointers, so no frame start is refused.
     - Scene ``errors`` (truncation in rows 0 to 2).
   * - DR-10
     - A frame start between two shadow writes runs a frame with half-updated
       configuration.
     - data corruption
     - Per-head arm bit; an armed shadow commits whole. A write in the commit
       cycle applies to the next commit.
     - Register-file unit test (commit with and without arm, writes in the
       commit cycle) and scene ``commit_race``, which places writes on
       frame-start beats.
   * - DR-11
     - Amplitude zero makes log2 undefined, so model and RTL can differ.
     - minor
     - Confidence 255 for amplitude 0 with F x M above zero, 128 when both are
       zero, 0 for F x M zero with amplitude above zero.
     - Scene ``review_zero_amp``, scorer unit test and model tests.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - Four-head build, egress at 5 %: the unpaced flush of a quiet head's
       last two rows delivers about 1,024 records in 12,000 cycles and
       overruns that head's room of 512.
     - data loss
     - Flush sweeps are paced to the duration of the frame's last line while
       no next frame has started.
     - Scene ``isolation`` at two and four heads.
   * - SR-2
     - A frame truncated in row 0 after an armed commit rewound the bank
       toggle, and the next unarmed frame reloaded the older bank, mixing old
       kernel and geometry with new thresholds.
     - data corruption
     - One committed set per head, loaded from the shadow only at an armed
       frame start and never rewound. The former loads the frame's bank from
       it when the frame starts, after the bank's previous working frame has
       left the scorer.
     - Scene ``review_commit_rewind``.
   * - SR-3
     - Which centers of a truncated frame are scored depended on how busy the
       other heads were, so an untimed model could not match.
     - data corruption
     - The abort travels through the pixel FIFO behind the last good pixel. A
       center of an aborted frame is scored exactly when pixel
       (r + R, min(c + R, COLS - 1)) was accepted.
     - Scene ``review_abort_load`` (same records for head 0 with one head and
       with four busy heads).
   * - SR-4
     - An error after a frame's last line (or an enable clear between frames)
       hit a frame that was both complete and aborted.
     - data corruption
     - A frame is complete at its last line end. Later stray beats are a
       counted long-frame error that aborts nothing.
     - Scene ``review_after_complete``.
   * - SR-5
     - A frame much narrower than the one before it, sent with no blanking at
       a pixel interval of 2 x NUM_HEADS, overflows its pixel FIFO, because
       its row R waits for both flush sweeps over the old width at one
       line-store slot in NUM_HEADS cycles.
     - frame lost
     - The specification gives a rate rule for such a frame, for its
       line-store slots and for the engine cycles of the flushed centers.
       Outside the rule an overflow is a counted head error, as the
       requirements allow. The first rule, ``P >= NUM_HEADS x (1 +
       COLS_prev / COLS)``, left no spare slot, and the ``rate_*`` scenes
       showed row R overflowing at its edge, so the rule now asks for
       ``2 +`` and a second bound for frames so narrow that row R-1 cannot carry the spare slots.
     - Scenes ``rate_*_spare`` and ``rate_row_r_full`` inside the rule.
       ``b2b_narrower``,
       ``flush_narrow``, ``random_multihead_wide`` and some first ``rate_*``
       scenes break it and are listed in ``dv/known_issues.txt``, and so do
       ``rate_row_r_spare_*`` where the second bound binds.
   * - SR-6
     - The egress frame counters took the admission verdict in the same cycle
       (38 gate levels), and the six-entry staging FIFO read through an index
       that could name unused entries on the path into the link table.
     - timing
     - Counters add the verdict one cycle later and the pending pixel joins a
       publication in that cycle. Staging and verdict queues shift, with the
       front always in entry 0.
     - Egress unit test publications, ``a_admission_balance``, ``a_stage_room``,
       ``a_verdict_room`` and the ``egress_admit`` proofs.
   * - SR-7
     - The egress reader looked up the page link inside its grant logic (32
       levels), and the arbiter tested for work through a 12-bit sum (29
       levels).
     - timing
     - The link is followed from the request register in the next cycle, and
       the buffer gives the arbiter a one-bit waiting flag per head.
     - ``a_fill_data``, ``egress_pages`` proofs, ``cov_page_reuse`` and the
       unit test's share check.
   * - SR-8
     - Handshake outputs and the interrupt came out of flops that are only
       cleared at the first clock edge when the reset synchronizer powers up
       released, so they could be high before that edge.
     - protocol
     - The top gates them with the synchronized reset.
     - Every top-level run checks the outputs at the first edge.
   * - SR-9
     - Once the next frame had started, the flush ran unpaced, so at four heads
       a quiet head's last two rows reached the egress in a burst that its room
       could not hold at 5 % egress (head 1 lost 200 records). Pacing by the
       old line time alone made a narrower next frame wait for the sweeps.
     - data loss
     - Once the next frame streams, a DDA paces the sweeps: each accepted pixel
       of the new frame's first R rows earns the old width and each sweep
       column costs the new width. A pixel waiting for a sweep still gets it at
       once.
     - Scenes ``isolation``, ``reconfig``, ``b2b_wider`` and ``b2b_equal``,
       former unit frames 10 to 13 and ``cov_flush_dda``.
   * - SR-10
     - The flush DDA paid a pixel's sweep columns only after that pixel
       arrived, so the columns of the last pixel of row R-1 were still being
       swept when row R came, and a 16-column frame after a 512-column one
       overflowed at row 2 even inside the rate rule.
     - frame lost
     - The new frame's first pixel earns the old width twice, so the sweeps
       run one pixel ahead.
     - Scenes ``rate_row_r_spare_*`` at R = 2 and former unit frame 15
       (build ``r2_e2_h4``).

Review of the RTL
-----------------

A later reading of the RTL against the specification worked the same kind of
cases through the head front end, the register file, the window former and
the scheduler, and confirmed each finding in simulation. Rows RR-6 to RR-10
are directed cases at the ports that keep the specification's rate rule, each
confirmed in simulation before its fix, row RR-11 comes from a review of
those fixes by a reviewer who had no part in them, and rows RR-12 and RR-14
are directed cases at the ports, each confirmed in simulation before its fix.
The fix of RR-14 was reviewed by a reviewer who had no part in it, who found
no case inside the specification's limits that it loses and pointed out the
checkers, proofs and unit testbenches that still expected the old order.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RR-1
     - An abort that throws away a partial pixel counted its beats into
       ``DISCARDED`` one per cycle from a backlog that drained only in cycles
       without a discard. With a beat every cycle after an extra-echo abort,
       a clear made after every discard still left up to ECHOES of them.
     - wrong counter
     - The ingress sends the count of each event cycle, and ``DISCARDED`` adds
       it at once. The specification states the event cycle.
     - Ingress and register-file unit tests, scene ``event_cycle``.
   * - RR-2
     - A second frame cut during one flush found the single parked-abort slot
       taken and blocked the pixel FIFO until the flush ended, so the next
       complete frame overflowed at the reference rate.
     - frame lost
     - Aborts that meet a flush wait in an eight-entry queue behind the
       flush's own marker. A ninth forces the sweeps, as the specification
       now says.
     - Scene ``flush_aborts``, former unit frames 16 to 23, formal
       ``commit_back``.
   * - RR-3
     - With one head, a sweep column and a pixel write took three cycles of
       the line store, because a sweep could not be raised in the cycle of a
       write, so equal frames back to back at ``P = 2`` overflowed.
     - frame lost
     - A sweep may be raised in the cycle of a pixel write or of the previous
       sweep's grant, and the first column is read in the flush's setup cycle.
     - Scenes ``b2b_fastest``, ``b2b_equal``, ``b2b_wider`` and
       ``b2b_fastest_dense`` at one head, and former unit builds with one
       head (see also RR-6).
   * - RR-4
     - At three heads the RAM size is not a power of two. In simulation a
       reset that starts low gives the flops no falling edge, so the slot
       wheel and the heads' requests kept random values up to the first clock
       edge and the RAM saw an address past its end.
     - simulation only
     - The line store holds the RAM request low during reset.
     - Scenes ``stall_frame``, ``random_multihead`` and ``stats_frames`` at
       three heads from start states that failed.
   * - RR-5
     - The specification did not say which cycle's ``ENABLE`` a beat sees, what
       a frame start without FIFO room counts, that an abort marker takes a
       FIFO place, or in which cycle an ingress event reaches its counters.
     - specification gap
     - Each is now stated in the Framing section of the specification.
     - Scenes ``enable_edges``, ``ingress_framing`` and ``event_cycle``, the
       register-header test's event-cycle sweep. The frame start without room
       and the 7-pixel burst are not in the suite, because the model cannot
       predict which beat finds the FIFO full.
   * - RR-6
     - With one head at ``P = 2``, a frame wider than the one before, right
       behind it, paid less than one sweep column per pixel, so each of its
       row-0 pixels below the old width forced its own sweep a cycle late and
       took three line-store slots. Engine bursts that filled the four-entry
       step queue also cost slots that one head never wins back.
     - frame lost
     - A pixel of the next frame earns ``max(COLS_prev, COLS)``, a write
       requests its next position's sweep at once, and the step queue holds
       eight entries at one head.
     - Scenes ``wider_16_40``, ``wider_16_64`` and ``wider_40_64`` at one,
       two and four heads, ``wider_16_32``, ``wider_16_40_half`` and
       ``wider_16_17`` at one and two, ``b2b_equal``, ``b2b_wider`` and
       ``b2b_fastest_dense`` at one head.
   * - RR-7
     - The scorer kept one end-of-frame token per head, so every frame end
       held its head for the scorer's depth. Frames cut every 10 cycles piled
       up until a frame start was refused, and after a flush the parked abort
       markers left one per 12 cycles while the next frame waited.
     - frame lost
     - Tokens run down a side pipe as deep as the scorer, one per cycle.
     - Scene ``cut_frames`` (600 cut frames) at one, two and four heads,
       ``flush_cuts_3``, ``_5``, ``_6`` and ``_8``, formal ``commit_back`` with room
       for 16 tokens.
   * - RR-8
     - During a flush at one head, each frame cut short cost the former four
       cycles, because its abort waited out the cycle after a pixel write and
       its frame-start pixel then waited behind the sweep request.
     - frame lost
     - An abort takes the sums of that cycle's write into its marker, and a
       sweep raised at a grant leaves the next slot to the waiting pixel.
     - Scenes ``flush_cuts_3``, ``flush_cuts_6``, ``flush_cuts_8`` and
       ``flush_aborts_narrow`` at one head.
   * - RR-9
     - A head with bursts of three-echo pixels and weight 15 kept the engine
       for up to 90 early cycles per turn, 22 pixel intervals of another head
       at ``P = 4`` against a pixel FIFO of 8.
     - frame lost
     - Turns are counted in early cycles, and while a head's pixel FIFO holds
       4 or more entries every other head's turn ends after 2 early cycles.
     - Scenes ``burst_starve`` and ``burst_starve_equal`` at two and four
       heads, engine unit builds with random FIFO levels, formal
       ``sched_early_wait``.
   * - RR-10
     - The simulation checker of the commit had room for 7 frames in the
       former, where the specification allows 10, and the egress order check
       kept one entry per frame that sent no record.
     - checker fault
     - Both are sized by what the design can hold.
     - Scenes ``flush_cuts_6``, ``flush_cuts_8`` and ``cut_run``.
   * - RR-11
     - One head streams one-echo pixels at P = 4 and sends 8 four-echo pixels
       in a row. Their centers bring 96 engine cycles when the row R rows
       below arrives, 24 of its pixel intervals, while the head could hold
       about 21, so the pixel FIFO overflowed at any steady load. Two heads at
       P = 4 overflowed with 8 three-echo pixels at 25 % of the engine.
     - frame lost
     - The window's job queue of RR-12 and RR-13 raises what a head holds.
       Absorbing any 8-pixel burst would take 48 pixel intervals of work (one
       head, P = 2 and four echoes). The specification's burst table states
       the limit that the design keeps, per head count.
     - Scenes ``burst_echoes_*`` at one to four heads, the failing ones listed
       as known issues.
   * - RR-12
     - One head sends a 16-column frame right behind a 512-column frame whose
       last two rows carry 0.16 valid echoes per pixel, its first two rows at
       the second bound of the rule for narrower frames. A window position
       moved on only when the engine had taken all its jobs, so every flushed
       center with an echo held the flush sweeps for its engine cycles. At one
       head the sweeps use nearly every line-store slot, and the narrow frame
       overflowed in row 2.
     - frame lost
     - The window puts the jobs of each position with work into a queue of its
       own and moves on at once, so the engine works while the sweeps read
       (depth in RR-13). The specification counts flushed centers where they
       are released, in the stretch averages and the burst limit.
     - Scenes ``flush_echoes*`` at one and two heads, ECHOES 1 to 3 and
       R = 1, the former's unit test and formal ``commit_back``.
   * - RR-13
     - The same frames, with A's last two rows empty but for runs of 7
       one-echo pixels every 48 pixels, inside the burst limit of flushed
       centers. A run filled the job queue of RR-12 (4 entries at one head,
       2 with more), so the window held its column, the step queue filled
       behind it and the sweeps lost about 4 slots per run, more than the one
       spare slot per pixel that the rule leaves. The narrow frame overflowed
       in row 2 at one and two heads.
     - frame lost
     - The job queue holds 8 positions at one head, 7 at two, 8 at three and
       10 at four, enough for a run of 8 flushed centers at the burst limit
       of flushed centers on every head at once, on top of a steady load at
       the engine budget, with one entry of margin.
     - Scenes ``flush_bursts_*`` at one to four heads, the former's unit
       test and mutants M70, M73 and M74.
   * - RR-14
     - One head at P = 2 (64 x 3 frames, R = 1, one echo per pixel) sends a
       complete frame A, then frame B two cycles later, cut by frame C's
       start right after B's pixel (1, 0). B owns a bank from its row R on,
       and C needed A's, which frees only when A's token has followed A's
       flushed jobs through the scorer. C's frame-start pixel waited longer
       than the 8-entry pixel FIFO lasts at P = 2, and C was lost to an
       overflow. The same happened after a short line or a disable, and at
       R = 2 with three echoes.
     - frame lost
     - The frame-start pixel only takes a copy of the committed set, and the
       bank is loaded from the copy once it is free. Only the frame's first
       pixel in row R waits for the load, at least 16 pixels later.
     - Scenes ``row_r_*`` at one, two and four heads, the former's and the
       register file's unit tests, and formal ``commit_regs`` and
       ``commit_back``.

Histogram engine review
-----------------------

The histogram engine's plan was reviewed before its design work by a reviewer
who had no part in it and got the requirements, the suppressor's plan and the
engine's plan. Every finding below was checked against the plan and the plan
was changed before the specification was written.
Rows HR-6 to HR-8 are directed cases at the ports that keep the rate rule,
each confirmed in simulation before its fix.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HR-1
     - A pixel with few shots (N = 9) in strong ambient light ends with every
       shot detected, so its last detections give corrected rates of 1,198,
       2,048 and the value for n = 0. Such phantom echoes pass any threshold
       that keeps a real surface at 0.3 photons per shot, evict it from the
       echo list and carry the pile-up flag.
     - data corruption
     - A window also needs a raw count of at least ``COUNT_MIN`` and at least
       ``SURVIVAL_MIN`` surviving shots. Pile-up needs a bin with at least
       ``COUNT_MIN`` detections whose rate reaches ``PILEUP_LEVEL`` or that
       exhausts the survivors.
     - Scene ``review_hr1`` (N = 9 and N = 255 in strong ambient light, with
       and without a surface), checked bit for bit against the model.
   * - HR-2
     - When every surviving shot fires in one bin, the run is the W windows
       that hold that bin, so the width is W at any brightness, and the
       plateau of window sums puts the best window first and the range W/2
       bins early.
     - missed requirement
     - The width counts the run's bins whose corrected rate reaches
       ``WIDTH_LEVEL``, leaving out bins after the survivors are exhausted. A
       piled-up run's range is the center of its largest-rate bin.
     - Scene ``review_hr2`` (a reflector swept from below to far above
       saturation), checked bit for bit against the model, and a model test
       that the width rises and the range stays within six bins of the
       reflector. Far above saturation the survivors run out on the pulse's
       leading edge, so the range moves onto that edge, up to six bins early.
   * - HR-3
     - A head error in the middle of a group (for example a 256th shot end
       with 150 hits queued) left the group unsealed, so the next frame's
       first group in that bank started from stale counts.
     - data corruption
     - The open group is sealed as a discard group. Its bank is cleared at
       the seal and its hits still in flight are dropped, and its descriptor
       passes the scan and the echo stage in order without lists. The lanes'
       shot bits clear at every abort and frame start.
     - Scene ``review_hr3`` (an error in mid-group for every cause, each
       followed by a clean frame checked bit for bit), the accumulator's
       unit test with discard groups and formal ``hist_accum``.
   * - HR-4
     - With ``GROUP`` 8 and ``BINS`` 512, or ``GROUP`` 16 and ``BINS`` 1024,
       the scan takes longer than the reference head's group interval, so the
       backlog grows with every group and every frame overflows.
     - missed requirement
     - ``BINS`` is at most ``32 x GROUP``, checked at elaboration.
     - Scene ``review_hr4`` (a reference-rate head at the largest ``BINS`` of
       each ``GROUP``) and the elaboration check of ``bsu_hist_top``.
   * - HR-5
     - Frame F's last group is still scanned and sent while F+1 is cut short
       and F+2 commits new configuration into the frame bank that F uses, so
       one group runs on two configurations.
     - data corruption
     - No frame banks. Each group carries a copy of its frame's committed
       configuration from its seal.
     - Scene ``review_hr5`` (back-to-back cut frames with new configuration
       each while the previous frame's last group is scanned and sent).
   * - HR-6
     - A frame cut by the next frame start sealed its open group into a bank
       that was cleared only by streaming it through the scan behind the group
       before it. The next frame's first group had no bank for about a scan's
       time, and its hits overflowed the 64-entry hit FIFO although its group
       ends kept the rule.
     - frame lost
     - Each bank word has a live bit, and a word that is not live reads as
       zero. A discard seal clears its bank's live bits at once and drops its
       hits in flight, so the next group fills that bank at once. The live
       bits also replace the zero write behind the scan and the clear sweep
       after reset.
     - Scenes ``cut_reference``, ``cut_dense``, ``cut_shots`` and
       ``cut_shots_later`` at three builds, the accumulator's unit test and
       formal ``hist_accum``.
   * - HR-7
     - With a hit in every cycle, a frame start that cut a frame pushed the
       cut frame's seal and its own hit in one cycle, while the accumulator
       takes one entry a cycle, so every cut left an entry behind and the
       61st cut found no room. A frame start right after a group end and a
       one-beat frame was refused, because it asked for two free descriptor
       places beyond its abort's. A discard group held the scan for
       ``GROUP + 3`` cycles, too long for one cut between group ends at the
       exact interval at ``GROUP = 32`` with one echo.
     - frame lost
     - The seal and the cutting frame start's hit share one entry, a beat
       needs one free place of each FIFO beyond its own and its abort's, and
       a discard group passes the scan as one item in four cycles.
     - Scenes ``cut_end_starts``, ``cut_chain`` and ``cut_chain_end_starts``
       at three builds, the accumulator's unit test (128 cuts back to back)
       and formal ``hist_accum`` and ``hist_scan``.
   * - HR-8
     - At the reference pace, six one-beat frames cut right after a group
       end. Every discard group took one of the four places of the group
       queue until the scan, still busy with the group before the cuts for
       about ``BINS`` cycles, reached it. The fourth discard seal waited for a
       place, the next frame's hits filled the hit FIFO behind it, and that
       frame was lost.
     - frame lost
     - A discard seal that finds a discard group waiting at the tail of the
       group queue merges into it, so a run of cut frames takes one place
       and publishes in one step, ``FRAME_COUNT`` advancing by its length.
       The specification covers any number of cut frames between two group
       ends.
     - Scenes ``cut_run``, ``cut_runs_*``, ``cut_run_reference`` and
       ``cut_run_dense`` at three builds, the accumulator's unit test (runs
       of 4 to 16 and 80 cuts, also behind a slow scan) and formal
       ``hist_accum``, ``hist_scan`` and ``hist_echo``.
