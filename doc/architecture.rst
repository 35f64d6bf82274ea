Batiscan-BSU architecture
=========================

The block sits between the histogram peak extractors of up to four lidar heads
and the point-cloud DMA. Each head streams echoes in raster order. We keep a few
lines of each head in SRAM, slide a (2R+1) x (2R+1) window over them, and for
every echo of the center pixel add up the flare that its saturated neighbors
predict. An echo that the flare explains is flagged or removed. One scoring
engine and one output buffer are shared by all heads, and nothing that one head
does can stall or corrupt another.

::

   head h (x NUM_HEADS)                                                shared
   s_axis[h] -> ingress -> classifier -> pixel FIFO -> window former <-> line store (TDM)
                                                            |
                                                            v  final, early, end of frame
                          scheduler (finals first, WRR) -> scorer (8 lanes) -> egress -> m_axis
   APB -> register file (shadow, arm, committed set, two frame banks, statistics) -> irq_o

Everything runs on one 96 MHz clock. Reset is asynchronous on assertion and
released through a two-flop synchronizer.

Per-head front end
------------------

**Ingress** registers each beat and follows the frame against the head's
committed geometry: pixel, column, row and echo index. It never back-pressures
the head. When the framing breaks, it tells the classifier to abort the frame
and drops beats until the next frame start. The frame-start beat also carries
the configuration commit (below).

**Classifier** registers the beat once more, so the frame-start beat is the
first one to see a newly committed threshold or intensity table. An echo is
saturated when its pile-up flag is set or when both amplitude and width reach
their thresholds. The strongest saturated echo of the pixel becomes the pixel's
28-bit aggressor summary. The pixel (summary, echoes, position, frame flags) goes
into an eight-entry flop FIFO. An abort goes into the same FIFO as a marker, so
the former sees it exactly behind the last good pixel.

**Line store** is one single-port SRAM shared by all heads. Head h owns words
``h x MAX_COLS`` onwards. A wheel gives each head one cycle in NUM_HEADS, used
for one read or one masked write, so no head's traffic delays another's. Read
data is registered straight out of the macro, because its clock-to-output takes
most of the cycle at the slow corner. A column word holds 2R aggressor summaries
and R rows of center echoes.

**Window former** reads column c for an incoming pixel (r, c), writes the new
summary and echoes back into the slots that two ring pointers give for row r,
and shifts the column into the window register. The rings advance at every line
end and are never reset at a frame start. That detail matters for frames whose
row count is not a multiple of 2R: the next frame's first rows then always land
in the slots that the previous frame's flush reads first.

Positions outside the frame carry no aggressor. We never replicate border
pixels, because a border aggressor would then be counted twice.

At each line end R empty columns are shifted in to finish the row. At a frame
end R flush sweeps read the last rows back without new input. They are paced to
the speed at which the frame's last line arrived, so a quiet head does not dump
two rows of records into the egress at once. Once the next frame streams, a
small DDA takes over the pacing: each accepted pixel of the new frame's first R
rows adds the old width, and each sweep column subtracts the new width, so the
sweeps end as the new frame's row R-1 ends and need no divider. The first pixel
adds the old width twice, so the sweeps run one pixel ahead. Without that lead
the columns paid by the last pixel of row R-1 would still be swept when row R
arrives, and a row R at full rate would pile up in the pixel FIFO. For a wider
frame each pixel adds the new width, which pays one column per pixel. At the old
width its sweeps would fall behind its pixels, and every pixel of row 0 below the old
width would have to force its own column. A write of the next frame's row k
waits until sweep k has read that column, and such a waiting write gets its
sweep column at once.

With one head the sweeps use every free slot. The first column is read in the
flush's setup cycle, and the next is requested in the cycle in which a pixel
write or the previous column is granted. A pixel at P = 2 needs every slot, and
a sweep that a waiting pixel forces only goes out a cycle later, which loses
that cycle's slot. So a pixel write whose next position is not swept yet
requests that column at once, and a request counts on the room that this
cycle's pop leaves in the step queue. For the same reason the step queue has
eight entries with one head and four with more, so a burst of engine work does
not stop the reads of a lone head.

