Batiscan-BSU interface specification
=====================================

Batiscan-BSU masks ghost echoes that optical flare from retroreflectors draws
around saturated lidar pixels. Each head delivers a raster of pixels with up to
``ECHOES`` echoes each. For every echo of a center pixel the block predicts the
flare that saturated neighbors within a (2R+1) x (2R+1) window throw onto it,
and it flags or removes the echo when its amplitude is explained by that flare.
Records leave on one output stream, tagged with head, row and column.

This page is the reference for verification. Everything seen at the ports and
registers is specified here, and the reference model follows it.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``NUM_HEADS``
     - 1 to 4
     - 2
     - receiver heads served
   * - ``MAX_COLS``
     - 64 to 1024
     - 512
     - largest column count of any head (line-store partition size)
   * - ``ECHOES``
     - 1 to 4
     - 3
     - echoes per pixel
   * - ``KERNEL_RADIUS`` (R)
     - 1 or 2
     - 2
     - window of 3 x 3 on two stored lines, or 5 x 5 on four

Fixed sizes: the pixel FIFO holds 8 pixels per head, the egress buffer holds
2048 records in 256 pages of 8, and each head has a reserve of 32 pages. The
remaining ``256 - 32 x NUM_HEADS`` pages form the shared pool.

Ports
-----

All ports are synchronous to ``clk_i`` (96 MHz). ``rst_ni`` is asynchronous and
active low, and its release is synchronized inside the block (two flops).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axis_tvalid_i[h]``
     - in
     - NUM_HEADS
     - head h beat valid
   * - ``s_axis_tready_o[h]``
     - out
     - NUM_HEADS
     - high whenever the block is out of reset
   * - ``s_axis_tdata_i[h]``
     - in
     - NUM_HEADS x 32
     - echo beat, format below
   * - ``s_axis_tuser_i[h]``
     - in
     - NUM_HEADS x 3
     - bit 0 pixel end, bit 1 line end, bit 2 frame start
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - record valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - record accepted; may be low for any number of cycles
   * - ``m_axis_tdata_o``
     - out
     - 64
     - record, format below
   * - ``m_axis_tlast_o``
     - out
     - 1
     - equals the record's last-of-pixel bit
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address; bits 1:0 are ignored
   * - ``pwdata_i``, ``prdata_o``
     - in, out
     - 32 each
     - APB4 data
   * - ``pstrb_i``
     - in
     - 4
     - write strobes; a write must set all four
   * - ``pprot_i``
     - in
     - 3
     - ignored
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1 each
     - APB4 completion and error
   * - ``irq_o``
     - out
     - 1
     - level interrupt, OR of enabled status bits

A beat is transferred in a cycle with ``tvalid`` and ``tready`` both high. The
ingress never applies back-pressure, so any overflow downstream becomes a
counted head error.

Data formats
------------

Ingress beat (``s_axis_tdata_i``):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 13:0
     - range
     - range bin
   * - 23:14
     - amplitude
     - echo amplitude
   * - 28:24
     - width
     - stretched pulse width code
   * - 29
     - pile-up
     - pile-up flag from the peak extractor
   * - 30
     - valid
     - the beat carries an echo; a beat with valid clear is a placeholder
   * - 31
     - reserved
     - ignored

Egress record (``m_axis_tdata_o``):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 13:0
     - range
     - copied from the echo
   * - 23:14
     - amplitude
     - copied from the echo
   * - 28:24
     - width
     - copied from the echo
   * - 29
     - pile-up
     - copied from the echo
   * - 30
     - ghost
     - echo judged a ghost (flag mode only)
   * - 38:31
     - confidence
     - ghost confidence, below
   * - 40:39
     - head
     - head index
   * - 50:41
     - column
     - column of the pixel
   * - 60:51
     - row
     - row of the pixel
   * - 62:61
     - echo index
     - position of the echo's beat within its pixel, from 0
   * - 63
     - last
     - last record sent for this pixel; ``m_axis_tlast_o`` repeats it

Internal formats are fixed in ``bsu_pkg``: the center echo word is the 31-bit
echo plus a saturated flag, and the aggressor summary is 28 bits (present,
saturation source, range 14, intensity 12).

