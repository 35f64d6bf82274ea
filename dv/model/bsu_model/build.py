"""Build parameters of the block and the constants that follow from them."""

from dataclasses import dataclass

PIXEL_FIFO_DEPTH = 8
EGRESS_PAGES = 256
PAGE_RECORDS = 8
RESERVE_PAGES = 32
KERNEL_ENTRIES = 24
WTABLE_ENTRIES = 16
ITABLE_ENTRIES = 32
MAX_ROWS = 1024
MIN_COLS = 16
BLOCK_ID = 0x42535501


def kernel_offset(index):
    """Window position (dy, dx) of kernel entry index."""
    raster = index if index < 12 else index + 1
    return raster // 5 - 2, raster % 5 - 2


def kernel_index(dy, dx):
    raster = 5 * (dy + 2) + (dx + 2)
    if raster == 12:
        raise ValueError("the center has no kernel entry")
    return raster - 1 if raster > 12 else raster


@dataclass(frozen=True)
class Build:
    num_heads: int = 2
    max_cols: int = 512
    echoes: int = 3
    radius: int = 2

    def __post_init__(self):
        if not 1 <= self.num_heads <= 4:
            raise ValueError("NUM_HEADS must be 1 to 4")
        if not 64 <= self.max_cols <= 1024:
            raise ValueError("MAX_COLS must be 64 to 1024")
        if not 1 <= self.echoes <= 4:
            raise ValueError("ECHOES must be 1 to 4")
        if self.radius not in (1, 2):
            raise ValueError("KERNEL_RADIUS must be 1 or 2")

    @property
    def phases(self):
        return 3 if self.radius == 2 else 1

    @property
    def pool_pages(self):
        return EGRESS_PAGES - RESERVE_PAGES * self.num_heads

    @property
    def min_rows(self):
        return 2 * self.radius + 1

    @property
    def kernel_entries(self):
        """Kernel entries inside the window, as (index, dy, dx)."""
        entries = []
        for index in range(KERNEL_ENTRIES):
            dy, dx = kernel_offset(index)
            if abs(dy) <= self.radius and abs(dx) <= self.radius:
                entries.append((index, dy, dx))
        return entries

    def params_word(self):
        return (self.num_heads | self.echoes << 4 | self.radius << 8
                | self.max_cols << 16)

    def line(self):
        return f"{self.num_heads} {self.max_cols} {self.echoes} {self.radius}"