The window register hands the jobs of every position it reaches to a job queue
and moves on at once, so a column with work costs the step queue a single cycle
like any other. Only a position with work takes an entry, and a position without
work passes even a full queue. The scheduler sees entry 0 just as it would see
the window itself, one final and one early job of one position, in window order.
We need the queue because a position's jobs take one cycle per echo for the
final and two for the early work. Had they held the window that long, the flush
sweeps behind them would lose their slots, which the rate rule for narrower
frames does not budget for. For example, a flushed row with a one-echo center
every third column keeps the window at one column per cycle while the engine
works three cycles in three.

The queue has 8 entries at one head, 7 at two, 8 at three and 10 at four. Its
depth is set by a narrow frame whose first R rows come at the second bound of
that rule. The sweeps then take nearly every line-store slot, the flushed
centers of all heads together reach the engine about once a cycle, and the
burst limit of flushed centers lets every head send a run of eight of them at
once (24 engine cycles at one and two heads, 33 at three and 39 at four) on top
of a steady load at the engine budget. The queue counts positions, not cycles,
and a lone one-echo center spreads its three cycles over two positions, so the
backlog of such a burst drains slowly. 7, 6, 7 and 9 entries at one to four
heads were the fewest that kept up in simulation with such bursts, and one more
entry is kept as margin. A deeper step queue would not do the same job. Behind a
stalled window the step queue fills, and it empties again only by the difference
between the window's rate and the sweeps', while the engine still has spare
cycles, so the buffer has to sit after the window. An entry holds the lanes,
center words, row, column and parity of both jobs and their two valid bits, 887
flops at ECHOES 3 and R 2.

An abort that meets a flush owns no step. Its marker waits in an eight-entry
queue and follows the flush's own marker in arrival order, while the next frame
streams in behind the sweeps. An abort in the cycle after a pixel write takes
the statistics that are being counted in that cycle, so a cut frame's marker
and the next frame's start pixel that shares its entry take two cycles between
them, which a head at P = 2 keeps up with. Only an abort right after a frame's
last write waits, for the flush setup, and then parks.

Each head has its own former, built from four modules. The former proper owns
the line-store port and the step queue, and decides in every cycle which pixel,
sweep or marker takes them. It asks the flush module whether a pixel of the
next frame may pass the sweeps yet (``swept``) and reads the sweep column,
slots and statistics from it.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``bsu_window_former``
     - pixel FIFO handshake, frame parity and ring pointers, frame statistics,
       busy bits of the two banks and the pending bank load, line-store port,
       step queue (four entries, eight with one head)
   * - ``bsu_window_flush``
     - flush state and sweep counters, line-time measure and pace credits,
       step-balance DDA, flush statistics, the ``swept`` test and the slot
       check behind it
   * - ``bsu_window_park``
     - eight-entry queue of abort markers parked behind a flush
   * - ``bsu_window_regs``
     - window register, queue of final and early jobs (7 to 10 entries by
       head count), end-of-frame token

Work items and the engine
-------------------------

With R = 2 a center needs 24 kernel positions, which the eight lanes cover in
three cycles per echo. Only the newest column of the window is missing until
the last pixel arrives, so we score 16 positions one column step early and keep
the 33-bit partial sum per head and echo. After the window completes only one
cycle per echo remains (the final phase). The sum is exact, so the split is
bit-identical to scoring all 24 at once. With R = 1 a center is scored whole in
one cycle per echo.

**Scheduler** issues one phase of one echo per cycle. Finals have strict
priority and go round-robin over heads, so a final waits at most
``(NUM_HEADS - 1) x ECHOES`` cycles. Early phases fill the other cycles,
weighted round-robin by ``SCHED_WEIGHT``. A head's final always goes before its
own early work, because the early work belongs to the next center and would
overwrite the partial sums. Each head presents the jobs of one window position
at a time from the head of its job queue, so the next position's final only
shows once both jobs are taken.

