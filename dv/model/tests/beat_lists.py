"""Pixels and pixel timing read back from a head's beat list."""

from bsu_model.fields import FRAME_START, PIXEL_END, Echo
from bsu_model.model import beat_cycles


def valid(pixel):
    """Valid echoes of a pixel."""
    return sum(echo.valid for echo in pixel)


def frames_of(beats):
    """Pixels of every frame started in a beat list, as lists of Echo.

    Pixels before the first frame start are left out, and stray pixels after
    a frame's end count to that frame.
    """
    frames = []
    pixel = []
    for beat in beats:
        if beat.tuser & FRAME_START:
            frames.append([])
            pixel = []
        pixel.append(Echo.unpack(beat.tdata))
        if beat.tuser & PIXEL_END:
            if frames:
                frames[-1].append(pixel)
            pixel = []
    return frames


def pixel_starts(beats):
    """Cycle of the first beat of every pixel."""
    starts = []
    new_pixel = True
    for beat, cycle in zip(beats, beat_cycles(beats)):
        if new_pixel:
            starts.append(cycle)
        new_pixel = bool(beat.tuser & PIXEL_END)
    return starts
