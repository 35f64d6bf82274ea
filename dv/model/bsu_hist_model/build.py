"""Build parameters of the histogram engine and the sizes they fix."""

from dataclasses import dataclass

HIT_FIFO_DEPTH = 64
DESC_FIFO_DEPTH = 4
BLOCK_ID = 0x42534801
FINE_BINS = 16384


@dataclass(frozen=True)
class Build:
    num_heads: int = 2
    group: int = 16
    bins: int = 512
    echoes: int = 3
    max_cols: int = 512

    def __post_init__(self):
        if not 1 <= self.num_heads <= 4:
            raise ValueError("NUM_HEADS must be 1 to 4")
        if self.group not in (8, 16, 32):
            raise ValueError("GROUP must be 8, 16 or 32")
        if self.bins not in (256, 512, 1024) or self.bins > 32 * self.group:
            raise ValueError("BINS must be 256, 512 or 1024 and at most "
                             "32 x GROUP")
        if not 1 <= self.echoes <= 4:
            raise ValueError("ECHOES must be 1 to 4")
        if not 64 <= self.max_cols <= 1024 or self.max_cols % self.group:
            raise ValueError("MAX_COLS must be 64 to 1024 and a multiple of "
                             "GROUP")

    @property
    def max_bin_shift(self):
        return (FINE_BINS // self.bins).bit_length() - 1

    def params_word(self):
        return (self.num_heads | self.echoes << 4 | self.group << 8
                | self.max_cols << 16 | (self.bins // 256) << 28)

    def line(self):
        return (f"{self.num_heads} {self.group} {self.bins} {self.echoes} "
                f"{self.max_cols}")

    def tag(self):
        return (f"h{self.num_heads}_g{self.group}_b{self.bins}_e{self.echoes}"
                f"_c{self.max_cols}")

