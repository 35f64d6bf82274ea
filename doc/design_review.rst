Design review
=============

The plan was reviewed twice before design work, each time by reviewers who had
no part in it and worked concrete cases through it. Every finding below was
checked against the plan and the plan was changed. The last column names the
test or run that covers the case, or says that it is not in the suite yet.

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
     - Not in the suite yet: the latency measurement at two and four heads in
       phase comes with multi-head operation.
   * - DR-2
     - New geometry committed while the previous frame's flush sweeps run
       makes the flush use the wrong column count.
     - data corruption
     - Geometry lives in the frame bank, and the former works with the bank of
       the frame it is finishing.
     - Not in the suite yet: reconfiguration between back-to-back frames comes
       with the configuration tests.
   * - DR-3
     - Row counts that are not a multiple of 2R make row 0 of the next frame
       overwrite a slot that the flush still needs.
     - data corruption
     - Ring pointers that advance at every line end and are never reset at a
       frame start. A concurrent assertion in the former checks that no slot is
       written before its last flush read.
     - Assertion in every top-level run. Frames of 125 to 128 rows back to
       back are not in the suite yet.
   * - DR-4
     - A frame whose last pixel gives no record, or is aborted, never publishes
       its statistics.
     - hang
     - End-of-frame token through the scheduler, scorer and egress, also for
       aborted frames.
     - Scene ``last_pixel_empty``.
   * - DR-5
     - Removal or a ghost-first drop deletes the record that carried
       last-of-pixel, so the pixel never closes on the output.
     - data corruption, hang
     - Pixel-end item with a record count from the scorer; admission sets last
       on the last record written.
     - Scene ``modes`` (remove mode). Ghost-first drops are in the egress unit
       test.
   * - DR-6
     - A commit at the ingress while the old frame's last pixel is still in the
       classifier classifies it with the new thresholds.
     - data corruption
     - The commit travels with the frame-start beat and each stage switches as
       the beat passes it.
     - Not in the suite yet: comes with the configuration tests.
   * - DR-7
     - With R = 1 records can arrive every cycle and overrun a one-record
       staging register.
     - data corruption
     - Staging FIFO of at least 2 x ECHOES records; records alternate between
       the two buffer macros.
     - Egress unit test at one record per cycle. R = 1 at the top level is not
       in the suite yet.
   * - DR-8
     - An enable clear in mid-frame leaves pending centers uncounted and the
       next frame waiting for a flush that never starts.
     - hang
     - Enable clear takes the abort path with its own cause.
     - Not in the suite yet: comes with the error tests.
   * - DR-9
     - A frame truncated in its first rows while the previous flush runs made
       the plan refuse the next frame start.
     - missed requirement
     - A frame aborted before its row R rewinds its bank parity and ring
       pointers, so no frame start is refused.
     - Not in the suite yet: comes with the error tests.
   * - DR-10
     - A frame start between two shadow writes runs a frame with half-updated
       configuration.
     - data corruption
     - Per-head arm bit; an armed shadow commits whole. A write in the commit
       cycle applies to the next commit.
     - Register-file unit test (commit with and without arm, writes in the
       commit cycle).
   * - DR-11
     - Amplitude zero makes log2 undefined, so model and RTL can differ.
     - minor
     - Confidence 255 for amplitude 0 with F x M above zero, 128 when both are
       zero, 0 for F x M zero with amplitude above zero.
     - Scorer unit test and model tests.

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
     - Flush sweeps are paced to the duration of the frame's last line unless
       the next frame's pixels wait for them.
     - Not in the suite yet: the isolation case comes with multi-head
       operation.
   * - SR-2
     - A frame truncated in row 0 after an armed commit rewound the bank
       toggle, and the next unarmed frame reloaded the older bank, mixing old
       kernel and geometry with new thresholds.
     - data corruption
     - One committed set per head, loaded from the shadow only at an armed
       frame start and never rewound. The former loads the frame's bank from
       it when the frame starts, after the bank's previous working frame has
       left the scorer.
     - Not in the suite yet: comes with the configuration tests.
   * - SR-3
     - Which centers of a truncated frame are scored depended on how busy the
       other heads were, so an untimed model could not match.
     - data corruption
     - The abort travels through the pixel FIFO behind the last good pixel. A
       center of an aborted frame is scored exactly when pixel
       (r + R, min(c + R, COLS - 1)) was accepted.
     - Not in the suite yet: comes with the error tests.
   * - SR-4
     - An error after a frame's last line (or an enable clear between frames)
       hit a frame that was both complete and aborted.
     - data corruption
     - A frame is complete at its last line end. Later stray beats are a
       counted long-frame error that aborts nothing.
     - Not in the suite yet: comes with the error tests.
