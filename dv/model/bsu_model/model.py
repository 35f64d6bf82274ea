"""Replays a scene's stimulus through the model and fills in what to expect."""

from .build import EGRESS_PAGES, PAGE_RECORDS, RESERVE_PAGES
from .fields import FRAME_START, LINE_END, PIXEL_END
from .ingress import HeadIngress
from .regs import (BEATS, CTRL, DROP_TOTAL, FRAME_STARTS,
                   IRQ_STATUS, SETTLED, ST_ADMITTED, ST_DROP_GHOST,
                   ST_DROP_PIXEL, STATIC, RegisterFile)
from .questions import SpecQuestion
from .scene import SceneError, resets_of, sink_of

# Register writes are placed at least this far from the beats they could
# race with, on top of the spread of APB timing allowed below.
GUARD_CYCLES = 16

# An access takes three cycles with its wait state. To stay independent of
# the driver, we also allow it eight cycles and a start two cycles late.
ACCESS_CYCLES = 3
ACCESS_CYCLES_SLOW = 8
START_SLACK = 2

# Time for the last frame to publish after its last beat, beyond the flush
# sweeps, when the egress is not throttled.
SETTLE_CYCLES = 1000

DROP_DEPENDENT = (DROP_TOTAL, ST_ADMITTED, ST_DROP_GHOST, ST_DROP_PIXEL)

FOREVER = 1 << 62


def beat_cycles(beats):
    cycles = []
    cycle = -1
    for beat in beats:
        cycle += 1 + beat.gap
        cycles.append(cycle)
    return cycles


def apb_windows(accesses):
    """Earliest start and latest end of every access, in epoch cycles.

    An access placed on a beat starts exactly at its cycle, so whatever runs
    before it must have ended by then.
    """
    windows = []
    early_end = 0
    late_end = 0
    after_wait = False
    for access in accesses:
        early_start = max(access.cycle, early_end)
        if access.anchor is not None:
            if after_wait or late_end >= access.cycle:
                raise SceneError(f"access placed on beat {access.anchor} "
                                 "may find the bus busy")
            early_end = late_end = access.cycle + ACCESS_CYCLES
            windows.append((access.cycle, late_end))
            continue
        if access.kind == "IRQ":
            after_wait = True
            early_end = early_start
            windows.append((early_start, FOREVER))
            continue
        early_end = early_start + ACCESS_CYCLES
        late_start = max(access.cycle, late_end) + START_SLACK
        late_end = late_start + ACCESS_CYCLES_SLOW
        windows.append((early_start, FOREVER if after_wait else late_end))
    return windows


def line_time(beats, cycles):
    """Longest interval between successive line starts."""
    line_starts = []
    new_line = True
    for beat, cycle in zip(beats, cycles):
        if new_line:
            line_starts.append(cycle)
        new_line = beat.tuser & PIXEL_END and beat.tuser & LINE_END
    return max((second - first for first, second in
                zip(line_starts, line_starts[1:])), default=0)


def sink_delay(sink, records):
    words = sink.split()
    if words[0] == "stall":
        return int(words[2]) - int(words[1]) + records
    if words[0] == "random":
        # No more than a full buffer can wait once the last pixel is
        # admitted, because admission drops what does not fit.
        waiting = min(records, EGRESS_PAGES * PAGE_RECORDS)
        return waiting * 100 // max(1, int(words[1]))
    return 0


def place_anchors(epoch):
    """Setup cycle of every access placed on a beat."""
    cycles = [beat_cycles(beats) for beats in epoch.heads]
    for access in epoch.apb:
        if access.anchor is None:
            continue
        head, beat = access.anchor
        if access.kind != "W" or head >= len(cycles) or \
                beat >= len(cycles[head]):
            raise SceneError(f"access placed on beat {access.anchor} that "
                             "the scene does not have")
        if cycles[head][beat] < 1:
            raise SceneError("an access cannot be placed on a beat in cycle 0")
        access.cycle = cycles[head][beat] - 1