Framing
-------

Each head's stream is a sequence of frames. A frame is ``ROWS`` lines of
``COLS`` pixels in raster order, and a pixel is one to ``ECHOES`` beats. The
geometry is the committed value of the head's ``GEOMETRY`` register (see
Configuration commit).

* A beat with frame start set begins a new frame when the head's ``ENABLE`` bit
  is set. The beat is the first beat of pixel (0, 0). A frame start with
  ``ENABLE`` clear is discarded like any beat outside a frame.
* The last beat of a pixel carries pixel end. Line end is looked at only on
  beats with pixel end and marks the last pixel of a line.
* The frame is complete when the line end of row ``ROWS - 1`` is accepted. It is
  then scored in full, including its last R rows.
* Beats outside a frame (after reset, after an error, after a complete frame,
  or while disabled) are discarded. ``DISCARDED`` counts every beat with valid
  set that does not end up in an accepted pixel: beats outside a frame, the
  error beat itself, and the beats of a partial pixel thrown away by an error.

The following are head errors. The error beat itself is discarded, and so is
any partial pixel before it. A head error affects only that head.

.. list-table::
   :header-rows: 1

   * - Cause
     - Code
     - Detected at
     - Effect
   * - extra echo
     - 1
     - the beat that would be beat ``ECHOES + 1`` of a pixel
     - abort
   * - short line
     - 2
     - a beat with pixel end and line end at a column below ``COLS - 1``
     - abort
   * - long line
     - 3
     - a beat with pixel end at column ``COLS - 1`` and no line end
     - abort
   * - truncated frame
     - 4
     - a frame start (with ``ENABLE`` set) before the frame in progress is
       complete; the frame start still begins the new frame
     - abort of the old frame
   * - long frame
     - 5
     - the first beat after a complete frame that has no frame start
     - counted only
   * - overflow
     - 6
     - a complete pixel, or a frame start, that finds no room in the head's
       pixel FIFO (eight pixels, counting one in the classifier)
     - abort; a frame start without room is discarded and begins no frame
   * - disable
     - 7
     - ``ENABLE`` seen clear while a frame is in progress
     - abort, no error interrupt

When one beat breaks several rules, the first that applies in this order wins:
a frame start with ``ENABLE`` set (a truncation, or a plain frame start when no
frame is in progress), then extra echo, then short or long line, then overflow.
A frame start that finds no room is the exception. It is an overflow alone, it
ends the frame in progress, and no truncation is counted.

The ingress checks a beat in the cycle after its transfer, with ``ENABLE`` as
it stands in that cycle. A write to ``CTRL`` that acts in the transfer cycle of
a beat therefore already applies to that beat, and one that acts in the next
cycle does not. ``ENABLE`` is sampled every cycle, so a disable abort happens
in the first cycle in which it is seen clear, whether a beat arrives or not. While ``ENABLE`` is clear, beats
outside a frame are discarded without a long-frame error, and such a beat after
a complete frame ends the long-frame check for that gap. The line-end flag of a
frame-start beat is ignored (a line is at least 16 pixels long), so a one-beat
frame-start pixel is pixel (0, 0) of a line in progress.

Every cause increments that cause's counter. Causes 1 to 6 set the head-error
interrupt status bit. After an abort, and after a long-frame error, the head
discards beats until its next frame start.

The event cycle of a head error or of a discarded beat is the second cycle
after the transfer cycle of the beat, or, for a disable abort, the second cycle
after the cycle in which the write that clears ``ENABLE`` acts. The error
counters, ``DISCARDED`` and the head-error status bit change at the end of the
event cycle, by the full count of that cycle's events (an error beat and the
partial pixel it throws away are counted together). ``STATUS`` changes one
cycle earlier, at the end of the cycle before the event cycle. An accepted
frame start and the beat that completes a frame change it at the same point,
the end of the cycle after their transfer.

Every abort places a marker in the pixel FIFO. The marker shares the entry of
the pixel whose beat caused it when that beat also ends the pixel (a one-beat
frame-start pixel after a truncation), and otherwise takes a place of its own.
The pixels that follow an abort therefore find one place less until the window
former takes the marker.

