"""Bounds on the fill of a head's hit and descriptor FIFOs.

The model does not follow the accumulator, scan and output stage cycle by
cycle. For every entry it keeps the earliest cycle in which it can leave the
hit FIFO, which follows from each bank being streamed for BINS cycles before
it is freed. The latest cycle is only known once the entry's group is done,
which the latency bound of the specification gives. While a head keeps to
the group-interval rule with its sink always ready, the specification
guarantees room, and the bounds are not needed.
"""

from bisect import bisect_left
from dataclasses import dataclass

from .build import DESC_FIFO_DEPTH, HIT_FIFO_DEPTH

# Added to the latency bound of a group
LATENCY_MARGIN = 32

# Places that a beat needing an entry must find free in each FIFO
NEEDED_FREE = 2

# With its output stalled, the pipeline behind the FIFOs holds fewer groups
# than this. The engine holds a handful; the margin keeps the model clear of
# the exact depth, which the specification does not give.
STALL_GROUPS = 16

NEVER = 1 << 62

# Entries of a group that may precede the end of the group before it
EARLY_ENTRIES = 8


class Uncertain(Exception):
    """The fill bounds do not decide whether a beat finds room."""


def scan_term(build, config):
    return build.bins + config.window + build.group * config.echo_limit + 32


def send_term(build, config):
    return build.group * max(config.pixel_gap, config.echo_limit)


def group_interval(build, config):
    """Smallest group-end spacing at which a head keeps up."""
    return max(scan_term(build, config), send_term(build, config))


def latency_bound(build, config):
    """Last beat of every pixel after the group end, from an idle pipeline."""
    return (build.bins + config.window
            + build.group * max(config.pixel_gap, config.echo_limit) + 64)


