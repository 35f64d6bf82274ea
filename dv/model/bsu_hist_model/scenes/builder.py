"""Beat streams, register set-up and the physics of photon arrivals."""

import numpy as np

from ..config import Config
from ..fifo import LATENCY_MARGIN, Sink, group_interval, latency_bound
from ..ingress import FRAME_START, GROUP_END, LINE_END, SHOT_END
from ..model import run_scene
from ..regs import (ARM, CTRL, FRAME_COUNT, IRQ_ENABLE, IRQ_STATUS,
                    STATISTICS, STATUS, head_address)
from ..scene import Access, Beat, Epoch, HistScene

HIT = 1 << 19

# Cycles between register accesses, enough for the slowest APB timing
ACCESS_SPACING = 12

# Kept between the set-up writes and the first beat of a head
SETUP_GUARD = 40


def hit_word(lane, timestamp):
    return HIT | (lane & 0x1F) << 14 | (timestamp & 0x3FFF)


class Stream:
    """Beats of one head, placed at absolute cycles."""

    def __init__(self):
        self.beats = []
        self.cycles = []
        self.last = -1
        self.floor = 0

    @property
    def next_cycle(self):
        return max(self.last + 1, self.floor)

    def add(self, tdata, tuser, gap=0):
        cycle = self.next_cycle + gap
        self.beats.append(Beat(cycle - self.last - 1, tdata, tuser))
        self.cycles.append(cycle)
        self.last = cycle
        return len(self.beats) - 1

    def wait(self, cycles):
        self.floor = self.next_cycle + cycles

    def wait_until(self, cycle):
        self.floor = max(self.floor, cycle)


class Apb:
    """Register accesses of one epoch, in order."""

    def __init__(self):
        self.accesses = []
        self.next = 0

    def _take(self, cycle):
        cycle = max(cycle if cycle is not None else 0, self.next)
        self.next = cycle + ACCESS_SPACING
        return cycle

    def write(self, addr, data, cycle=None, err=None, strobes=0xF):
        access = Access("W", self._take(cycle), addr, data, err=err,
                        strobes=strobes)
        self.accesses.append(access)
        return access

    def write_on(self, head, beat, addr, data, err=None):
        """Write acting in the cycle in which that beat is accepted."""
        access = Access("W", 0, addr, data, err=err, anchor=(head, beat))
        self.accesses.append(access)
        return access

    def wait_irq(self):
        access = Access("IRQ", self._take(None))
        self.accesses.append(access)
        return access

    def read(self, addr, cycle=None, mask=0xFFFFFFFF, data=None):
        access = Access("R", self._take(cycle), addr, data, mask)
        self.accesses.append(access)
        return access

    def setup(self, head, config, enable=True, cycle=None):
        """Shadow words, ARM and ENABLE; returns the cycle after the last."""
        for offset, word in config.words().items():
            self.write(head_address(head, offset), word, cycle)
            cycle = None
        self.write(head_address(head, ARM), 1)
        if enable:
            self.write(head_address(head, CTRL), 1)
        return self.next + SETUP_GUARD


def group_beats(stream, shots, frame_start=False, line_end=False,
                start=None, hold_after_first=False):
    """Append one group: shots are lists of (lane, timestamp) or raw words.

    Every shot ends on its last beat. A shot without a detection sends one
    marker beat. The frame-start marker goes on the group's first beat, or
    on a beat of its own when the group would otherwise have one beat.
    Returns the index of the group-end beat.
    """
    words = []
    for hits in shots:
        shot = [hit if isinstance(hit, int) else hit_word(*hit)
                for hit in hits] or [0]
        for index, word in enumerate(shot):
            tuser = SHOT_END if index == len(shot) - 1 else 0
            words.append([word, tuser])
    words[-1][1] |= GROUP_END | (LINE_END if line_end else 0)
    if frame_start:
        if len(words) == 1:
            words.insert(0, [0, 0])
        words[0][1] |= FRAME_START
    gap = 0 if start is None else max(0, start - stream.next_cycle)
    hold = 1 if hold_after_first and len(words) > 1 else 0
    for number, (word, tuser) in enumerate(words):
        stream.add(word, tuser, gap if number == hold else 0)
    return len(stream.beats) - 1


def group_length(shots):
    return sum(max(1, len(hits)) for hits in shots)