We count a turn in early cycles, so a head with one echo per center gets three
times the centers of a head with three in the same turn. Every head keeps its own early
progress, so a turn may end inside a center and the center resumes at the
head's next turn.

Weights alone would let one head starve another. A head of weight 15 with
three-echo centers keeps the engine for 90 early cycles, which is 22 pixel
intervals of a head at P = 4, while that head's pixel FIFO holds 8. The
scheduler therefore reads every head's FIFO level from its classifier. While a
FIFO is half full, every other head's turn is cut to a few early cycles (the
figures are in Scheduling and wait bounds of the specification), and the
rotation reaches the filling head soon after. A cut only shortens
turns, so the weighted wait bound still holds.

**Scorer** is a pipeline: range gate and range difference; c x I with the
distance, w index and w lookup alongside; the product with w; the add tree of
the eight lanes; the partial sum; the rows of F x M beside the low half of F;
F and the low half of F x M; the high half of F x M and the floor test; the
logarithms of F x M and of the amplitude beside the ghost comparison; and the
confidence with the mode. Products and sums stay in carry-save form (a sum row
and a carry row) up to the partial sum, and F and F x M are each resolved over
two stages with the carry registered between them, so no stage holds a carry
chain longer than 21 bits. A partial sum is kept in carry-save form too and is
read, compressed and written back in one stage, so the next phase of the same
echo sees it without forwarding. The scorer ends every pixel with a pixel-end
item carrying its record count, zero included.

End-of-frame tokens follow each head's work through the scheduler, scorer and
egress. They cost no engine cycle and carry the frame's statistics, which each
unit fills in as the token passes. In the scorer a token and its statistics
run down a side pipe as deep as the items' pipe, so the token leaves behind
every item its head issued before it. The pipe takes a token in every cycle,
so tokens never wait for each other. That matters when frames are cut every
few cycles, and when a flush ends and releases its parked abort markers one
after another.

Egress
------

Records wait in a staging FIFO until their pixel is complete. Admission then
compares the pixel's records with the head's room: free slots in its tail page,
plus a new page while the head is inside its 32-page reserve or its share of the
pool. When the pixel does not fit, its ghosts are dropped first, then the whole
pixel. Another head's records are never touched, and every drop is counted.

The buffer holds 2048 records as 256 pages of 8 in two 1024 x 64 macros, with
records alternating between the macros so a write and a read can proceed in the
same cycle. A page-link table chains each head's pages. Deficit round-robin
chooses the head for the next pixel, and a pixel's records leave without another
head's records in between.

Configuration
-------------

Software writes a head's shadow registers and then sets its arm bit. At the
head's next frame start the shadow is copied whole into the committed set. The
classifier takes its fields from the committed set as the frame-start beat
passes it. When the former pops the frame-start pixel, the register file copies
the committed set into the head's frame-start copy. The former loads the frame
bank of the new frame's parity from that copy as soon as the last frame that
worked with that bank has left the scorer, and holds the frame's first pixel
in row R until then. Everything downstream reads the bank named by the parity
that travels with each job, so a pixel is never processed with values from two
commits.

The copy lets a frame start right behind a frame that was cut just after its
row R began. Both banks are then still held, the cut frame's by its own work
and the one before it until its token has followed the last flushed jobs
through the scorer. A frame-start pixel that waited for a bank would hold the
pixel FIFO for that time, more than eight pixels at P = 2, while row R of the
new frame comes at least 16 pixels later. A frame aborted before its row R issued no work and
gives its parity back with its pending load, so an early truncation never
costs a frame.

Errors
------

An abort never cancels work already in flight. The former scores every center
whose window was complete when the error came, then discards the rest of the
frame and counts their echoes. Because the abort reaches the former through the
pixel FIFO, this outcome depends only on the data, never on how busy the other
heads were. A frame is complete at its last line end, so a stray beat after it
is only counted.
