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
     - isolation of errors between heads
     - partly (``two_heads``, ``errors`` at two heads); the full matrix is
       planned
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
     - commit atomicity
     - register-file unit test only; scene files cannot place an access in
       the commit cycle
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