class Physics:
    """First-photon arrivals of a group of pixels.

    rates[lane, bin] is the mean number of photons per shot in a bin of the
    time gate. Each shot draws the first arrival per lane from the Poisson
    process, so bright bins shadow the ones behind them (pile-up).
    """

    def __init__(self, rng, build, config, gate_bins=None):
        self.rng = rng
        self.build = build
        self.shift = config.bin_shift
        limit = (1 << 14) >> self.shift
        self.gate = min(limit, gate_bins or build.bins)

    def flat(self, level):
        return np.full((self.build.group, self.gate), float(level))

    def add_pulse(self, rates, lane, position, photons, sigma=0.8):
        bins = np.arange(self.gate)
        shape = np.exp(-0.5 * ((bins - position) / sigma) ** 2)
        rates[lane] += photons * shape / shape.sum()

    def shoot(self, rates, shots):
        """Per shot, the (lane, timestamp) of each first photon, in order."""
        hazard = np.cumsum(rates, axis=1)
        draws = self.rng.exponential(size=(shots, rates.shape[0]))
        result = []
        for shot in range(shots):
            hits = []
            for lane in range(rates.shape[0]):
                first = int(np.searchsorted(hazard[lane], draws[shot, lane],
                                            side="right"))
                if first < self.gate:
                    fine = int(self.rng.integers(0, 1 << self.shift))
                    hits.append((lane, (first << self.shift) + fine))
            hits.sort(key=lambda hit: hit[1])
            result.append(hits)
        return result


