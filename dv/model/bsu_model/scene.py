"""Scene contents and the scene files read by the testbench."""

import os
from dataclasses import dataclass, field

from .build import Build
from .regs import DROP_TOTAL, head_address


class SceneError(Exception):
    """A scene that the testbench could not replay deterministically."""


ALL_STROBES = 0xF


@dataclass
class Access:
    kind: str
    cycle: int
    addr: int = 0
    data: int = None
    mask: int = 0xFFFFFFFF
    err: int = None
    optional: bool = False
    strobes: int = ALL_STROBES
    # (head, beat number): a write whose access phase is the cycle in which
    # that beat of the epoch is accepted. cycle is then its setup cycle.
    anchor: tuple = None

    def line(self):
        if self.kind == "IRQ":
            return f"IRQ {self.cycle:x}"
        if self.kind == "W":
            strobes = "" if self.strobes == ALL_STROBES else f" {self.strobes:x}"
            if self.anchor is not None:
                head, beat = self.anchor
                return (f"WB {head} {beat} {self.addr:03x} {self.data:08x} "
                        f"{self.err}{strobes}")
            return (f"W {self.cycle:x} {self.addr:03x} {self.data:08x} "
                    f"{self.err}{strobes}")
        return (f"R {self.cycle:x} {self.addr:03x} {self.data & self.mask:08x} "
                f"{self.mask:08x} {self.err}")


@dataclass
class Beat:
    gap: int
    tdata: int
    tuser: int

    def line(self):
        return f"{self.gap} {self.tdata:08x} {self.tuser:x}"


@dataclass
class Epoch:
    heads: list
    apb: list = field(default_factory=list)


@dataclass
class Label:
    frame: int
    head: int
    row: int
    col: int
    echo_index: int
    label: str


@dataclass
class Scene:
    name: str
    build: Build
    epochs: list
    # One ready pattern, or a list with one per epoch
    sink: object = "always"
    drops: bool = False
    # Heads that must lose nothing although the scene allows drops. Their
    # drop counters are read back, which the testbench compares with zero.
    lossless_heads: tuple = ()
    latency: bool = False
    # (cycle, length) of the reset in the first epoch, or a list of them,
    # one per epoch but the last
    reset: object = None
    watchdog: int = 0
    poll: int = 0
    labels: list = field(default_factory=list)
    # Filled in by the model, per head and per epoch
    records: list = None
    stats: list = None


def resets_of(scene):
    if not scene.reset:
        return []
    return list(scene.reset) if isinstance(scene.reset, list) else [scene.reset]


def sink_of(scene, epoch):
    if isinstance(scene.sink, list):
        return scene.sink[min(epoch, len(scene.sink) - 1)]
    return scene.sink


def _write_lines(path, lines):
    with open(path, "w", encoding="ascii") as handle:
        for line in lines:
            handle.write(line + "\n")


def _with_sync(parts):
    lines = []
    for number, part in enumerate(parts):
        if number:
            lines.append("SYNC")
        lines += part
    return lines


def write_scene(scene, folder):
    os.makedirs(folder, exist_ok=True)
    build = scene.build
    _write_lines(os.path.join(folder, "build.txt"), [build.line()])
    sinks = scene.sink if isinstance(scene.sink, list) else [scene.sink]
    _write_lines(os.path.join(folder, "sink.txt"),
                 _with_sync([[sink] for sink in sinks]))
    _write_lines(os.path.join(folder, "apb.txt"), _with_sync(
        [[access.line() for access in epoch.apb] for epoch in scene.epochs]))
    for head in range(build.num_heads):
        _write_lines(os.path.join(folder, f"head{head}.txt"), _with_sync(
            [[beat.line() for beat in epoch.heads[head]]
             for epoch in scene.epochs]))
        _write_lines(os.path.join(folder, f"expect{head}.txt"), _with_sync(
            [[f"{word:016x}" for word in part]
             for part in scene.records[head]]))
        _write_lines(os.path.join(folder, f"stats{head}.txt"), _with_sync(
            [[" ".join(str(value) for value in line) for line in part]
             for part in scene.stats[head]]))

    control = [f"watchdog {scene.watchdog}"]
    if scene.drops:
        control.append("drops 1")
    if scene.latency:
        control.append("latency 1")
    for cycle, length in resets_of(scene):
        control.append(f"reset {cycle} {length}")
    if scene.poll:
        control.append(f"poll {scene.poll}")
    _write_lines(os.path.join(folder, "control.txt"), control)

    if scene.labels:
        lines = []
        frame = None
        for label in scene.labels:
            if label.frame != frame:
                frame = label.frame
                lines.append(f"# frame {frame}")
            lines.append(f"{label.head} {label.row} {label.col} "
                         f"{label.echo_index} {label.label}")
        _write_lines(os.path.join(folder, "labels.txt"), lines)


