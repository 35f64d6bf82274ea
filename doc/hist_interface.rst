Histogram engine interface specification
========================================

The histogram engine (``bsu_hist_top``) sits in front of the blooming
suppressor. Each head's SPAD front end sends the first photon that every pixel
of a group of ``GROUP`` adjacent columns detects in each laser shot. The engine
builds one histogram per pixel over the shots of its group, corrects it for
the pile-up of first-photon detection, extracts up to ``ECHO_LIMIT`` echoes per
pixel, and sends them as echo beats in the suppressor's ingress format. Each
output connects straight to one ``s_axis`` of ``bsu_top``.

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
     - heads served, each with a pipeline of its own
   * - ``GROUP``
     - 8, 16 or 32
     - 16
     - pixels histogrammed at once
   * - ``BINS``
     - 256, 512 or 1024, at most ``32 x GROUP``
     - 512
     - histogram bins per pixel
   * - ``ECHOES``
     - 1 to 4
     - 3
     - largest number of echoes per pixel
   * - ``MAX_COLS``
     - 64 to 1024, a multiple of ``GROUP``
     - 512
     - largest column count of any head

A build outside these ranges stops at elaboration. The bound on ``BINS`` keeps
the scan of every legal build within the group interval of the reference head
(see Rates).

Fixed sizes: the hit FIFO holds 64 entries per head and the descriptor FIFO
4 groups per head. Histogram counts are 8 bits, which is exact because a pixel
detects at most one photon per shot and a group has at most 255 shots.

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
     - high out of reset (see Reset)
   * - ``s_axis_tdata_i[h]``
     - in
     - NUM_HEADS x 32
     - photon beat, format below
   * - ``s_axis_tuser_i[h]``
     - in
     - NUM_HEADS x 4
     - bit 0 shot end, bit 1 group end, bit 2 line end, bit 3 frame start
   * - ``m_axis_tvalid_o[h]``
     - out
     - NUM_HEADS
     - head h echo beat valid
   * - ``m_axis_tready_i[h]``
     - in
     - NUM_HEADS
     - echo beat accepted; may be low for any number of cycles
   * - ``m_axis_tdata_o[h]``
     - out
     - NUM_HEADS x 32
     - echo beat, the suppressor's ingress format
   * - ``m_axis_tuser_o[h]``
     - out
     - NUM_HEADS x 3
     - bit 0 pixel end, bit 1 line end, bit 2 frame start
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

Multi-head ports are packed with head 0 in the least significant position, for
example ``s_axis_tdata_i[32*h+31:32*h]``. A beat is transferred in a cycle with
``tvalid`` and ``tready`` both high. The engine never holds back a beat once it
is out of reset, so any overflow inside becomes a counted head error.

Data formats
------------

Photon beat (``s_axis_tdata_i``):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 13:0
     - timestamp
     - arrival time in fine bins, the unit of the echo's range
   * - 18:14
     - lane
     - pixel of the group, 0 to ``GROUP - 1``
   * - 19
     - hit
     - the beat carries a detection; a beat with hit clear carries only markers
   * - 31:20
     - reserved
     - ignored

Echo beat (``m_axis_tdata_o``), the suppressor's ingress beat:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 13:0
     - range
     - echo position in fine bins
   * - 23:14
     - amplitude
     - echo strength above ambient
   * - 28:24
     - width
     - corrected pulse width in bins, 0 to 31
   * - 29
     - pile-up
     - the echo saturated the detector
   * - 30
     - valid
     - the beat carries an echo; clear on the one beat of a pixel without echoes
   * - 31
     - reserved
     - always 0

A beat with valid clear has every other tdata field 0.

Head timing model
-----------------

A head lights one group of ``GROUP`` adjacent columns of the current row at a
time and fires N laser shots at it, N from 1 to 255. In each shot every pixel of
the group reports at most its first photon. A row is ``COLS / GROUP`` groups
and a frame is ``ROWS`` rows, both from the head's committed configuration.
Column ``c`` is lane ``c mod GROUP`` of group ``c / GROUP``.

The reference head, 512 x 128 pixels at 25 frames per second, gives a group
interval of 937 cycles at ``GROUP = 16``, 469 at 8 and 1875 at 32.

