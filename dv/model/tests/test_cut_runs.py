"""A long run of frames that send no record."""

import pytest

from bsu_model import regs
from bsu_model.build import Build
from bsu_model.ingress import TRUNCATED
from bsu_model.model import beat_cycles
from bsu_model.scenes import cut_runs


@pytest.mark.parametrize("build", [Build(1, 512, 3, 2), Build(1, 64, 1, 1)])
def test_cut_run(build):
    scene = cut_runs.build_cut_run("cut_run", build, 105)
    stats = scene.stats[0][0]
    assert len(stats) >= cut_runs.CUT_FRAMES - 1
    assert all(line[:2] == (1, TRUNCATED) for line in stats[:-1])
    assert all(line[2] == line[6] for line in stats)
    assert sum(len(part) for part in scene.records[0]) == 0

    cycles = beat_cycles(scene.epochs[0].heads[0])
    gaps = {later - earlier for earlier, later in zip(cycles, cycles[1:])}
    assert gaps == {cut_runs.CUT_INTERVAL}

    reads = {access.addr: access.data for access in scene.epochs[-1].apb
             if access.kind == "R"}
    truncated = regs.head_address(0, regs.ERR_BASE + 12)
    overflow = regs.head_address(0, regs.ERR_BASE + 20)
    assert reads[truncated] == cut_runs.CUT_FRAMES - 1
    assert reads[overflow] == 0
