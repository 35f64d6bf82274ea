"""Scenes that reach the cover points the other scenes miss."""

from bsu_model import regs
from bsu_model.build import Build
from bsu_model.fields import FRAME_START
from bsu_model.ingress import DISABLE
from bsu_model.model import beat_cycles
from bsu_model.scenes import coverage, matrix

TWO = Build(2, 512, 3, 2)


def test_disable_on_beat_aborts_on_the_written_beat():
    head, other = matrix.heads_of(TWO, 85)
    scene = coverage.build_disable_on_beat("disable_on_beat", TWO, 85)
    epoch = scene.epochs[0]
    ctrl = regs.head_address(head, regs.CTRL)
    cycles = beat_cycles(epoch.heads[head])
    placed = [access for access in epoch.apb
              if access.anchor is not None and access.addr == ctrl]
    assert len(placed) == 4 and all(access.data == 0 for access in placed)
    for access in placed:
        _, beat = access.anchor
        assert access.cycle == cycles[beat] - 1
        assert not epoch.heads[head][beat].tuser & FRAME_START

    causes = [line[1] for line in scene.stats[head][0] if line[0]]
    assert causes == [DISABLE] * 4
    assert scene.stats[head][0][-1][0] == 0
    assert all(line[0] == 0 for line in scene.stats[other][0])


def test_work_at_last_line_frames():
    build = Build(1, 512, 3, 2)
    scene = coverage.build_work_at_last_line("work_at_last_line", build, 1)
    stats = scene.stats[0][0]
    assert len(stats) == 8 and all(line[0] == 0 for line in stats)
    echoes = [line[2] for line in stats]
    assert echoes[0] == echoes[3] == 0 and echoes[1] == 1
    assert echoes[2] == coverage.LATE_SHAPE[1]
    assert stats[2][4] > 0


def test_slow_last_line_outlasts_the_line_time():
    build = Build(1, 512, 3, 1)
    scene = coverage.build_slow_last_line("slow_last_line", build, 11)
    beats = scene.epochs[0].heads[0]
    cycles = beat_cycles(beats)
    cols = coverage.SLOW_SHAPE[1]
    last_line = cycles[-cols:]
    assert last_line[-1] - last_line[0] > coverage.LINE_TIME_LIMIT
    assert any(access.kind == "IRQ" for access in scene.epochs[0].apb)
    assert scene.watchdog > last_line[-1] + 2 * coverage.LINE_TIME_LIMIT
    assert scene.stats[0][0][0][0] == 0