A frame is complete once its last line end is accepted, so nothing that follows
(stray beats, a long-frame error, an ``ENABLE`` clear) changes what it outputs
or reports.

Aborted frames
~~~~~~~~~~~~~~

A pixel is accepted when its pixel-end beat is taken without error. When a frame
is aborted, the outcome depends only on which of its pixels were accepted and
never on timing or on other heads:

* Center (r, c) of the aborted frame is scored exactly when pixel
  ``(r + R, min(c + R, COLS - 1))`` of that frame was accepted. Its records are
  sent as for a complete frame.
* Every other accepted center is discarded. Its valid echoes are counted in the
  frame's ``ST_DROP_ABORT`` statistic.
* Centers of the last R rows are therefore never scored in an aborted frame.
* The frame's statistics are published with its cause (see Statistics). A
  frame aborted inside its first pixel has no accepted pixel and publishes
  zero counts with its cause.

Aborts never split a pixel: every scored center sends all its records and its
pixel-end, and the abort takes effect behind them.

Classification
--------------

Configuration values named here are the values committed for the pixel's frame.

An echo (a beat with valid set) is saturated when its pile-up flag is set, or
when ``amplitude >= AMP_SAT`` and ``width >= WIDTH_SAT``. A saturated echo has
intensity ``I = ITABLE[width]`` (u12).

The pixel's aggressor summary is taken from its saturated echo with the largest
intensity; on equal intensity the earlier beat wins. The summary records range
and intensity, and its source is pile-up when that echo's pile-up flag is set,
threshold otherwise. A pixel without a saturated echo has no aggressor.

Flare and ghost test
--------------------

The window of center (r, c) covers rows ``r - R .. r + R`` and columns
``c - R .. c + R``. Position (dy, dx) has kernel index ``k = 5 x (dy + 2) +
(dx + 2)``, less one when this exceeds 12 (the center itself has no index). A
3 x 3 build (R = 1) uses the eight entries with ``|dy|, |dx| <= 1``, namely 6,
7, 8, 11, 12, 15, 16 and 17. Positions outside the frame have no aggressor;
borders are never replicated.

For each echo e of the center with range ``Rc``, and each window position k with
an aggressor of range ``Ra`` and intensity ``I``:

* ``dr = |Rc - Ra|``. The aggressor contributes only when ``dr <= RANGE_GATE``.
* ``j = min(dr >> W_SHIFT, 15)``.
* ``term = KERNEL[k] x I x WTABLE[j]``, an exact 28-bit product (u12.16).
* ``F = sum of all terms``, exact in 33 bits (u17.16).

With margin ``M`` (u4.4) and floor ``T_MIN`` (u16.8), an echo is a ghost when
all hold:

* it is valid and not saturated;
* ``F >= T_MIN x 2^8`` (both as u17.16);
* ``amplitude x 2^20 <= F x M`` (both as u21.20).

Confidence
~~~~~~~~~~

The confidence is 0 for an echo that is saturated or whose ``F`` is below the
floor. Otherwise, with ``P = F x M`` and ``A = amplitude``:

* ``P > 0`` and ``A > 0``: ``clamp(128 + L(P) - L(A) - 160, 0, 255)``;
* ``P > 0`` and ``A = 0``: 255;
* ``P = 0`` and ``A = 0``: 128;
* ``P = 0`` and ``A > 0``: 0.

``L(x)`` is log2 in eighths of an octave: with ``p`` the position of the
leading one of ``x``, ``L(x) = 8p + f``, where ``f`` is the three bits below
the leading one (``(x >> (p - 3)) & 7`` for ``p >= 3``, ``(x << (3 - p)) & 7``
otherwise). Example: ``A = 100`` gives ``p = 6``, ``f = 4``, ``L = 52``.

Modes
~~~~~

.. list-table::
   :header-rows: 1

   * - ``MODE``
     - Value
     - Records
   * - off
     - 0
     - every echo is sent with ghost 0 and confidence 0
   * - flag
     - 1
     - every echo is sent with its ghost flag and confidence
   * - remove
     - 2
     - ghosts are not sent and are counted in ``ST_GHOSTS_REMOVED``; the
       others are sent with ghost 0 and their confidence

