"""Bit layouts of the ingress beat and the egress record."""

from dataclasses import dataclass

PIXEL_END = 1
LINE_END = 2
FRAME_START = 4

RANGE_MAX = (1 << 14) - 1
AMP_MAX = (1 << 10) - 1
WIDTH_MAX = (1 << 5) - 1


@dataclass(frozen=True)
class Echo:
    range: int = 0
    amp: int = 0
    width: int = 0
    pileup: int = 0
    valid: int = 1

    def pack(self):
        for value, top, name in ((self.range, RANGE_MAX, "range"),
                                 (self.amp, AMP_MAX, "amplitude"),
                                 (self.width, WIDTH_MAX, "width")):
            if not 0 <= value <= top:
                raise ValueError(f"{name} {value} out of range")
        return (self.range | self.amp << 14 | self.width << 24
                | (self.pileup & 1) << 29 | (self.valid & 1) << 30)

    @staticmethod
    def unpack(tdata):
        return Echo(range=tdata & RANGE_MAX,
                    amp=(tdata >> 14) & AMP_MAX,
                    width=(tdata >> 24) & WIDTH_MAX,
                    pileup=(tdata >> 29) & 1,
                    valid=(tdata >> 30) & 1)


PLACEHOLDER = Echo(valid=0)


@dataclass(frozen=True)
class Record:
    echo: Echo
    ghost: int
    confidence: int
    head: int
    row: int
    col: int
    echo_index: int
    last: int = 0

    def pack(self):
        word = self.echo.pack() & ((1 << 30) - 1)
        word |= (self.ghost & 1) << 30
        word |= (self.confidence & 0xFF) << 31
        word |= (self.head & 3) << 39
        word |= (self.col & 0x3FF) << 41
        word |= (self.row & 0x3FF) << 51
        word |= (self.echo_index & 3) << 61
        word |= (self.last & 1) << 63
        return word

    @staticmethod
    def unpack(word):
        echo = Echo.unpack(word & ((1 << 30) - 1) | 1 << 30)
        return Record(echo=echo,
                      ghost=(word >> 30) & 1,
                      confidence=(word >> 31) & 0xFF,
                      head=(word >> 39) & 3,
                      col=(word >> 41) & 0x3FF,
                      row=(word >> 51) & 0x3FF,
                      echo_index=(word >> 61) & 3,
                      last=(word >> 63) & 1)