Framing
-------

A head's stream is a sequence of frames, each a sequence of groups, each a
sequence of shots. The markers are:

* frame start: the beat is the first beat of the first shot of group 0 of row
  0 of a new frame. Its group-end and line-end bits are ignored, so the first
  group of a frame has at least two beats.
* shot end: the beat is the last beat of its shot.
* group end: the beat is the last beat of its group, and so also of its shot
  whatever its shot-end bit.
* line end: looked at only on beats with group end; the group is the last of
  its row.

A beat's hit, if any, belongs to the shot and group that the beat is part of,
so a hit on a group-end beat is the last hit of that group. A group's shot
count N is the number of shots it ended. The frame is complete when the group
end with line end of row ``ROWS - 1`` is accepted.

A beat with frame start set begins a new frame when the head's ``ENABLE`` bit
is set. Beats outside a frame (after reset, after an error, after a complete
frame, or while disabled) are discarded without a count. A frame start with
``ENABLE`` clear is discarded like any beat outside a frame.

Hits
~~~~

A hit of a beat in a frame that is not an error beat is judged in this order:

#. its lane is ``GROUP`` or more: discarded, counted in ``ST_BAD_LANES``;
#. its lane already had a hit in the same shot: discarded, counted in
   ``ST_DOUBLE_HITS``;
#. its bin ``timestamp >> BIN_SHIFT`` is ``BINS`` or more: discarded, counted
   in ``ST_OUT_OF_RANGE``; the lane's first hit of the shot is taken, so a
   later hit of the lane in the same shot is a double hit;
#. otherwise it is accepted, counted in ``ST_HITS``, and adds one to its
   lane's count of its bin in the group's histogram.

These discards are not errors. Each lane's record of its hit in the current
shot is cleared at every shot end, frame start and abort. The correction below
assumes first-photon detection, so a head must report at most one photon per
lane and shot.

Errors
~~~~~~

The following are head errors. The error beat is discarded whole (its hit is
neither judged nor counted), and the head's other heads are never touched.

.. list-table::
   :header-rows: 1

   * - Cause
     - Code
     - Detected at
     - Effect
   * - short line
     - 1
     - a group end with line end at group index below ``COLS / GROUP - 1``
     - abort
   * - long line
     - 2
     - a group end without line end at group index ``COLS / GROUP - 1``
     - abort
   * - truncated frame
     - 3
     - a frame start (with ``ENABLE`` set) while a frame is in progress; the
       frame start still begins the new frame
     - abort of the old frame
   * - long frame
     - 4
     - the first beat after a complete frame that has no frame start, with
       ``ENABLE`` set
     - counted only
   * - too many shots
     - 5
     - a shot end or group end that would end shot 256 of its group
     - abort
   * - overflow
     - 6
     - a beat that needs a hit FIFO entry and finds no room (below)
     - abort; a frame start without room begins no frame
   * - disable
     - 7
     - ``ENABLE`` seen clear while a frame is in progress
     - abort, no error interrupt

When one beat breaks several rules, the first that applies in this order wins:
a frame start with ``ENABLE`` set, then too many shots, then short or long
line, then overflow. A frame start that finds no room is the exception. It is
an overflow alone, it ends the frame in progress with cause 6, and no
truncation is counted.

A beat needs a hit FIFO entry when it has an accepted hit or is a group end,
and a group end also needs a descriptor. An abort needs an entry and a
descriptor for the seal of its open group. When a frame start truncates a
frame, that seal and the frame start's hit share one entry. A frame start
counts as needing an entry whether or not it has a hit. A beat finds room when
each FIFO, counted at the start of its check cycle, still has a free place
after the entries and descriptors that the beat and an abort in the same cycle
need. One place of each is thereby always left for an abort of the frame in
progress.

The ingress checks a beat in the cycle after its transfer (its check cycle),
with ``ENABLE`` and the configuration as they stand in that cycle. A write to
``CTRL`` that acts in the transfer cycle of a beat therefore already applies
to that beat, and one that acts in the next cycle does not. ``ENABLE`` is
sampled every cycle, so a disable abort happens in the first cycle in which it
is seen clear, whether a beat arrives or not. While ``ENABLE`` is clear, beats
after a complete frame are discarded without a long-frame error, and such a
beat ends the long-frame check for that gap.

