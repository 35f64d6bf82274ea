"""Replays a scene's stimulus through the model and fills in what to expect."""

from bsu_model.model import (GUARD_CYCLES, apb_windows, beat_cycles,
                             place_anchors)

from .fifo import STALL_GROUPS, Sink, latency_bound
from .ingress import FRAME_START, HeadIngress
from .output import head_output
from .regs import (BEATS, CTRL, FRAME_STARTS, SETTLED, STATIC,
                   RegisterFile)
from .scene import SceneError

# Beyond the last group's bound, for the testbench's watchdog
WATCHDOG_SLACK = 5000

FOREVER = 1 << 62


class EpochRun:
    """One stretch of a scene between resets."""

    def __init__(self, scene, number, cut=None):
        self.scene = scene
        self.build = scene.build
        self.epoch = scene.epochs[number]
        self.cut = cut
        self.regs = RegisterFile(self.build)
        self.sinks = [Sink.parse(scene.sink(head, number))
                      for head in range(self.build.num_heads)]
        self.cycles = [beat_cycles(beats) for beats in self.epoch.heads]
        if cut is not None:
            self.cycles = [[c for c in cycles if c < cut]
                           for cycles in self.cycles]
        self.heads = [HeadIngress(self.build, head, self.regs, sink, cut)
                      for head, sink in enumerate(self.sinks)]
        place_anchors(self.epoch)
        self.windows = apb_windows(self.epoch.apb)
        # Spans of disable aborts whose write is not placed on a beat
        self.loose_events = [[] for _ in range(self.build.num_heads)]
        self.last_beat = max([cycles[-1] for cycles in self.cycles if cycles],
                             default=-1)

    # Placement
    def _clear_of_beats(self, head, low, high, frame_starts_only,
                        counters=True):
        for beat, cycle in zip(self.epoch.heads[head], self.cycles[head]):
            if frame_starts_only and not beat.tuser & FRAME_START:
                continue
            if low <= cycle <= high:
                return False
        spans = self.loose_events[head] + self.heads[head].loose
        return not counters or all(last < low or first > high
                                   for first, last in spans)

    def _kind(self, access):
        write = access.kind == "W"
        bits = (access.data if write else access.mask) or 0
        return self.regs.access_kind(write, access.addr, access.strobes, bits)

    def _check_placement(self, access, window):
        kind, head = self._kind(access)
        if self.cut is not None and window[1] + GUARD_CYCLES >= self.cut:
            raise SceneError(f"access at {access.cycle:x} may still run when "
                             "reset is asserted")
        if kind in (BEATS, FRAME_STARTS) and access.anchor is None:
            heads = [head] if head is not None else range(self.build.num_heads)
            low = window[0] - GUARD_CYCLES
            high = window[1] + GUARD_CYCLES
            counters = self.regs.decode(access.addr)[1] != CTRL
            for h in heads:
                if not self._clear_of_beats(h, low, high,
                                            kind == FRAME_STARTS, counters):
                    raise SceneError(f"access at {access.cycle:x} to "
                                     f"{access.addr:03x} races with beats of "
                                     f"head {h}")
        return kind

    # Accesses
    def _set_err(self, access, err):
        if access.err is None:
            access.err = err
        elif access.err != err:
            raise SceneError(f"access at {access.cycle:x} to {access.addr:03x}"
                             f" gives pslverr {err}, scene says {access.err}")

    def _write(self, access, act, window):
        where = self.regs.decode(access.addr)
        old = [regs.enable for regs in self.regs.heads]
        self.regs.advance(act)
        self._set_err(access, self.regs.write(access.addr, access.data,
                                              access.strobes))
        if where is None or where[0] is None or where[1] != CTRL:
            return
        head = where[0]
        if old[head] and not self.regs.heads[head].enable:
            self.heads[head].disabled(act + 1)
            if access.anchor is None:
                self.loose_events[head].append((window[0] + 1, window[1] + 2))

    def _read(self, access, act):
        self.regs.advance(act)
        data, err = self.regs.read(access.addr)
        self._set_err(access, err)
        if access.data is None:
            access.data = data & access.mask
        elif (access.data ^ data) & access.mask:
            raise SceneError(f"read at {access.cycle:x} of {access.addr:03x} "
                             f"expects {access.data:08x}, model has "
                             f"{data:08x}")

    def _access(self, access, act, window):
        if access.kind == "W":
            self._write(access, act, window)
        elif access.kind == "R":
            self._read(access, act)

    def run(self):
        # A write acting in cycle a is seen from a + 1, ahead of the beats
        # checked in that cycle. A beat transferred in t is checked in t + 1.
        events = []
        for head, (beats, cycles) in enumerate(zip(self.epoch.heads,
                                                   self.cycles)):
            for beat, cycle in zip(beats, cycles):
                events.append((cycle + 1, 1, head, beat))
        late = []
        for index, (access, window) in enumerate(zip(self.epoch.apb,
                                                     self.windows)):
            kind, _ = self._kind(access) if access.kind != "IRQ" else ("", 0)
            if access.anchor is not None:
                act = access.cycle + 1
            else:
                act = window[0] + 1
            if access.anchor is not None and kind == SETTLED:
                raise SceneError("a write placed on a beat cannot depend on "
                                 "the output stage")
            if late or access.kind == "IRQ" or kind == SETTLED:
                late.append((access, window, act))
            else:
                events.append((act + 1, 0, index, (access, window, act)))
        events.sort(key=lambda event: event[:3])

        for cycle, order, index, item in events:
            if order == 1:
                self.heads[index].beat(item.tdata, item.tuser, cycle)
            else:
                access, window, act = item
                self._check_placement(access, window)
                self._access(access, act, window)

        for head in self.heads:
            self._check_band(head)
        self.outputs = []
        for head in self.heads:
            beats, lines = head_output(self.build, head.groups)
            self.outputs.append((beats, lines))
        self.regs.settle()
        for head, (_, lines) in zip(self.heads, self.outputs):
            for line in lines:
                self.regs.publish(head.head, line[0], line[1], line[2:])

        settle = self.settle_cycle()
        for access, window, act in late:
            if access.kind == "IRQ":
                if not self.regs.irq():
                    raise SceneError(f"IRQ wait at {access.cycle:x} would "
                                     "never end")
                continue
            kind = self._check_placement(access, window)
            if kind != STATIC and window[0] < settle:
                raise SceneError(f"access at {access.cycle:x} to "
                                 f"{access.addr:03x} needs cycle {settle:x} "
                                 "or later")
            self._access(access, FOREVER, window)
        return settle

    def _check_band(self, head):
        """The frame that may have overflowed must not publish before reset.

        Its discard group is scanned for BINS cycles before the output
        stage can take it, and with the output stalled it waits behind more
        groups than the pipeline holds.
        """
        if head.band is None:
            return
        if self.cut <= head.band + self.build.bins:
            return
        discard = len(head.groups) - 1
        if head.sink.stalled_through(-3, self.cut) and \
                discard >= STALL_GROUPS:
            return
        raise SceneError(f"head {head.head}: the frame that may have "
                         f"overflowed from cycle {head.band} on may publish "
                         "before the reset")

    def settle_cycle(self):
        done = [head.fifo.groups[-1].done_high for head in self.heads
                if head.fifo.groups]
        return max(done + [self.last_beat + GUARD_CYCLES + 2])

    def latency_limit(self):
        """Latency bound of the epoch, or None when a group may find work."""
        limit = 0
        for head, sink in zip(self.heads, self.sinks):
            previous = None
            for group, timing in zip(head.groups, head.fifo.groups):
                if not group.discard:
                    if sink.kind != "always" or (
                            previous is not None
                            and previous.done_high > group.end_cycle):
                        return None
                    limit = max(limit, latency_bound(self.build, group.config))
                previous = timing
        return limit


