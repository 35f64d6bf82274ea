"""Per-head configuration set as committed at a frame start."""

from dataclasses import dataclass, field, replace

from .build import ITABLE_ENTRIES, KERNEL_ENTRIES, WTABLE_ENTRIES

MODE_OFF = 0
MODE_FLAG = 1
MODE_REMOVE = 2


@dataclass(frozen=True)
class Config:
    rows: int = 128
    cols: int = 512
    mode: int = MODE_OFF
    amp_sat: int = 1023
    width_sat: int = 31
    t_min: int = 0x100
    margin: int = 0x10
    range_gate: int = 64
    w_shift: int = 2
    kernel: tuple = field(default=(0,) * KERNEL_ENTRIES)
    wtable: tuple = field(default=(0,) * WTABLE_ENTRIES)
    itable: tuple = field(default=(0,) * ITABLE_ENTRIES)

    @staticmethod
    def reset(build):
        return Config(cols=build.max_cols)

    def with_(self, **changes):
        return replace(self, **changes)