Every cause increments its counter. Causes 1 to 6 set the head-error interrupt
status bit. After an abort, a refused frame start, and a long-frame error, the
head discards beats until its next frame start. The error counters and the
head-error status bit change at the end of the second cycle after the
transfer cycle of the error beat, or, for a disable, the second cycle after
the cycle in which the write that clears ``ENABLE`` acts. ``STATUS`` changes
at the same point for every beat, a frame start and the beat that completes a
frame included.

Aborted frames
~~~~~~~~~~~~~~

A group is sealed by its accepted group end. When a frame aborts, its groups
already sealed are finished and sent as usual, and the open group (possibly
without any beat yet) is sealed as a discard group. Its histogram is cleared
at the seal, and it sends nothing. Downstream therefore sees a frame cut short
after its last sealed group. The suppressor counts this as its own head error.
The aborted frame publishes its statistics with its cause (see Statistics).

Histogram and pile-up correction
--------------------------------

Each sealed group has for every lane the counts ``h[b]`` of its bins ``b = 0``
to ``BINS - 1``, and its shot count N. All arithmetic below is exact integer
arithmetic per lane, with the configuration values committed for the group's
frame. Bins ``b >= BINS`` have ``h[b] = 0``.

Survival: ``n[0] = N`` and ``n[b+1] = max(n[b] - h[b], 0)``. In a sealed group
the counts never exceed N, so the clamp never acts at the ports.

Log table: ``T(n) = round(2048 x log2 n) + 2048`` for n from 1 to 255, rounded
half up, and ``T(0) = 0``. ``T`` is a 256-entry table of 15-bit values (for
example ``T(1) = 2048``, ``T(3) = 5294``, ``T(255) = 18420``). ``T(0)`` stands
for half a shot, so every bin that exhausts the survivors gets a finite rate.

Corrected rate of bin b (Coates): ``lambda[b] = T(n[b]) - T(n[b+1])``, never
negative.

Window b covers bins b to ``b + W - 1``, with ``W = WINDOW``:

* window sum ``y[b] = T(n[b]) - T(n[b+W])``;
* raw count ``c[b] = n[b] - n[b+W]``.

Ambient: with ``A = 2^AMBIENT_LOG2`` blind-zone bins,
``amb = (W x (T(n[0]) - T(n[A]))) >> AMBIENT_LOG2``, the ambient per window,
and the threshold is ``thr = T_MIN + amb``.

Window b passes when all of these hold:

* ``A <= b <= BINS - 1``;
* ``y[b] >= thr``;
* ``c[b] >= COUNT_MIN``;
* ``n[b] >= SURVIVAL_MIN``.

The two count tests keep the last detections of a strongly lit pixel, whose
rate is large only because few shots survive, from becoming echoes.

Runs
~~~~

A run is a maximal stretch of passing windows ``b_s`` to ``b_e``. A run of
fewer than ``MIN_RUN`` windows is dropped. Otherwise it gives one candidate,
taken over its windows and over its bins ``b_s`` to ``b_e`` (the first bins of
its windows):

* position ``p``: the first window of the run with the largest ``y``;
* ``y_max = y[p]``, ``y_left = y[p-1]`` and ``y_right = y[p+1]``, the
  neighbours whether or not they pass (``y[BINS]`` is defined by the zero
  counts beyond the last bin);
* peak bin ``k``: the first bin of the run with the largest ``lambda``;
* width: the number of bins b of the run with ``n[b] > 0`` and
  ``lambda[b] >= WIDTH_LEVEL``, saturated at 31. Bins after the survivors are
  exhausted carry no information and are not counted;
* pile-up: set when a bin b of the run has ``h[b] >= COUNT_MIN`` and either
  ``lambda[b] >= PILEUP_LEVEL`` or ``n[b+1] = 0``.

The width is a time over threshold of the corrected pulse, so it grows with
brightness as the pulse's leading tail crosses the level earlier.

Echo list
~~~~~~~~~