class EpochRun:
    """One stretch between resets."""

    def __init__(self, scene, epoch, cut=None, vectorized=True, sink="always"):
        self.scene = scene
        self.build = scene.build
        self.epoch = epoch
        self.cut = cut
        self.sink = sink
        self.regs = RegisterFile(self.build)
        self.heads = [HeadIngress(self.build, head, self.regs, vectorized)
                      for head in range(self.build.num_heads)]
        self.cycles = [beat_cycles(beats) for beats in epoch.heads]
        if cut is not None:
            self.cycles = [[c for c in cycles if c < cut]
                           for cycles in self.cycles]
        place_anchors(epoch)
        self.windows = apb_windows(epoch.apb)
        self.admission = None
        if scene.drops and StalledEgress.covers(self):
            self.admission = StalledEgress(self)

    # Placement checks
    def _clear_of(self, head, window, frame_starts_only):
        low = window[0] - GUARD_CYCLES
        high = window[1] + GUARD_CYCLES
        beats = self.epoch.heads[head]
        for beat, cycle in zip(beats, self.cycles[head]):
            if frame_starts_only and not beat.tuser & FRAME_START:
                continue
            if low <= cycle <= high:
                return False
        return True

    def _check_placement(self, access, window, settle):
        write = access.kind == "W"
        kind, head = self.regs.access_kind(write, access.addr,
                                           access.strobes)
        if self.cut is not None and window[1] + GUARD_CYCLES >= self.cut:
            raise SceneError(f"access at {access.cycle:x} may still run when "
                             "reset is asserted")
        if kind == SETTLED and window[0] < settle:
            raise SceneError(f"access at {access.cycle:x} to {access.addr:03x}"
                             f" needs cycle {settle:x} or later")
        if kind in (BEATS, FRAME_STARTS) and access.anchor is None:
            heads = [head] if head is not None else range(len(self.heads))
            for h in heads:
                if not self._clear_of(h, window, kind == FRAME_STARTS):
                    raise SceneError(f"access at {access.cycle:x} to "
                                     f"{access.addr:03x} races with beats of "
                                     f"head {h}")
        return kind

    def drained_cycle(self):
        """Cycle by which every frame has passed admission, egress aside."""
        last = max([cycles[-1] for cycles in self.cycles if cycles],
                   default=0)
        longest = max([line_time(beats, cycles) for beats, cycles in
                       zip(self.epoch.heads, self.cycles)], default=0)
        return last + (self.build.radius + 2) * longest + SETTLE_CYCLES

    def settle_cycle(self):
        records = sum(len(head.records) for head in self.heads)
        return self.drained_cycle() + sink_delay(self.sink, records)

    # Accesses
    def _write(self, access):
        where = self.regs.decode(access.addr)
        old = [regs.enable for regs in self.regs.heads]
        err = self.regs.write(access.addr, access.data, access.strobes)
        if where is not None and where[0] is not None and where[1] == CTRL:
            head = where[0]
            self.heads[head].enable_written(old[head],
                                            self.regs.heads[head].enable)
        self._set_err(access, err)

    def _set_err(self, access, err):
        if access.err is None:
            access.err = err
        elif access.err != err:
            raise SceneError(f"access at {access.cycle:x} to "
                             f"{access.addr:03x} gives pslverr {err}, scene "
                             f"says {access.err}")

    def _read(self, access):
        where = self.regs.decode(access.addr)
        if self.scene.drops and self.admission is None and where is not None:
            head, offset = where
            dropping = [h for h in range(self.build.num_heads)
                        if h not in self.scene.lossless_heads]
            drop_bits = sum(1 << (8 + h) for h in dropping)
            if (offset in DROP_DEPENDENT and head in dropping) or (
                    head is None and offset == IRQ_STATUS
                    and access.mask & drop_bits):
                raise SceneError("read of a drop count in a scene with drops")
        data, err = self.regs.read(access.addr)
        self._set_err(access, err)
        if access.data is None:
            access.data = data & access.mask
        elif (access.data ^ data) & access.mask:
            raise SceneError(f"read at {access.cycle:x} of {access.addr:03x} "
                             f"expects {access.data:08x}, model has "
                             f"{data:08x}")

    def _access(self, access, dropped):
        try:
            if access.kind == "W":
                self._write(access)
            elif access.kind == "R":
                self._read(access)
        except SpecQuestion:
            if not access.optional:
                raise
            dropped.append(access)

    def run(self):
        # Accesses go in among the beats at their earliest cycle, which the
        # placement checks make safe. From the first IRQ wait or settled read
        # on, APB timing is open, so the rest run in order after the beats.
        events = []
        for head, (beats, cycles) in enumerate(zip(self.epoch.heads,
                                                   self.cycles)):
            for beat, cycle in zip(beats, cycles):
                events.append((cycle, 1, head, beat))
        late = []
        for number, (access, window) in enumerate(zip(self.epoch.apb,
                                                      self.windows)):
            kind, _ = self.regs.access_kind(access.kind == "W", access.addr,
                                            access.strobes)
            if access.anchor is not None:
                # Acts at the end of the beat's cycle. A frame start commits
                # one cycle after it is accepted, so the write goes first.
                events.append((access.cycle + 1, 0, number, access))
            elif late or access.kind == "IRQ" or kind == SETTLED:
                late.append((access, window))
            else:
                events.append((window[0], 0, number, access))
        events.sort(key=lambda event: event[:3])

        dropped = []
        for cycle, order, index, item in events:
            if order == 1:
                self.heads[index].beat(item.tdata, item.tuser, cycle)
            else:
                self._check_placement(item, self.windows[index], 0)
                self._access(item, dropped)
        if self.cut is not None:
            for head in self.heads:
                head.flush_unfinished()

        settle = self.settle_cycle()
        last_beat = max([cycles[-1] for cycles in self.cycles if cycles],
                        default=-1)
        for access, window in late:
            if access.kind == "IRQ":
                if not self.regs.irq():
                    raise SceneError(f"IRQ wait at {access.cycle:x} would "
                                     "never end")
                continue
            kind = self._check_placement(access, window, settle)
            if kind != STATIC and window[0] <= last_beat + GUARD_CYCLES:
                raise SceneError(f"access at {access.cycle:x} comes after an "
                                 "IRQ wait or settled read but before the "
                                 "last beat")
            self._access(access, dropped)
        self.epoch.apb = [a for a in self.epoch.apb
                          if all(a is not d for d in dropped)]
        return settle


