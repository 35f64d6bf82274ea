Histogram engine architecture
=============================

The histogram engine turns each head's photon timestamps into echo beats for
the blooming suppressor. A head fires N laser shots at a group of ``GROUP``
adjacent pixels and reports, per shot and pixel, the first photon it detects.
We count those photons per pixel and time bin, correct the counts for the
pile-up of first-photon detection, find up to ``ECHO_LIMIT`` echoes per pixel
and send them in the suppressor's ingress format. Each head has a pipeline of
its own, and the heads share only the register file.

::

   head h (x NUM_HEADS)
   s_axis[h] -> ingress -> hit FIFO, descriptor FIFO -> accumulator (bank A, bank B)
                                                           |  sealed bank, bin by bin
                                                           v
                                    scan (GROUP lanes: survival, log, window, runs, top-K)
                                                           |  items, one a cycle
                                                           v
                                    echo stage (offset divider, beat buffer, pacing) -> m_axis[h]
   APB -> register file (shadow, arm, statistics, error counters) -> irq_o

Everything runs on one 96 MHz clock. Reset is asynchronous on assertion and
released through a two-flop synchronizer.

Ingress
-------

The ingress registers each beat and checks it in the next cycle against the
committed geometry: shots of the group, groups of the line, lines of the frame.
It keeps one bit per lane for the current shot, so a second photon of a lane in
one shot is found and discarded. Accepted hits go into the hit FIFO as
``(lane, bin)`` entries. A group end puts a seal into the same FIFO, behind the
group's last hit, and a descriptor into the descriptor FIFO. The descriptor
carries the shot count, the group's place in the frame and a copy of the
committed configuration, so every later stage works on the configuration of
the group's own frame.

The ingress never back-pressures the head. The FIFOs absorb the time in which
the accumulator waits for a free bank. We always keep one place in each FIFO
for an abort, so an error can seal the open group as a discard group even when
the FIFOs are full. The seal of a discard group also carries the frame's
ingress counts and its cause, which is how an aborted frame reaches the
statistics.

A frame start that cuts a frame puts the seal of the cut frame and its own hit
into one entry, seal first. The hit FIFO thus takes at most one entry a cycle,
which is what the accumulator takes, so a cut leaves no entry behind even while
the head sends a hit every cycle.

The committed configuration lives here. At an accepted frame start with
``ARM`` set, the shadow from the register file is copied in the check cycle of
the frame-start beat, and that beat is already judged with the new values.

Accumulator
-----------

Each head has two banks of ``BINS`` words, one word per bin holding the 8-bit
counts of all ``GROUP`` lanes, in two-port SRAM behind ``bsu_sram_2p``. One
bank fills while the other is scanned. A hit is a read-modify-write of one
word at one hit per cycle. The read data is registered before the increment,
because the macros' clock-to-output at the slow corner leaves no room for an
adder behind it, and a hit to a word that is still in flight takes the
forwarded count instead of the RAM's read-during-write value.

Each word also has a live bit, ``BINS`` flops per bank, which is cleared for the
whole bank in one cycle. A word whose live bit is clear reads as zero, both to
a hit and to the scan, whatever the RAM holds. A hit therefore writes the whole
word back and sets the live bit, so the other lanes of a word that was not live
are written as zero. The live bit is read in the cycle of the RAM read and
registered beside its data, so it only gates the registered read data. Reset
clears the live bits and leaves the RAMs as they are.

A seal of a kept group hands the filling bank to the scan and takes the other
bank as soon as it is free. The scan then reads the sealed bank one word per
cycle in bin order, and the bank's live bits are cleared after its last word.
The bank states (free, fill, sealed, scanning) are the ownership logic that
the proofs cover.

A discard group does not hold a bank at all. Its seal clears the live bits of
the fill bank in the same cycle and drops the group's hits that are still in
the read-modify-write pipeline, so none of them is written or forwarded later.
The same bank then fills with the next group at once, starting with the hit
that shares the seal's entry, and no cycle of the hit FIFO is lost. For
example, when a frame is cut after six shots by the next frame start, that
frame start's hit is taken in the cycle of the seal, even while the scan is
still busy with the group sealed before the cut.