Candidates arrive in range order and go into a list of at most ``ECHO_LIMIT``
entries, kept in range order. A candidate is appended while the list has
room. Otherwise the weakest entry is the one with the smallest ``y_max``,
and among equals the one farthest in range. The candidate replaces it when
its ``y_max`` is larger, and the list closes up so that range order holds.
Either way one candidate is lost and counted in ``ST_EVICTED``. Ties keep the
nearer echo.

Echo fields
~~~~~~~~~~~

Each entry of the final list gives one echo, with ``S = BIN_SHIFT``:

* amplitude: ``min((y_max - amb) >> AMP_SHIFT, 1023)``, and 0 if ``y_max``
  were below ``amb``;
* width and pile-up: the candidate's;
* range of a candidate with pile-up: ``(k << S) + ((1 << S) >> 1)``, the center
  of its peak bin. A piled-up run's window sums form a plateau, so its
  position would be biased by ``W / 2`` bins;
* range of any other candidate: ``(p << S) + ((W << S) >> 1) + offset``, the
  center of the best window plus a parabolic sub-bin offset;
* the range saturates at 16383.

The offset fits a parabola through ``y_left``, ``y_max`` and ``y_right``.
With ``d = 2 x y_max - y_left - y_right`` and
``m = |y_right - y_left|``:

* if ``d <= 0`` the offset is 0;
* otherwise ``q = 32`` when ``m >= d``, and ``q = floor(32 x m / d)``
  (0 to 31) when ``m < d``;
* the offset's magnitude is ``(q << S) >> 6`` fine bins, its sign that of
  ``y_right - y_left``.

For example, ``y_left = 9000``, ``y_max = 12000``, ``y_right = 11000`` and
``S = 5`` give ``d = 4000``, ``m = 2000``, ``q = 16`` and an offset of +8
fine bins, a quarter of a bin towards the larger neighbour.

Output
------

Each head sends its groups in seal order, every pixel of a group in column
order, and the echoes of a pixel in list order, one beat each, pixel end on the
last. A pixel with an empty list sends one beat with valid clear and pixel end.
A discard group sends nothing. The markers are:

* pixel end on the last beat of every pixel;
* line end on the pixel-end beat of the group's last pixel when the group is
  the last of its row;
* frame start on the first beat of the first pixel of group 0 of row 0.

The first beats of a head's successive pixels enter its output FIFO at least
``PIXEL_GAP`` cycles apart, with the ``PIXEL_GAP`` of the later pixel's frame,
so while ``m_axis_tready_i[h]`` stays high they are transferred that far
apart. This spreads a group over the group interval, because the suppressor
absorbs only eight pixels faster than its own rate. ``PIXEL_GAP`` 0 and 1 set
no spacing. After back-pressure, the four beats of the output FIFO can leave
on consecutive cycles.

When ``m_axis_tready_i[h]`` is held low, the head's output stage stops, then
its scan, then its accumulator, and its hit FIFO fills until a beat finds no
room, a counted overflow. The suppressor never back-pressures.

Rates
-----

A head may send one beat every cycle, hits and markers together, in any
pattern. With ``m_axis_tready_i[h]`` high, a head keeps up without overflow
when each of its group ends follows the previous one by at least

``max(BINS + W + GROUP x ECHO_LIMIT + 32, GROUP x max(PIXEL_GAP, ECHO_LIMIT))``

cycles. The first term is the scan of a group with the hand-over of its
lists, the second the time to send it. Within a group, bursts are absorbed by
the hit FIFO. At the reference head with ``PIXEL_GAP = 58``, ``W = 8`` and
``ECHO_LIMIT = 3``, every legal build keeps up:

.. list-table::
   :header-rows: 1

   * - GROUP
     - largest BINS
     - interval
     - scan term
     - send term
   * - 8
     - 256
     - 469
     - 320
     - 464
   * - 16
     - 512
     - 937
     - 600
     - 928
   * - 32
     - 1024
     - 1875
     - 1160
     - 1856