def run_scene(scene, vectorized=True):
    """Fill in expected records, statistics, reads and pslverr of a scene.

    Returns the settle cycle of the last epoch, from which a watchdog can be
    chosen.
    """
    resets = resets_of(scene)
    if len(scene.epochs) != len(resets) + 1:
        raise SceneError("a scene has one epoch more than it has resets")
    if isinstance(scene.sink, list) and len(scene.sink) != len(scene.epochs):
        raise SceneError("a scene with a ready pattern per epoch needs one "
                         "for every epoch")
    heads = scene.build.num_heads
    scene.records = [[] for _ in range(heads)]
    scene.stats = [[] for _ in range(heads)]
    settle = 0
    for number, epoch in enumerate(scene.epochs):
        if len(epoch.heads) != heads:
            raise SceneError("every head needs a beat list")
        cut = resets[number][0] if number < len(resets) else None
        run = EpochRun(scene, epoch, cut, vectorized, sink_of(scene, number))
        settle = run.run()
        for head, ingress in enumerate(run.heads):
            scene.records[head].append(ingress.records)
            scene.stats[head].append(
                [(aborted, cause, stats.echoes_in, stats.sat_pixels,
                  stats.ghosts_flagged, stats.ghosts_removed,
                  stats.drop_abort)
                 for aborted, cause, stats in ingress.stats])
    return settle


class StalledEgress:
    """Admission while the egress takes nothing at all, which makes drops exact.

    Nothing leaves the buffer, so each head's room follows from the records
    it admitted so far. Heads that meet on the last free pool page would
    depend on timing, which the model refuses.
    """

    @staticmethod
    def covers(run):
        """True when the stall spans the whole epoch's admission."""
        words = run.sink.split()
        if words[0] != "stall" or run.cut is not None:
            return False
        first = min([cycles[0] for cycles in run.cycles if cycles],
                    default=0)
        return int(words[1]) <= first and \
            int(words[2]) >= run.drained_cycle()

    def __init__(self, run):
        self.run = run
        self.held = [0] * run.build.num_heads
        for head in run.heads:
            head.admission = self

    def _pool_pages(self, head):
        return max(0, -(-self.held[head] // PAGE_RECORDS) - RESERVE_PAGES)

    def _may_take_page(self, head):
        pages = -(-self.held[head] // PAGE_RECORDS)
        if pages < RESERVE_PAGES:
            return True
        share = self.run.regs.heads[head].pool_share
        if pages >= RESERVE_PAGES + share:
            return False
        in_use = sum(self._pool_pages(h) for h in range(len(self.held)))
        if in_use < self.run.build.pool_pages:
            return True
        if any(self._pool_pages(h) for h in range(len(self.held))
               if h != head):
            raise SpecQuestion("two heads compete for the last pool page")
        return False

    def admit(self, head, records):
        """(admitted, ghost records dropped, pixel records dropped)."""
        admitted = drop_ghost = drop_pixel = 0
        pixel = []
        for word in records:
            pixel.append(word)
            if not word >> 63:
                continue
            pages = -(-self.held[head] // PAGE_RECORDS)
            room = pages * PAGE_RECORDS - self.held[head]
            if self._may_take_page(head):
                room += PAGE_RECORDS
            plain = sum(1 for rec in pixel if not rec >> 30 & 1)
            if len(pixel) <= room:
                written = len(pixel)
            elif plain <= room:
                written = plain
                drop_ghost += len(pixel) - plain
            else:
                written = 0
                drop_pixel += len(pixel)
            self.held[head] += written
            admitted += written
            pixel = []
        return admitted, drop_ghost, drop_pixel