class SceneBuilder:
    """Streams, register set-up and reads of a scene, epoch by epoch."""

    def __init__(self, name, build, seed=1):
        self.name = name
        self.build = build
        self.rng = np.random.default_rng(seed)
        self.epochs = []
        self.resets = []
        self.sinks = [[] for _ in range(build.num_heads)]
        self.latency = False
        self.idle_groups = False
        # IRQ_ENABLE bits for an interrupt wait before the final reads
        self.irq_bits = 0
        # (epoch, head, frame) of frames that no poll can read
        self.unpolled = []
        self.new_epoch()

    def new_epoch(self, sink="always"):
        self.streams = [Stream() for _ in range(self.build.num_heads)]
        self.apb = Apb()
        self.epochs.append((self.streams, self.apb))
        for head in range(self.build.num_heads):
            self.sinks[head].append(sink if isinstance(sink, str)
                                    else sink[head])
        self.configs = [Config.reset(self.build)
                        for _ in range(self.build.num_heads)]
        self.group_ends = [None] * self.build.num_heads
        self.enabled = [False] * self.build.num_heads
        self.last_interval = [0] * self.build.num_heads
        self.last_latency = [0] * self.build.num_heads

    def reset(self, cycle, length=4, sink="always"):
        self.resets.append((cycle, length))
        self.new_epoch(sink)

    def setup(self, head, config, enable=True, cycle=None):
        """Program and arm a head clear of its beats; returns the first
        cycle at which its next frame may start."""
        stream = self.streams[head]
        if stream.beats:
            earliest = stream.last + SETUP_GUARD
            cycle = earliest if cycle is None else max(cycle, earliest)
        self.configs[head] = config
        start = self.apb.setup(head, config, enable and not self.enabled[head],
                               cycle)
        self.enabled[head] = self.enabled[head] or enable
        stream.wait_until(start)
        return start

    def arm_during(self, head, config, cycle):
        """Shadow words and ARM while a frame streams, off frame starts."""
        self.configs[head] = config
        return self.apb.setup(head, config, False, cycle)

    def spaced_start(self, head, shots, config=None, extra=0):
        """Cycle for a group's first beat so that the rate rule holds."""
        stream = self.streams[head]
        config = config or self.configs[head]
        start = stream.next_cycle
        if self.group_ends[head] is not None:
            interval = self._interval(head, config) + extra
            end = start + group_length(shots) - 1
            start += max(0, self.group_ends[head] + interval - end)
        return start

    def _interval(self, head, config):
        """Group-end spacing that keeps the model certain of the room."""
        sink = Sink.parse(self.sinks[head][-1])
        if sink.kind != "always":
            return max(sink.finish(0, self.build, config),
                       self.last_interval[head])
        return max(group_interval(self.build, config),
                   self.last_interval[head])

    def idle_extra(self, head):
        """Spacing that lets every group find the pipeline idle."""
        config = self.configs[head]
        return max(0, latency_bound(self.build, config) + LATENCY_MARGIN + 16
                   - group_interval(self.build, config))

    def quiet(self, head):
        """Wait until every group of the head is certainly done.

        A frame start that truncates a frame needs room for the old frame's
        abort seal as well, which only a quiet pipeline makes certain.
        """
        config = self.configs[head]
        latency = max(latency_bound(self.build, config),
                      self.last_latency[head]) + LATENCY_MARGIN
        self.streams[head].wait(2 * latency)

    def after_abort(self, head):
        """Keep the next group end clear of the queue an abort seal makes."""
        config = self.configs[head]
        latency = max(latency_bound(self.build, config),
                      self.last_latency[head]) + LATENCY_MARGIN
        spacing = 2 * latency + max(group_interval(self.build, config),
                                    self.last_interval[head])
        self.last_interval[head] = spacing
        stream = self.streams[head]
        self.group_ends[head] = stream.last
        stream.wait_until(stream.last + spacing)

    def group(self, head, shots, frame_start=False, line_end=False,
              start=None, spaced=True, extra=0, hold_after_first=False):
        """Append a group; hold_after_first waits after its first beat
        instead of before it, so a frame start follows at once."""
        stream = self.streams[head]
        if self.idle_groups:
            extra += self.idle_extra(head)
        if start is None and spaced:
            start = self.spaced_start(head, shots, extra=extra)
        index = group_beats(stream, shots, frame_start, line_end, start,
                            hold_after_first)
        self.group_ends[head] = stream.last
        sink = Sink.parse(self.sinks[head][-1])
        config = self.configs[head]
        self.last_interval[head] = (
            group_interval(self.build, config) if sink.kind == "always"
            else sink.finish(0, self.build, config))
        self.last_latency[head] = latency_bound(self.build, config)
        return index

    def frame(self, head, pixels_of, shots, config=None, spaced=True,
              extra=0):
        """A whole frame; pixels_of(row, group) gives the shots of a group."""
        config = config or self.configs[head]
        groups = config.cols // self.build.group
        for row in range(config.rows):
            for number in range(groups):
                self.group(head, pixels_of(row, number),
                           frame_start=row == 0 and number == 0,
                           line_end=number == groups - 1, spaced=spaced,
                           extra=extra)

    def idle(self, head, cycles):
        self.streams[head].wait(cycles)

    def unpolled_frame(self, head, frame):
        """Frame of the current epoch that the next frame follows too
        closely to be polled."""
        self.unpolled.append((len(self.epochs) - 1, head, frame))

    def scene(self, reads=True):
        epochs = [Epoch([stream.beats for stream in streams], apb.accesses)
                  for streams, apb in self.epochs]
        scene = HistScene(self.name, self.build, epochs,
                          sinks=[list(s) for s in self.sinks],
                          resets=list(self.resets), latency=self.latency,
                          unpolled=list(self.unpolled))
        run_scene(scene)
        if reads:
            self._final_reads(scene)
        return scene

    def _final_reads(self, scene):
        """Status and frame counts once the last epoch has settled."""
        apb = self.epochs[-1][1]
        cycle = max(apb.next, scene.settle + 16)
        if self.irq_bits:
            apb.write(IRQ_ENABLE, self.irq_bits, cycle)
            apb.wait_irq()
            apb.read(IRQ_STATUS)
            apb.write(IRQ_STATUS, self.irq_bits)
            cycle = None
        apb.read(IRQ_STATUS, cycle)
        for head in range(self.build.num_heads):
            apb.read(head_address(head, STATUS))
            apb.read(head_address(head, FRAME_COUNT))
        for offset in STATISTICS:
            apb.read(head_address(0, offset))
        scene.epochs[-1].apb = apb.accesses
        scene.watchdog = 0
        run_scene(scene)


def surface_rates(rng, physics, build, ambient=0.002, photons=0.4,
                  positions=None, lanes=None):
    """Ambient light and one surface per lit lane at a random range."""
    rates = physics.flat(ambient)
    for lane in lanes if lanes is not None else range(build.group):
        position = (positions[lane] if positions is not None
                    else rng.uniform(40, physics.gate - 20))
        physics.add_pulse(rates, lane, position, photons)
    return rates


def plain_shots(rng, physics, build, shots=24, **kwargs):
    return physics.shoot(surface_rates(rng, physics, build, **kwargs), shots)
