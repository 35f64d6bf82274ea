"""Committed configuration of a head and its shadow register words."""

from dataclasses import dataclass, replace

# Shadow register offsets in a head's block
GEOMETRY = 0x10
BINNING = 0x14
T_MIN = 0x18
COUNTS = 0x1C
LEVELS = 0x20
OUTPUT = 0x24

SHADOW = (GEOMETRY, BINNING, T_MIN, COUNTS, LEVELS, OUTPUT)

FIELD_MASKS = {
    GEOMETRY: 0x07FF07FF,
    BINNING: 0x00070F07,
    T_MIN: 0x7FFF,
    COUNTS: 0x000FFFFF,
    LEVELS: 0x7FFF7FFF,
    OUTPUT: 0xFF7F,
}


@dataclass(frozen=True)
class Config:
    cols: int = 512
    rows: int = 128
    bin_shift: int = 0
    window: int = 4
    amb_log2: int = 5
    t_min: int = 1024
    count_min: int = 4
    survival_min: int = 4
    min_run: int = 2
    width_level: int = 512
    pileup_level: int = 4096
    amp_shift: int = 4
    echo_limit: int = 3
    pixel_gap: int = 0

    @staticmethod
    def reset(build):
        return Config(cols=build.max_cols, echo_limit=build.echoes)

    def with_(self, **changes):
        return replace(self, **changes)

    def words(self):
        return {
            GEOMETRY: self.cols | self.rows << 16,
            BINNING: self.bin_shift | self.window << 8 | self.amb_log2 << 16,
            T_MIN: self.t_min,
            COUNTS: (self.count_min | self.survival_min << 8
                     | self.min_run << 16),
            LEVELS: self.width_level | self.pileup_level << 16,
            OUTPUT: (self.amp_shift | self.echo_limit << 4
                     | self.pixel_gap << 8),
        }

    @staticmethod
    def from_words(words):
        return Config(
            cols=words[GEOMETRY] & 0x7FF,
            rows=words[GEOMETRY] >> 16 & 0x7FF,
            bin_shift=words[BINNING] & 0x7,
            window=words[BINNING] >> 8 & 0xF,
            amb_log2=words[BINNING] >> 16 & 0x7,
            t_min=words[T_MIN] & 0x7FFF,
            count_min=words[COUNTS] & 0xFF,
            survival_min=words[COUNTS] >> 8 & 0xFF,
            min_run=words[COUNTS] >> 16 & 0xF,
            width_level=words[LEVELS] & 0x7FFF,
            pileup_level=words[LEVELS] >> 16 & 0x7FFF,
            amp_shift=words[OUTPUT] & 0xF,
            echo_limit=words[OUTPUT] >> 4 & 0x7,
            pixel_gap=words[OUTPUT] >> 8 & 0xFF,
        )


def word_in_range(build, offset, data):
    """True when every field of a shadow word is within its range."""
    if offset == GEOMETRY:
        cols, rows = data & 0x7FF, data >> 16 & 0x7FF
        return (build.group <= cols <= build.max_cols
                and cols % build.group == 0 and 1 <= rows <= 1024)
    if offset == BINNING:
        return (data & 0x7 <= build.max_bin_shift
                and 1 <= data >> 8 & 0xF <= 8
                and 3 <= data >> 16 & 0x7 <= 6)
    if offset == COUNTS:
        return data & 0xFF >= 1 and 1 <= data >> 16 & 0xF <= 15
    if offset == OUTPUT:
        return 1 <= data >> 4 & 0x7 <= build.echoes
    return True