def run_scene(scene):
    """Fill in the expected beats, statistics, counters and reads."""
    if len(scene.epochs) != len(scene.resets) + 1:
        raise SceneError("a scene has one epoch more than it has resets")
    heads = scene.build.num_heads
    scene.expect = [[] for _ in range(heads)]
    scene.stats = [[] for _ in range(heads)]
    scene.bands = []
    total = 0
    limit = 0
    for number, epoch in enumerate(scene.epochs):
        if len(epoch.heads) != heads:
            raise SceneError("every head needs a beat list")
        cut = scene.resets[number][0] if number < len(scene.resets) else None
        run = EpochRun(scene, number, cut)
        settle = run.run()
        for head, (beats, lines) in enumerate(run.outputs):
            scene.expect[head].append(beats)
            scene.stats[head].append(lines)
            if run.heads[head].band is not None:
                scene.bands.append((number, head, run.heads[head].band))
        if scene.latency:
            epoch_limit = run.latency_limit()
            if epoch_limit is None:
                raise SceneError("latency is checked but a group may find "
                                 "the scan or output stage busy")
            limit = max(limit, epoch_limit)
        total += (cut + scene.resets[number][1]) if cut is not None else settle
    scene.errors = [tuple(regs.errors) for regs in run.regs.heads]
    scene.latency_limit = limit
    scene.settle = settle
    if not scene.watchdog:
        scene.watchdog = total + WATCHDOG_SLACK
    return scene