Records
-------

Each valid echo of a scored center gives one record, in the order of its beats.
Placeholder beats give none, and a pixel without valid echoes gives nothing.
The last record sent for a pixel has last set, whichever record that is after
removal or drops.

Records of one head leave in raster order (row, then column, then echo index).
Records of different heads interleave at pixel boundaries only: no record of
another head is sent between a pixel's first record and its last.

Egress admission and drops
--------------------------

Records wait in the shared buffer. When a pixel's records are complete, the
pixel is admitted or dropped as a whole against its head's room:

* room = free slots in the head's tail page, plus 8 if the head may take a new
  page. It may when it holds fewer than 32 pages, or when it holds fewer than
  ``32 + POOL_SHARE`` pages and a pool page is free.
* If all n records fit, all are written.
* Otherwise, if the records without the ghost flag fit, only those are written
  and the ghosts are counted in ``ST_DROP_GHOST``.
* Otherwise the whole pixel is dropped and all n records are counted in
  ``ST_DROP_PIXEL``.

A drop of any record sets the head's egress-drop interrupt status bit and adds
to its ``DROP_TOTAL`` counter. Drops of one head never touch another head's
records or room. A page returns to the free list when the record in its last
slot has left. When all of a head's records have left a partly filled tail
page, the head keeps that page with its free slots and writes on into it.

The output is shared by deficit round-robin over heads, with a pixel as the
packet. A head may start a pixel while its deficit is positive, and each record
costs one unit. Each time the round reaches a head with a pixel waiting, the
head's deficit grows by ``4 x EGRESS_WEIGHT``. A head whose queue empties has
its deficit cleared.

Scheduling and wait bounds
--------------------------

One engine scores all heads. In each cycle it issues one phase of one echo.
A center of a 5 x 5 build takes three phases per echo: two early phases issued
one column step before the center's window completes, and one final phase after
it completes. A 3 x 3 build scores a center in one phase per echo. The split
never changes a result, because the sum is exact.

* Final work has strict priority over early work and is served round-robin over
  heads. A head's final job waits at most ``(NUM_HEADS - 1) x ECHOES`` cycles
  before its first echo issues, and its echoes then issue back to back.
* Early work takes the remaining cycles, weighted round-robin over heads. A
  head's turn lasts ``SCHED_WEIGHT x 2 x ECHOES`` early cycles, or less when
  its early work runs out. While a head has early work pending, the other heads
  together issue at most ``sum over other heads of SCHED_WEIGHT x 2 x ECHOES``
  early cycles, plus final cycles, before it issues. With the largest weight
  this is at most ``(NUM_HEADS - 1) x 30 x ECHOES`` early cycles for any weights
  software writes, also while they change, and the scheduler asserts that bound.
* A head's pixel FIFO counts as filling from the cycle after it holds 4 or more
  entries. While it is, every other head's turn ends after at most 2 early
  cycles, so the head issues its early work after at most
  ``(NUM_HEADS - 1) x 2`` early cycles of other heads, plus final cycles. This
  bound is asserted as well.
* The engine never idles while any work is pending.

Head timing model and sustainable rates
---------------------------------------

A head sends the beats of a pixel on consecutive or spread cycles, one pixel
every ``P`` cycles on average, with line blanking and frame blanking of any
length, including none. The block keeps up without overflow when every head has
``P >= 2 x NUM_HEADS``, a frame narrower than the one before it keeps the rule
for narrower frames below, and the heads together need at most 90 % of the engine's
cycles, where a head with n valid echoes per pixel needs ``n x PHASES`` cycles
per pixel (``PHASES`` = 3 for R = 2, 1 for R = 1). P and n are averages that
must hold over every stretch of the head's pixels, blanking included, less one
burst of up to 8 pixels: any k consecutive pixels of a head span at least
``(k - 8) x P`` cycles, and in any stretch of time the pixels of all heads need
at most 90 % of its engine cycles, each pixel counted with its own valid
echoes. A head's rows may therefore differ in n, and a frame that needs 80 % of
the engine over its whole length breaks the rule when a quarter of its rows
need 100 %. The reference rate, 512 x 128 pixels at 25 frames per second, gives
``P = 58.6`` cycles; four such heads with three echoes need 59 M of the 96 M
cycles per second. Bursts of up to 8 pixels faster than this are absorbed by
the pixel FIFO, or 7 right after an abort whose marker takes a place of its
own, when their echoes keep to the average of the stretch around them. A burst
with more echoes must also keep the burst limit below.