def _read_lines(path):
    if not os.path.exists(path):
        return []
    with open(path, encoding="ascii") as handle:
        return [line.split() for line in handle
                if line.strip() and not line.startswith("#")]


def _split_sync(rows):
    parts = [[]]
    for row in rows:
        if row == ["SYNC"]:
            parts.append([])
        else:
            parts[-1].append(row)
    return parts


def read_scene(folder):
    """Stimulus and expected files of a scene folder, as a Scene."""
    name = os.path.basename(os.path.normpath(folder))
    build = Build(*(int(value) for value in
                    _read_lines(os.path.join(folder, "build.txt"))[0]))
    sinks = [" ".join(row) for row in
             _read_lines(os.path.join(folder, "sink.txt")) if row != ["SYNC"]]
    sink = sinks[0] if len(sinks) == 1 else sinks

    apb_parts = _split_sync(_read_lines(os.path.join(folder, "apb.txt")))
    head_parts = [_split_sync(_read_lines(os.path.join(folder, f"head{h}.txt")))
                  for h in range(build.num_heads)]
    epoch_count = max([len(apb_parts)] + [len(p) for p in head_parts])
    epochs = []
    for number in range(epoch_count):
        apb = []
        for row in apb_parts[number] if number < len(apb_parts) else []:
            if row[0] == "IRQ":
                apb.append(Access("IRQ", int(row[1], 16)))
            elif row[0] == "W":
                apb.append(Access("W", int(row[1], 16), int(row[2], 16),
                                  int(row[3], 16), err=int(row[4]),
                                  strobes=int(row[5], 16) if len(row) > 5
                                  else ALL_STROBES))
            elif row[0] == "WB":
                apb.append(Access("W", 0, int(row[3], 16), int(row[4], 16),
                                  err=int(row[5]),
                                  strobes=int(row[6], 16) if len(row) > 6
                                  else ALL_STROBES,
                                  anchor=(int(row[1]), int(row[2]))))
            else:
                apb.append(Access("R", int(row[1], 16), int(row[2], 16),
                                  int(row[3], 16), int(row[4], 16),
                                  int(row[5])))
        heads = []
        for parts in head_parts:
            rows = parts[number] if number < len(parts) else []
            heads.append([Beat(int(r[0]), int(r[1], 16), int(r[2], 16))
                          for r in rows])
        epochs.append(Epoch(heads, apb))

    scene = Scene(name, build, epochs, sink=sink)
    resets = []
    for row in _read_lines(os.path.join(folder, "control.txt")):
        if row[0] == "watchdog":
            scene.watchdog = int(row[1])
        elif row[0] == "drops":
            scene.drops = row[1] == "1"
        elif row[0] == "latency":
            scene.latency = row[1] == "1"
        elif row[0] == "reset":
            resets.append((int(row[1]), int(row[2])))
        elif row[0] == "poll":
            scene.poll = int(row[1])
    if resets:
        scene.reset = resets[0] if len(resets) == 1 else resets

    # A drop scene that reads a head's DROP_TOTAL expects that head to lose
    # nothing, so the model may answer the read.
    if scene.drops:
        drop_totals = {head_address(head, DROP_TOTAL): head
                       for head in range(build.num_heads)}
        scene.lossless_heads = tuple(sorted(
            {drop_totals[access.addr] for epoch in epochs
             for access in epoch.apb
             if access.kind == "R" and access.addr in drop_totals}))

    scene.records = []
    scene.stats = []
    for head in range(build.num_heads):
        parts = _split_sync(_read_lines(os.path.join(folder,
                                                     f"expect{head}.txt")))
        scene.records.append([[int(r[0], 16) for r in part]
                              for part in parts])
        parts = _split_sync(_read_lines(os.path.join(folder,
                                                     f"stats{head}.txt")))
        scene.stats.append([[tuple(int(v) for v in r) for r in part]
                            for part in parts])
    return scene
