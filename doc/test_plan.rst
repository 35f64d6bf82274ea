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
     - latency target, final wait bound
     - planned with multi-head operation
   * - egress stalled for a whole frame, then released
     - order after a stall, drops equal counters
     - planned with multi-head operation
   * - isolation: egress at 5 %, head 0 three echoes, head 1 one (SR-1)
     - head 1 loses nothing, head 0 losses equal its counters
     - planned with multi-head operation
   * - R = 1, four heads, mixed echo counts, egress free and throttled (DR-7)
     - one record per cycle into the egress
     - planned with multi-head operation
   * - frames of 125 to 128 rows back to back (DR-3)
     - slot rings across frames
     - planned with multi-head operation
   * - every error cause mid-frame, during a flush, after a frame start,
       with another head streaming
     - abort rule, isolation, counters
     - planned with the error tests
   * - truncation at rows 0, 1, 2 and mid-frame (DR-9, SR-3)
     - bank rewind, deterministic scored set
     - planned with the error tests
   * - stray line after a complete frame, enable clear between frames (SR-4)
     - complete frames stay complete
     - planned with the error tests
   * - reconfiguration between back-to-back frames (DR-2, DR-6)
     - commit travels with the frame
     - planned with the configuration tests
   * - armed commit, then truncation in row 0, then an unarmed frame (SR-2)
     - committed set survives the rewind
     - planned with the configuration tests
   * - shadow write and arm write in the commit cycle (DR-10)
     - commit atomicity at the top
     - planned with the configuration tests
   * - amplitude zero with and without zero margin (DR-11)
     - confidence zero cases at the top
     - planned with the configuration tests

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