A center's engine work is released when the pixels R rows below it arrive, so
the extra work of a burst with more echoes reaches the engine at the pixel
interval of that later row. While the engine works it off, the head holds its
pixel FIFO, its step queue (8 entries at one head, 4 with more) and its queue of
window positions with work (8 entries at one and three heads, 7 at two and 10 at
four). 8 pixels of n echoes in a row are absorbed while
``8 x n x PHASES <= K x P``, with P the pixel interval of the row R rows below
them. K depends on whether the burst repeats at the same columns in the R rows
below it, and with more than one head also on the steady load of all heads.
The table holds at any P for steady loads of up to 75 % of the engine, with one
head bursting while the others keep the steady load. Its overflow columns give
the smallest ``8 x n x PHASES / P`` seen to overflow in simulation at one of
those loads. The queues count entries, not cycles, so ``K x P`` alone does not
decide whether a burst fits, and a burst can be absorbed above K at one P and
overflow at another. Above 75 % no K is given, and the general rule covers only
bursts whose echoes keep to the average of the stretch around them.

.. list-table::
   :header-rows: 1

   * - heads
     - K, burst in one row
     - overflows from
     - K, burst in R + 1 rows
     - overflows from
   * - 1
     - 22.6
     - 27.4
     - 22.6
     - 24
   * - 2
     - 12
     - 16
     - 14.4
     - 16
   * - 3
     - 13.7
     - 16
     - 12
     - 13.7
   * - 4
     - 12
     - none of the runs (up to 12)
     - 12
     - none of the runs (up to 12)

For example, at one head and R = 2, 8 three-echo pixels in one row (72 engine
cycles) keep the limit when the row below them comes at ``P >= 72 / 22.6 =
3.19``. At a steady load of 75 % the same burst overflowed at P = 2.63
(K = 27.4), and at two heads, both at 75 %, at P = 4.5 (K = 16), in runs
outside ``make test``. A filling
FIFO cuts the other heads' early turns short (see Scheduling and wait bounds),
which keeps a steady head served beside a bursty one.

After the last line of a frame, its last R rows are completed by flush sweeps
that read the line store without new input. While no next frame has started,
each sweep is paced to last as long as the frame's last line took to arrive, so
a head's output rate stays near its input rate. Once the next frame streams,
the sweeps keep step with its pixels instead. Each pixel of its first R rows
allows ``max(COLS_prev, COLS) / COLS`` sweep columns, where ``COLS_prev`` is the
width of the frame being flushed, and the first pixel allows twice that, so the
sweeps run one pixel ahead and the last sweep ends as the new frame's row R-1
ends, or earlier for a wider frame. A pixel that needs a column that is not
swept yet gets that sweep at once.

A sweep column and a pixel of the new frame share the head's line-store slot,
which comes once in ``NUM_HEADS`` cycles. A frame as wide as the one before
needs no extra slot, because the write of its row k < R at column c waits for
sweep k to read that column, so sweeps and writes pair up column by column at
two slots per pixel, and the last sweep column is read before row R-1 ends.
A narrower frame (``COLS < COLS_prev``) that starts less than R line times of
the previous frame after that frame's last line keeps up only when its first R
rows arrive at

``P >= NUM_HEADS x (2 + COLS_prev / COLS)``

and, when ``COLS_prev > COLS x (R x COLS - 1)``, at

``P >= NUM_HEADS x (1 + R x COLS_prev / (R x COLS - 1))``