Only accepted group ends count, so the open group of an aborted frame does
not. Its discard group gives its bank back at the seal, and discard groups
sealed one after another wait in the group queue as one. Any number of frames
can therefore be cut between two group ends, each at any point, and the frame
that follows keeps up as long as its group ends keep the rule, counted from the
last group end before the cuts. For example, at ``GROUP = 16`` and
``BINS = 512`` with ``PIXEL_GAP = 58`` the rule's bound is 928 cycles. A frame
ends its last group at cycle 0, and frames of one beat start at cycles 1 to 6,
each cut by the next frame start. The frame that starts at cycle 7 cuts the
sixth and comes out whole if its first group end comes at cycle 928 or later.

A head that breaks the rule for long enough fills its hit FIFO, which is a
counted overflow.

Latency
-------

With ``m_axis_tready_i[h]`` high and the head's scan and output stage idle
when a group end is accepted, the last beat of every pixel of that group is
transferred within ``BINS + W + GROUP x max(PIXEL_GAP, ECHO_LIMIT) + 64``
cycles of the group end's transfer.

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
     - 0x42534801
     - block identifier and version
   * - 0x004
     - ``PARAMS``
     - RO
     - build
     - 2:0 NUM_HEADS, 6:4 ECHOES, 13:8 GROUP, 26:16 MAX_COLS, 30:28 BINS / 256
   * - 0x008
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bit h frame done, bit 4 + h head error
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
     - 0 in frame; 1 discarding until the next frame start; 6:4 cause of the
       last error or abort since reset
   * - 0x10
     - ``GEOMETRY``
     - RW shadow
     - COLS MAX_COLS, ROWS 128
     - 10:0 COLS, ``GROUP`` to ``MAX_COLS`` and a multiple of ``GROUP``;
       26:16 ROWS, 1 to 1024
   * - 0x14
     - ``BINNING``
     - RW shadow
     - 0, 4, 5
     - 2:0 BIN_SHIFT with ``BINS << BIN_SHIFT <= 16384``; 11:8 WINDOW, 1 to 8;
       18:16 AMBIENT_LOG2, 3 to 6
   * - 0x18
     - ``T_MIN``
     - RW shadow
     - 1024
     - 14:0 window threshold above ambient
   * - 0x1C
     - ``COUNTS``
     - RW shadow
     - 4, 4, 2
     - 7:0 COUNT_MIN, 1 to 255; 15:8 SURVIVAL_MIN; 19:16 MIN_RUN, 1 to 15
   * - 0x20
     - ``LEVELS``
     - RW shadow
     - 512, 4096
     - 14:0 WIDTH_LEVEL; 30:16 PILEUP_LEVEL
   * - 0x24
     - ``OUTPUT``
     - RW shadow
     - 4, ECHOES, 0
     - 3:0 AMP_SHIFT; 6:4 ECHO_LIMIT, 1 to ``ECHOES``; 15:8 PIXEL_GAP
   * - 0x40
     - ``FRAME_COUNT``
     - RO
     - 0
     - 15:0 frames published (wraps); 16 last frame aborted; 19:17 its cause
   * - 0x44
     - ``ST_HITS``
     - RO
     - 0
     - hits accepted
   * - 0x48
     - ``ST_OUT_OF_RANGE``
     - RO
     - 0
     - hits at or beyond ``BINS``
   * - 0x4C
     - ``ST_DOUBLE_HITS``
     - RO
     - 0
     - second hits of a lane in one shot
   * - 0x50
     - ``ST_BAD_LANES``
     - RO
     - 0
     - hits with a lane of ``GROUP`` or more
   * - 0x54
     - ``ST_GROUPS``
     - RO
     - 0
     - groups sealed and sent (discard groups not counted)
   * - 0x58
     - ``ST_PIXELS``
     - RO
     - 0
     - pixels sent
   * - 0x5C
     - ``ST_ECHOES``
     - RO
     - 0
     - beats sent with valid set
   * - 0x60
     - ``ST_EVICTED``
     - RO
     - 0
     - candidates lost to the echo list limit in groups that were sent
   * - 0x64
     - ``ST_PILEUP``
     - RO
     - 0
     - beats sent with pile-up set
   * - 0x80 to 0x98
     - ``ERR_SHORT_LINE``, ``ERR_LONG_LINE``, ``ERR_TRUNCATED``,
       ``ERR_LONG_FRAME``, ``ERR_SHOTS``, ``ERR_OVERFLOW``, ``ABORT_DISABLE``
     - CLR
     - 0
     - 15:0 events of causes 1 to 7, one register each, saturating