Every seal, kept or discard, also queues its descriptor in the group queue,
which holds ``GROUP_QUEUE_DEPTH`` (4) groups. The queue sends the groups to
the scan in seal order. A kept group streams its bank with its descriptor on
every word, and a discard group is a single empty word with first and last
set.

A discard group sends nothing, so a second one has no reason to wait for a
place behind it. When a discard seal finds a discard group at the tail of the
queue, it overwrites that entry's descriptor with its own and adds one to the
entry's merged count, a 16-bit field beside the descriptor. The entry then
stands for the whole run of cut frames and carries the newest frame's counts
and cause. The one exception is the cycle in which that entry leaves as the
only one in the queue, because the scan takes its descriptor in that cycle,
and the new seal then takes a place of its own.

Merging keeps the queue short. Two discard entries are never next to each
other, and an entry can only pop while a bank is in fill, which leaves at most
one kept group in the queue. Whenever an entry can pop, the queue therefore
holds at most three entries (such as a discard group, a kept group and another
discard group), and a seal never waits for a place. For example, when a frame
ends its group at cycle 0 and frames of one beat start at cycles 1 to 20, each
cut by the next,
the first cut takes the place behind the streaming group and the other
nineteen merge into it. The frame that starts at cycle 21 fills the other
bank from its first beat. The proofs check that no entry waits while the fill
bank is free.

Scan
----

The scan is bin-serial and pixel-parallel. Each cycle every lane takes its
pixel's count of one bin, updates the survivor count ``n`` and looks up
``T(n)``, a 256-entry table of ``2048 x log2 n`` that is generated by
``rtl/gen/bsu_hist_log_table.py``. Because the corrected rate of a bin is a
difference of two table values, the sum over a window of W bins telescopes to
``T(n[b]) - T(n[b+W])``, and the lane keeps the last W values instead of an
adder tree. The raw count over the window telescopes the same way.

The first bins of the histogram are the blind zone, which gives the ambient
per window and so the threshold. A lane then follows runs of passing windows
and tracks, for the run it is in, the largest window sum with its neighbours,
the bin of the largest single-bin rate, the width above ``WIDTH_LEVEL`` and the
pile-up flag. When a run ends it becomes a candidate for the lane's echo list,
which keeps at most ``ECHO_LIMIT`` entries in range order and evicts the
weakest.

After the last bin the scan feeds W more empty bins, so a run that is still
open at the end of the histogram closes, and then hands the lists over to the
echo stage as a stream of items, one per echo or one per pixel without echoes.

A discard group arrives as one word and skips the lanes. The scan sends a
single empty item that ends the group, with the group's merged count beside
the descriptor, and the echo stage drops it after it has closed the frame's
statistics. A discard group thus holds the scan for four cycles, however many
cut frames were merged into it, so cut frames hardly delay the next frame's
groups.

Echo stage
----------

The echo stage takes a group's items only when it has room for the whole
group, and it holds the beats of two groups: the one being sent and the one
just scanned. Each item becomes one beat. The range of an ordinary echo is the
center of its best window plus a parabolic sub-bin offset, which a restoring
divider computes over a few pipeline stages, one echo per cycle. A piled-up
echo takes the center of its peak bin instead, because its window sums form a
plateau. Pixel starts are spaced by ``PIXEL_GAP`` so that a group does not
reach the suppressor as one burst. A small output FIFO sits in front of
``m_axis``.

Back-pressure on ``m_axis`` stops the echo stage, then the scan's hand-over,
then the accumulator, and finally fills the hit FIFO, which the ingress counts
as an overflow.

Register file
-------------

The register file holds per head the live ``ENABLE``, the shadow configuration
with its ``ARM`` bit, the published statistics of the last frame, the error
counters and the interrupt status. The echo stage publishes a frame's
statistics when it has taken the frame's last group, which for an aborted
frame is its discard group.

A discard group with merged frames publishes all of them in one cycle.
``FRAME_COUNT`` advances by the merged count plus one, and the statistics,
the aborted bit and the cause are those of the newest frame of the run. That
frame was cut before it sealed a group, so its group, pixel, echo, eviction
and pile-up counts are zero, and the echo stage publishes zeros for them. The
counts that the echo stage gathered for the run's first frame, from groups it
sealed before it was cut, are never shown. The error counters and the head-error interrupt are not
affected, because the ingress counts every cut as it happens.