Each pixel pays for the sweep columns that follow it. At one slot per pixel
less, every slot would be taken, and the last sweep would end a whole pixel
interval after row R-1 ends, while row R may already be arriving at
``2 x NUM_HEADS``. The spare slot per pixel lets the sweeps catch up before row
R starts, so row R can come at any rate the general rule allows. For example,
with two heads a 200-column frame right after a 512-column frame needs
``P >= 9.12`` cycles in its first two rows.

The second bound applies when ``COLS_prev / COLS`` exceeds ``R x COLS - 1``,
where row R-1 has too few pixels to carry the spare slots. That is always so
for a very narrow frame at R = 1, and also for a 16-column frame after a
512-column frame at R = 2, which needs ``P >= 69`` at two heads instead of 68.
At the reference rate with four heads the rule holds for any width ratio up to
12. A frame that breaks the rule can overflow its pixel FIFO, which is counted
as a head error like any other overflow. The rule only applies to a frame
narrower than the one before it.

Up to eight frames cut short while one flush runs are absorbed without holding
the pixel FIFO, and their markers follow the flushed frame's own. A ninth such
abort in one flush waits for the flush to end, which forces the remaining
sweeps and can overflow the pixel FIFO.

The engine budget of the general rule counts the flushed centers as well. In
the first R rows of such a frame each pixel also releases ``COLS_prev / COLS``
centers of the previous frame, each with its own ``n x PHASES`` cycles. For
example, a head with three echoes per pixel that goes from 512 to 16 columns
needs ``33 x 9 = 297`` engine cycles per pixel in those rows, so a dense wide
frame followed by a much narrower one needs blanking, or a pixel interval of
hundreds of cycles, even when the line store keeps up.

The flushed centers count where they are released, ``COLS_prev / COLS`` of them
in each pixel interval, both in the stretch averages of the general rule and in
the burst limit, whose P is then the new frame's pixel interval times
``COLS / COLS_prev``. Behind a much narrower frame they reach the engine about
once a cycle from all heads together, faster than any row of new pixels, so
their burst limit takes K from its own table. The ``flush_bursts`` scenes of
``make test`` run bursts in one row up to these values on every head at once,
at the second bound of the rule for narrower frames and at steady loads up to
the engine budget.

.. list-table::
   :header-rows: 1

   * - heads
     - K, flushed burst in one row
     - K, flushed burst repeated in the row below
   * - 1
     - 22.6
     - 22.6
   * - 2
     - 12
     - 9.6
   * - 3
     - 10.3
     - 10.3
   * - 4
     - 9.6
     - 7.2

For example, at one head a 16-column frame whose first two rows come at P = 34
after a 512-column frame releases a flushed center about every 1.06 cycles.
8 flushed centers of one echo in a row (24 cycles) keep the burst limit of
``22.6 x 1.06 = 24`` cycles, while 8 of two echoes (48 cycles) exceed it and
can overflow the pixel FIFO, and the same echoes spread evenly over the row keep
up.

Latency
-------

The latency of a pixel is counted from the clock edge at which its last beat is
accepted to the edge at which its last record is accepted on ``m_axis``, with
``m_axis_tready_i`` held high. The target is at most two of its head's line
times plus 160 cycles, where a line time is the interval between the head's
successive line starts.

Note that a window needs its last pixel, which arrives R pixel intervals after
the center's own last beat, so a head whose pixel interval is longer than the
reference rate's cannot meet this target by any causal window. The target is
checked at the reference rate.

Registers
---------

The map has a global block at 0x000 and one block per head at
``0x100 x (h + 1)``. Every access takes one wait state: ``pready_o`` is low in
the first access-phase cycle and high in the second. An access completes with
``pslverr_o`` set, and changes nothing, when it goes to an unmapped address, to
the block of a head at or above ``NUM_HEADS``, is a write to a read-only
register, is a write without all four strobes, or writes a field value outside
its range. An erroring read returns 0.

An access acts in its first access-phase cycle: a write changes the registers
at the end of that cycle, and a read returns the values they hold during it.

Access types: RW read-write; RO read-only; W1C write one to clear; CLR read
returns the counter and a write of any value clears it; W1S write one to set,
write zero has no effect.