@dataclass
class Sink:
    kind: str = "always"
    first: int = 0
    last: int = 0
    percent: int = 100

    @staticmethod
    def parse(text):
        words = text.split()
        if words[0] == "always":
            return Sink()
        if words[0] == "stall":
            return Sink("stall", int(words[1]), int(words[2]))
        if words[0] == "random":
            return Sink("random", percent=int(words[1]))
        raise ValueError(f"unknown ready pattern {text!r}")

    def finish(self, start, build, config):
        """Latest cycle by which a group started at start is sent."""
        if self.kind == "random":
            # A random sink has no hard bound; we allow three times its mean.
            beat_cycles = -(-100 * config.echo_limit // max(1, self.percent))
            return (start + build.bins + config.window + 96
                    + 3 * build.group * max(config.pixel_gap, beat_cycles))
        length = latency_bound(build, config) + LATENCY_MARGIN
        if self.kind == "stall" and start <= self.last and \
                start + length >= self.first:
            start = max(start, self.last + 1)
        return start + length

    def stalled_through(self, first, last):
        return self.kind == "stall" and self.first <= first and \
            self.last >= last


@dataclass
class GroupTiming:
    seal_push: int
    seal_low: int
    freed_low: int
    done_high: int
    in_rule: bool
    interval: int
    config: object
    # Abort seal of a truncation, which is no group end for the rule
    truncated: bool = False


class FifoBounds:
    def __init__(self, build, sink):
        self.build = build
        self.sink = sink
        self.push = []
        self.low = []
        self.seal = []
        self.group = []
        self.groups = []
        # Seals among the first i entries, and entries of groups certainly done
        self.seals = [0]
        self.gone = 0
        self.avail_low = 0
        # Entries of the open group pushed before the group before it is done
        self.open_early = 0
        self.first_cycle = None

    # Room
    def guaranteed(self, cycle, config, group_end):
        """True when the rate rule has held so far.

        The engine's state at a beat depends only on what came before, and a
        beat that is not a group end can always be followed by one that keeps
        the rule. So the guarantee of the specification covers every beat up
        to the first group end that breaks the rule. The rule counts group
        ends only, so a frame start that truncates a frame is covered as well,
        and the next group end is spaced from the group end before the cut.
        """
        if self.sink.kind != "always":
            return False
        latest = self.groups[-1] if self.groups else None
        if latest is None or self._idle_start(latest.done_high, cycle):
            return True
        if not latest.in_rule:
            return False
        previous = self._last_end()
        if previous is None or not group_end:
            return True
        return cycle - previous.seal_push >= max(
            group_interval(self.build, config), previous.interval)

    def _last_end(self):
        """Latest seal that counts as a group end for the rule."""
        for timing in reversed(self.groups):
            if not timing.truncated:
                return timing
        return None

    def _idle_start(self, done, cycle):
        """True when the open group found every earlier group done.

        A few entries of the group may come before that, as the hit of a
        frame-start beat that truncates a frame does. They wait in the FIFO
        as if the head had sent them just before.
        """
        return cycle >= done and self.open_early <= EARLY_ENTRIES

    def _fill(self, cycle):
        sealed = len(self.groups)
        while self.gone < len(self.group):
            group = self.group[self.gone]
            if group >= sealed or self.groups[group].done_high >= cycle:
                break
            self.gone += 1
        total = len(self.group)
        most_hits = total - self.gone
        most_desc = self.seals[total] - self.seals[self.gone]
        start = bisect_left(self.low, cycle)
        least_hits = total - start
        least_desc = self.seals[total] - self.seals[start]
        return most_hits, least_hits, most_desc, least_desc

    def room(self, cycle, descriptor, config, extra=0, group_end=False):
        """True or False when certain, else Uncertain.

        extra counts an abort seal of the same cycle not pushed yet.
        """
        if self.guaranteed(cycle, config, group_end):
            return True
        most_hits, least_hits, most_desc, least_desc = (
            value + extra for value in self._fill(cycle))
        hit_limit = HIT_FIFO_DEPTH - NEEDED_FREE
        desc_limit = DESC_FIFO_DEPTH - NEEDED_FREE
        if most_hits <= hit_limit and (not descriptor
                                       or most_desc <= desc_limit):
            return True
        if least_hits > hit_limit or (descriptor and least_desc > desc_limit):
            return False
        raise Uncertain(f"hit FIFO holds {least_hits} to "
                        f"{min(most_hits, HIT_FIFO_DEPTH)} entries and "
                        f"descriptor FIFO {least_desc} to "
                        f"{min(most_desc, DESC_FIFO_DEPTH)}")

    # Entries
    def add(self, cycle, seal, config=None, truncated=False):
        """Push one entry in cycle; config is the group's copy for a seal."""
        if self.first_cycle is None:
            self.first_cycle = cycle
        if self.groups and cycle < self.groups[-1].done_high:
            self.open_early += 1
        last_low = self.low[-1] if self.low else -1
        low = max(cycle + 1, last_low + 1, self.avail_low)
        index = len(self.groups)
        if self.sink.kind == "stall" and index >= STALL_GROUPS and \
                self.sink.stalled_through(-3, self.first_cycle):
            low = max(low, self.sink.last + 1)
        self.push.append(cycle)
        self.low.append(low)
        self.seal.append(int(seal))
        self.seals.append(self.seals[-1] + int(seal))
        self.group.append(index)
        if seal:
            self._sealed(cycle, low, config, truncated)

    def _sealed(self, cycle, low, config, truncated):
        build = self.build
        latest = self.groups[-1] if self.groups else None
        previous = self._last_end()
        interval = group_interval(build, config)
        idle = latest is None or self._idle_start(latest.done_high, cycle)
        if truncated or previous is None:
            spaced = latest is not None and latest.in_rule
        else:
            spaced = latest.in_rule and \
                cycle - previous.seal_push >= max(interval, previous.interval)
        in_rule = self.sink.kind == "always" and (idle or spaced)
        # While group ends keep the rule's spacing, no stage falls behind, so
        # a group is done within the idle latency of its own group end.
        start = cycle if in_rule or latest is None else \
            max(cycle, latest.done_high)
        done = self.sink.finish(start, build, config)
        self.groups.append(GroupTiming(
            seal_push=cycle, seal_low=low, freed_low=low + build.bins,
            done_high=done, in_rule=in_rule, interval=interval,
            config=config, truncated=truncated))
        self.open_early = 0

        # The next group fills the bank that the group before this one held
        older = self.groups[-2] if len(self.groups) > 1 else None
        self.avail_low = low + 1
        if older is not None:
            self.avail_low = max(self.avail_low, older.freed_low)
