"""Replays a scene's stimulus through the model and fills in what to expect."""

from .build import EGRESS_PAGES, PAGE_RECORDS
from .fields import FRAME_START, LINE_END, PIXEL_END
from .ingress import HeadIngress
from .regs import (BEATS, CTRL, DROP_TOTAL, FRAME_STARTS,
                   IRQ_STATUS, SETTLED, ST_ADMITTED, ST_DROP_GHOST,
                   ST_DROP_PIXEL, STATIC, RegisterFile)
from .questions import SpecQuestion
from .scene import SceneError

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
    """Earliest start and latest end of every access, in epoch cycles."""
    windows = []
    early_end = 0
    late_end = 0
    after_wait = False
    for access in accesses:
        early_start = max(access.cycle, early_end)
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


class EpochRun:
    """One stretch between resets."""

    def __init__(self, scene, epoch, cut=None, vectorized=True):
        self.scene = scene
        self.build = scene.build
        self.epoch = epoch
        self.cut = cut
        self.regs = RegisterFile(self.build)
        self.heads = [HeadIngress(self.build, head, self.regs, vectorized)
                      for head in range(self.build.num_heads)]
        self.cycles = [beat_cycles(beats) for beats in epoch.heads]
        if cut is not None:
            self.cycles = [[c for c in cycles if c < cut]
                           for cycles in self.cycles]
        self.windows = apb_windows(epoch.apb)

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
        kind, head = self.regs.access_kind(write, access.addr)
        if self.cut is not None and window[1] + GUARD_CYCLES >= self.cut:
            raise SceneError(f"access at {access.cycle:x} may still run when "
                             "reset is asserted")
        if kind == SETTLED and window[0] < settle:
            raise SceneError(f"access at {access.cycle:x} to {access.addr:03x}"
                             f" needs cycle {settle:x} or later")
        if kind in (BEATS, FRAME_STARTS):
            heads = [head] if head is not None else range(len(self.heads))
            for h in heads:
                if not self._clear_of(h, window, kind == FRAME_STARTS):
                    raise SceneError(f"access at {access.cycle:x} to "
                                     f"{access.addr:03x} races with beats of "
                                     f"head {h}")
        return kind

    def settle_cycle(self):
        last = max([cycles[-1] for cycles in self.cycles if cycles],
                   default=0)
        longest = max([line_time(beats, cycles) for beats, cycles in
                       zip(self.epoch.heads, self.cycles)], default=0)
        records = sum(len(head.records) for head in self.heads)
        return (last + (self.build.radius + 2) * longest + SETTLE_CYCLES
                + sink_delay(self.scene.sink, records))

    # Accesses
    def _write(self, access):
        where = self.regs.decode(access.addr)
        old = [regs.enable for regs in self.regs.heads]
        err = self.regs.write(access.addr, access.data)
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
        if self.scene.drops and where is not None:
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
            kind, _ = self.regs.access_kind(access.kind == "W", access.addr)
            if late or access.kind == "IRQ" or kind == SETTLED:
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
    if len(scene.epochs) > 2 or (len(scene.epochs) == 2) != bool(scene.reset):
        raise SceneError("a scene has one epoch, or two around its reset")
    heads = scene.build.num_heads
    scene.records = [[] for _ in range(heads)]
    scene.stats = [[] for _ in range(heads)]
    settle = 0
    for number, epoch in enumerate(scene.epochs):
        if len(epoch.heads) != heads:
            raise SceneError("every head needs a beat list")
        cut = scene.reset[0] if scene.reset and number == 0 else None
        run = EpochRun(scene, epoch, cut, vectorized)
        settle = run.run()
        for head, ingress in enumerate(run.heads):
            scene.records[head].append(ingress.records)
            scene.stats[head].append(
                [(aborted, cause, stats.echoes_in, stats.sat_pixels,
                  stats.ghosts_flagged, stats.ghosts_removed,
                  stats.drop_abort)
                 for aborted, cause, stats in ingress.stats])
    return settle