Global block
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x42535501
     - block identifier and version
   * - 0x004
     - ``PARAMS``
     - RO
     - build
     - 2:0 NUM_HEADS, 6:4 ECHOES, 9:8 KERNEL_RADIUS, 26:16 MAX_COLS
   * - 0x008
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bit h frame done, bit 4 + h head error, bit 8 + h egress drop
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same layout as ``IRQ_STATUS``

Per-head block
~~~~~~~~~~~~~~

Live registers act at once. Shadow registers act at the head's next armed frame
start (see Configuration commit), and a read of one returns the shadow, the
value last written, not the committed value. Statistics are published at each
frame end.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CTRL``
     - RW live
     - 0
     - 0 ENABLE
   * - 0x04
     - ``ARM``
     - W1S
     - 0
     - 0 ARM, reads 1 while a commit is pending
   * - 0x08
     - ``STATUS``
     - RO
     - 0
     - 0 in frame, 1 discarding until the next frame start
   * - 0x0C
     - ``SCHED_WEIGHT``
     - RW live
     - 1
     - 3:0 weight, 1 to 15
   * - 0x10
     - ``EGRESS_WEIGHT``
     - RW live
     - 1
     - 3:0 weight, 1 to 15
   * - 0x14
     - ``POOL_SHARE``
     - RW live
     - pool / NUM_HEADS
     - 8:0 pool pages this head may hold, 0 to ``256 - 32 x NUM_HEADS``
   * - 0x18
     - ``DROP_TOTAL``
     - CLR
     - 0
     - 31:0 records dropped at admission, saturating
   * - 0x1C
     - ``DISCARDED``
     - CLR
     - 0
     - 31:0 valid beats discarded at the ingress, saturating
   * - 0x20
     - ``GEOMETRY``
     - RW shadow
     - ROWS 128, COLS MAX_COLS
     - 10:0 COLS, 16 to MAX_COLS; 26:16 ROWS, 2R + 1 to 1024
   * - 0x24
     - ``MODE``
     - RW shadow
     - 0
     - 1:0 mode, 0 to 2
   * - 0x28
     - ``SATURATION``
     - RW shadow
     - AMP 1023, WIDTH 31
     - 9:0 AMP_SAT; 20:16 WIDTH_SAT
   * - 0x2C
     - ``T_MIN``
     - RW shadow
     - 0x000100
     - 23:0 floor, u16.8
   * - 0x30
     - ``MARGIN``
     - RW shadow
     - 0x10
     - 7:0 margin, u4.4
   * - 0x34
     - ``RANGE_GATE``
     - RW shadow
     - 64
     - 13:0 largest range difference counted
   * - 0x38
     - ``W_SHIFT``
     - RW shadow
     - 2
     - 3:0 shift, 0 to 13
   * - 0x40 to 0x54
     - ``KERNEL0`` to ``KERNEL5``
     - RW shadow
     - 0
     - word i holds entries 4i to 4i + 3; entry 4i + j in bits 8j + 7 : 8j (u0.8)
   * - 0x58 to 0x64
     - ``WTABLE0`` to ``WTABLE3``
     - RW shadow
     - 0
     - word i holds entries 4i to 4i + 3, packed as the kernel (u0.8)
   * - 0x80 to 0xBC
     - ``ITABLE0`` to ``ITABLE15``
     - RW shadow
     - 0
     - word i holds entry 2i in bits 11:0 and entry 2i + 1 in bits 27:16 (u12)
   * - 0xC0
     - ``FRAME_COUNT``
     - RO
     - 0
     - 15:0 frames published (wraps); 16 last frame aborted; 19:17 its cause
   * - 0xC4
     - ``ST_ECHOES_IN``
     - RO
     - 0
     - valid echoes of accepted pixels
   * - 0xC8
     - ``ST_SAT_PIXELS``
     - RO
     - 0
     - accepted pixels with an aggressor
   * - 0xCC
     - ``ST_GHOSTS_FLAGGED``
     - RO
     - 0
     - records sent or dropped with the ghost flag set
   * - 0xD0
     - ``ST_GHOSTS_REMOVED``
     - RO
     - 0
     - ghosts not sent in remove mode
   * - 0xD4
     - ``ST_ADMITTED``
     - RO
     - 0
     - records written to the egress buffer
   * - 0xD8
     - ``ST_DROP_GHOST``
     - RO
     - 0
     - ghost records dropped at admission
   * - 0xDC
     - ``ST_DROP_PIXEL``
     - RO
     - 0
     - records dropped with their whole pixel
   * - 0xE0
     - ``ST_DROP_ABORT``
     - RO
     - 0
     - valid echoes of centers discarded by an abort
   * - 0xE4 to 0xFC
     - ``ERR_EXTRA_ECHO``, ``ERR_SHORT_LINE``, ``ERR_LONG_LINE``,
       ``ERR_TRUNCATED``, ``ERR_LONG_FRAME``, ``ERR_OVERFLOW``,
       ``ABORT_DISABLE``
     - CLR
     - 0
     - 15:0 events of causes 1 to 7, one register each, saturating

