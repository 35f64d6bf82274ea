"""Scene contents and the files that the top-level testbench replays."""

import os
from dataclasses import dataclass, field

from bsu_model.scene import (ALL_STROBES, Access, Beat, Epoch, SceneError,
                             _read_lines, _split_sync, _with_sync,
                             _write_lines)

from .build import Build

__all__ = ["Access", "Beat", "Epoch", "HistScene", "SceneError",
           "read_scene", "write_scene"]


@dataclass
class HistScene:
    name: str
    build: Build
    epochs: list
    # Ready pattern per head: one string for every epoch, or a list per epoch
    sinks: list = None
    # (cycle, length) of the reset that ends each epoch but the last
    resets: list = field(default_factory=list)
    latency: bool = False
    watchdog: int = 0
    poll: int = 0
    # Filled in by the model, per head and per epoch
    expect: list = None
    stats: list = None
    errors: list = None
    latency_limit: int = 0
    # Cycle by which the last epoch has certainly settled
    settle: int = 0
    # (epoch, head, cycle) where an overflow may have happened from
    bands: list = field(default_factory=list)
    # (epoch, head, frame) of frames published right before the next one
    unpolled: list = field(default_factory=list)

    def sink(self, head, epoch):
        if self.sinks is None:
            return "always"
        pattern = self.sinks[head]
        if isinstance(pattern, list):
            return pattern[min(epoch, len(pattern) - 1)]
        return pattern


def write_scene(scene, folder):
    os.makedirs(folder, exist_ok=True)
    build = scene.build
    epochs = len(scene.epochs)
    _write_lines(os.path.join(folder, "build.txt"), [build.line()])
    _write_lines(os.path.join(folder, "apb.txt"), _with_sync(
        [[access.line() for access in epoch.apb]
         for epoch in scene.epochs]))
    for head in range(build.num_heads):
        _write_lines(os.path.join(folder, f"head{head}.txt"), _with_sync(
            [[beat.line() for beat in epoch.heads[head]]
             for epoch in scene.epochs]))
        _write_lines(os.path.join(folder, f"sink{head}.txt"), _with_sync(
            [[scene.sink(head, number)] for number in range(epochs)]))
        _write_lines(os.path.join(folder, f"expect{head}.txt"), _with_sync(
            [[f"{tdata:08x} {tuser:x}" for tdata, tuser in part]
             for part in scene.expect[head]]))
        _write_lines(os.path.join(folder, f"stats{head}.txt"), _with_sync(
            [[" ".join(str(value) for value in line) for line in part]
             for part in scene.stats[head]]))
        _write_lines(os.path.join(folder, f"errors{head}.txt"),
                     [" ".join(str(value) for value in scene.errors[head])])

    control = [f"watchdog {scene.watchdog}"]
    if scene.poll:
        control.append(f"poll {scene.poll}")
    for cycle, length in scene.resets:
        control.append(f"reset {cycle} {length}")
    if scene.latency:
        control.append(f"latency {scene.latency_limit}")
    for epoch, head, frame in scene.unpolled:
        control.append(f"unpolled {epoch} {head} {frame}")
    _write_lines(os.path.join(folder, "control.txt"), control)


def _parse_access(row):
    if row[0] == "IRQ":
        return Access("IRQ", int(row[1], 16))
    if row[0] == "W":
        return Access("W", int(row[1], 16), int(row[2], 16), int(row[3], 16),
                      err=int(row[4]),
                      strobes=int(row[5], 16) if len(row) > 5 else ALL_STROBES)
    if row[0] == "WB":
        return Access("W", 0, int(row[3], 16), int(row[4], 16),
                      err=int(row[5]),
                      strobes=int(row[6], 16) if len(row) > 6 else ALL_STROBES,
                      anchor=(int(row[1]), int(row[2])))
    return Access("R", int(row[1], 16), int(row[2], 16), int(row[3], 16),
                  int(row[4], 16), int(row[5]))


def read_scene(folder):
    """Stimulus and expected files of a folder, as a HistScene."""
    name = os.path.basename(os.path.normpath(folder))
    build = Build(*(int(value) for value in
                    _read_lines(os.path.join(folder, "build.txt"))[0]))
    apb_parts = _split_sync(_read_lines(os.path.join(folder, "apb.txt")))
    head_parts = [_split_sync(_read_lines(os.path.join(folder,
                                                       f"head{h}.txt")))
                  for h in range(build.num_heads)]
    count = max([len(apb_parts)] + [len(part) for part in head_parts])
    epochs = []
    for number in range(count):
        apb = [_parse_access(row) for row in
               (apb_parts[number] if number < len(apb_parts) else [])]
        heads = []
        for parts in head_parts:
            rows = parts[number] if number < len(parts) else []
            heads.append([Beat(int(r[0]), int(r[1], 16), int(r[2], 16))
                          for r in rows])
        epochs.append(Epoch(heads, apb))

    sinks = []
    for head in range(build.num_heads):
        parts = _split_sync(_read_lines(os.path.join(folder,
                                                     f"sink{head}.txt")))
        sinks.append([" ".join(part[0]) if part else "always"
                      for part in parts])
    scene = HistScene(name, build, epochs, sinks=sinks)
    for row in _read_lines(os.path.join(folder, "control.txt")):
        if row[0] == "watchdog":
            scene.watchdog = int(row[1])
        elif row[0] == "poll":
            scene.poll = int(row[1])
        elif row[0] == "reset":
            scene.resets.append((int(row[1]), int(row[2])))
        elif row[0] == "latency":
            scene.latency = True
            scene.latency_limit = int(row[1])
        elif row[0] == "unpolled":
            scene.unpolled.append(tuple(int(value) for value in row[1:4]))

    scene.expect, scene.stats, scene.errors = [], [], []
    for head in range(build.num_heads):
        parts = _split_sync(_read_lines(os.path.join(folder,
                                                     f"expect{head}.txt")))
        scene.expect.append([[(int(r[0], 16), int(r[1], 16)) for r in part]
                             for part in parts])
        parts = _split_sync(_read_lines(os.path.join(folder,
                                                     f"stats{head}.txt")))
        scene.stats.append([[tuple(int(v) for v in r) for r in part]
                            for part in parts])
        rows = _read_lines(os.path.join(folder, f"errors{head}.txt"))
        scene.errors.append(tuple(int(v) for v in rows[0]) if rows else None)
    return scene