Unlisted offsets are unmapped. Bits outside a register's fields are ignored on
writes and read as zero, and so are ``IRQ_STATUS`` and ``IRQ_ENABLE`` bits of
heads at or above ``NUM_HEADS``. The statistics are 28 bits wide and read as
zero-extended 32-bit values; the largest frame (1024 x 1024 pixels of 255
shots) cannot overflow them. ``ST_HITS`` counts the accepted hits of discard
groups as well, and ``ST_OUT_OF_RANGE``, ``ST_DOUBLE_HITS`` and
``ST_BAD_LANES`` count every judged hit of the frame. ``STATUS`` bit 1 is set
only after an abort, a refused frame start or a long-frame error, until the
next accepted frame start.

Configuration commit
~~~~~~~~~~~~~~~~~~~~

Software writes the shadow registers and then writes ``ARM``. At the head's next
accepted frame start, an armed shadow is copied as a whole into the head's
committed set and ``ARM`` clears. A frame start without ``ARM`` keeps the
committed set. The committed set changes only this way, and an aborted frame
never undoes a commit.

Each group takes a copy of the committed set when it is sealed, and every
later step of that group (scan, echo fields, pacing) uses that copy. A frame's
groups therefore all use the configuration of its own frame start, even when
the next frame commits new values while the last groups of the frame are
still being scanned and sent.

The commit cycle is the check cycle of the frame-start beat, the cycle after
the one in which it is accepted. A write whose access acts in the acceptance
cycle is therefore still part of the commit, and one that acts in the commit
cycle is not. The frame-start beat's own hit is judged with the new
configuration.

Outcomes when requests meet:

* A shadow write in the same cycle as the commit is not part of that commit;
  it stays in the shadow for the next one.
* A write of 1 to ``ARM`` in the same cycle as a commit leaves ``ARM`` set, so
  the shadow commits again at the following frame start.
* A W1C write to ``IRQ_STATUS`` in the same cycle as a new event of that bit
  leaves the bit set.
* A read of a counter or statistic in the cycle it changes returns the old
  value. A clearing write in the cycle of an event leaves the counter at 1.
* Statistics of one frame are published in one cycle. A read sequence that
  spans a publication can mix two frames; software reads ``FRAME_COUNT``
  before and after to detect this.

Statistics and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~

Each frame's statistics (``ST_*``) count the events of that frame alone. They
are published when the output stage has taken the frame's last group, a
discard group for an aborted frame, and the group's beats may still wait in
the output FIFO. The frame-done status bit is then set and ``FRAME_COUNT``
increments. Aborted frames publish too, with ``FRAME_COUNT`` bit 16 set and
their cause.

Frames cut one after another can publish together. A frame that is cut while
the discard group of the frame cut before it still waits for the scan joins
that group, and so does every further cut frame, so the whole run is
published in one cycle. ``FRAME_COUNT`` then advances by the number of frames
in the run, the statistics, the aborted bit and the cause are those of the
run's last frame, and the frame-done bit is set once. The earlier frames of
the run are never shown, while the error counters count each cut when it
happens. For example, six one-beat frames cut right behind a group end, while
the scan still reads that group, publish as one step of 6 in ``FRAME_COUNT``
just after the frame of that group.

``irq_o`` is the OR over bits of ``IRQ_STATUS & IRQ_ENABLE``.

Reset
-----

``rst_ni`` low resets all control state at once, with every head and the
register file. Configuration returns to its reset values, frames in progress
are lost without statistics, and queued hits and beats are discarded. SRAM
contents are not reset, but every histogram word reads as zero until its first
hit after reset.

While the block is in reset, and until the second rising clock edge after
``rst_ni`` rises, ``s_axis_tready_o``, ``m_axis_tvalid_o``, ``pready_o`` and
``irq_o`` are low. In the first cycle after that, an APB access starts
normally, and ``s_axis_tready_o`` rises one cycle later. Each head then waits
for a frame start with ``ENABLE`` set.