Unlisted offsets are unmapped. Bits outside a register's fields are ignored on
writes and read as zero, and so are ``IRQ_STATUS`` and ``IRQ_ENABLE`` bits of
heads at or above ``NUM_HEADS``. The statistics are 24 bits wide and read as
zero-extended 32-bit values; the largest frame (1024 x 1024 pixels of four
echoes) cannot overflow them. An aggressor of intensity 0 still counts in
``ST_SAT_PIXELS``. ``STATUS`` bit 1 is set only after an abort, a refused frame
start or a long-frame error, until the next accepted frame start.

Configuration commit
~~~~~~~~~~~~~~~~~~~~

Software writes the shadow registers and then writes ``ARM``. At the head's next
accepted frame start, an armed shadow is copied as a whole into the head's
committed set and ``ARM`` clears. A frame start without ``ARM`` keeps the
committed set. The committed set changes only this way, and an aborted frame
never undoes a commit.

Each frame uses the committed set of its own frame start for every pixel: for
classification, geometry, kernel, tables, floor, margin, range gate, shift and
mode. No pixel is processed with values from two commits, even when frames
follow with no blanking.

The commit cycle is the cycle after the one in which the frame-start beat is
accepted, because the beat is registered at the ingress before it reaches the
register file. A write whose access acts in the acceptance cycle is therefore
still part of the commit, and one that acts in the cycle after it is not.

Outcomes when requests meet:

* A shadow write in the same cycle as the commit is not part of that commit;
  it stays in the shadow for the next one.
* A write of 1 to ``ARM`` in the same cycle as a commit leaves ``ARM`` set, so
  the shadow commits again at the following frame start.
* A W1C write to ``IRQ_STATUS`` in the same cycle as a new event of that bit
  leaves the bit set.
* A read of a counter or statistic in the cycle it changes returns the old
  value. A clearing write in the cycle of an event leaves the counter at that event's
  count (1, for ``DISCARDED`` the beats discarded in that cycle, and for
  ``DROP_TOTAL`` the records dropped in that cycle).
* Statistics of one frame are published in one cycle. A read sequence that
  spans a publication can mix two frames; software reads ``FRAME_COUNT``
  before and after to detect this.

Statistics and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~

Each frame's statistics (``ST_*``) count the events of that frame alone. They
are published when the frame's end passes the egress admission, after all its
records were admitted or dropped. The frame-done status bit is then set and
``FRAME_COUNT`` increments. Aborted frames publish too, with ``FRAME_COUNT``
bit 16 set and their cause. A frame whose last pixel gives no record, or whose
records were all removed or dropped, publishes all the same.

``irq_o`` is the OR over bits of ``IRQ_STATUS & IRQ_ENABLE``.

Reset
-----

``rst_ni`` low resets all control state at once, with every head, the engine,
the egress and the register file. Configuration returns to its reset values,
frames in progress are lost without statistics, and buffered records are
discarded. SRAM contents are not reset and are never read before being written
in the current frame.

While the block is in reset, and until the second rising clock edge after
``rst_ni`` rises, ``s_axis_tready_o``, ``m_axis_tvalid_o``, ``pready_o`` and
``irq_o`` are low. In the first cycle after that, a beat is accepted and an APB
access starts normally. Each head then waits for a frame start with ``ENABLE``
set.
