"""Echo beats and per-frame statistics of a head's sealed groups."""

from dataclasses import dataclass

from .arith import scan_lane

PIXEL_END = 1
LINE_END = 2
FRAME_START = 4


@dataclass
class GroupOutput:
    beats: list
    pixels: int
    echoes: int
    pileup: int
    evicted: int


def group_output(build, group):
    beats = []
    echoes = pileup = evicted = 0
    for lane in range(build.group):
        result = scan_lane(group.counts[lane], group.shots, group.config,
                           build.bins)
        evicted += result.evicted
        if not result.echoes:
            beats.append([0, PIXEL_END])
            continue
        for number, echo in enumerate(result.echoes):
            last = number == len(result.echoes) - 1
            beats.append([echo.tdata(), PIXEL_END if last else 0])
            echoes += 1
            pileup += int(echo.pileup)
    if group.line_end:
        beats[-1][1] |= LINE_END
    if group.frame_start:
        beats[0][1] |= FRAME_START
    return GroupOutput([tuple(beat) for beat in beats], build.group, echoes,
                       pileup, evicted)


def head_output(build, groups):
    """(beats, stats lines) in seal order; a line is published per frame."""
    beats = []
    lines = []
    sent = [0, 0, 0, 0, 0]
    for group in groups:
        if not group.discard:
            out = group_output(build, group)
            beats += out.beats
            sent = [sent[0] + 1, sent[1] + out.pixels, sent[2] + out.echoes,
                    sent[3] + out.evicted, sent[4] + out.pileup]
        if group.frame_end:
            lines.append((int(group.discard), group.cause) + group.stats
                         + tuple(sent))
            sent = [0, 0, 0, 0, 0]
    return beats, lines
