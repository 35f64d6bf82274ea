"""A long run of frames that send no record."""

from ..config import MODE_FLAG
from ..fields import FRAME_START, PIXEL_END
from .builder import SceneBuilder, scene_config
from .directed import true_echo

# More frame ends than the egress buffer holds records, so a checker that
# kept one entry per published frame would outgrow the buffer
CUT_FRAMES = 2100

# Long enough for the testbench to read one frame's statistics between two
# publications
CUT_INTERVAL = 48


def build_cut_run(name, build, seed):
    """One-beat frames on head 0, each cut by the next frame start.

    Every frame is truncated in its first pixel, so no center is scored and
    the egress publishes a frame end with no record, once per frame.
    """
    scene = SceneBuilder(name, build, seed, heads=(0,))
    rng = scene.rng
    config = scene_config(2 * build.radius + 1, 16, mode=MODE_FLAG)
    scene.program(0, config)
    scene.set_interval(0, CUT_INTERVAL)
    for _ in range(CUT_FRAMES):
        echo = true_echo(rng.randint(300, 9000), rng.randint(10, 700))
        scene.beats(0, [(echo, FRAME_START | PIXEL_END)])
        scene.idle(0, CUT_INTERVAL - 1)
    return scene.finish()
