"""Scenes that read statistics, counters and interrupt status."""

import pytest

from bsu_model import regs
from bsu_model.build import Build
from bsu_model.ingress import DISABLE, EXTRA_ECHO, SHORT_LINE
from bsu_model.scenes import software

BUILDS = [Build(1, 512, 1, 2), Build(3, 256, 2, 1), Build(4, 1024, 4, 2)]

# Fields of a stats line
ABORTED, CAUSE, ECHOES_IN, SAT_PIXELS, FLAGGED, REMOVED, DROP_ABORT = range(7)


def reads(epoch, addr):
    return [access.data for access in epoch.apb
            if access.kind == "R" and access.addr == addr]


def head_reads(epoch, head, offset):
    return reads(epoch, regs.head_address(head, offset))


@pytest.fixture(scope="module", params=BUILDS, ids=lambda build: build.line())
def frames(request):
    build = request.param
    return build, software.build_stats_frames("stats_frames", build, 1)


def test_every_case_ends_its_epoch(frames):
    build, scene = frames
    assert len(scene.epochs) == 6
    for head in range(build.num_heads):
        last = [epoch[-1] if epoch else None for epoch in scene.stats[head]]
        assert last[0][ABORTED] == 0
        assert last[1][ABORTED] == 0 and last[1][REMOVED] == last[1][ECHOES_IN] > 0
        assert last[2][:2] == (1, SHORT_LINE)
        assert last[2][DROP_ABORT] == last[2][ECHOES_IN] > 0
        assert last[3][:2] == (1, EXTRA_ECHO)
        assert last[3][DROP_ABORT] == last[3][ECHOES_IN] > 0
        assert last[4] == (1, DISABLE, 0, 0, 0, 0, 0)
        assert last[5] is None


def test_all_removed_frame_sends_nothing(frames):
    build, scene = frames
    for head in range(build.num_heads):
        flagged, removed = scene.stats[head][1]
        assert flagged[FLAGGED] == flagged[ECHOES_IN] == removed[REMOVED]
        assert len(scene.records[head][1]) == flagged[ECHOES_IN]


def test_last_frame_of_each_epoch_is_read_in_full(frames):
    build, scene = frames
    for number in range(5):
        epoch = scene.epochs[number]
        for head in range(build.num_heads):
            published = len(scene.stats[head][number])
            last = scene.stats[head][number][-1]
            count = head_reads(epoch, head, regs.FRAME_COUNT)[-1]
            assert count == published | last[ABORTED] << 16 | last[CAUSE] << 17
            assert head_reads(epoch, head, regs.ST_ECHOES_IN)[-1] == last[ECHOES_IN]
            assert head_reads(epoch, head, regs.ST_DROP_ABORT)[-1] == last[DROP_ABORT]
            for offset in regs.STATISTICS:
                assert len(head_reads(epoch, head, offset)) == 1


def test_interrupt_status_per_case(frames):
    build, scene = frames
    heads = range(build.num_heads)
    done = software.irq_bits(heads, software.FRAME_DONE)
    error = software.irq_bits(heads, software.HEAD_ERROR)
    status = [reads(epoch, regs.IRQ_STATUS) for epoch in scene.epochs]
    enable = [reads(epoch, regs.IRQ_ENABLE) for epoch in scene.epochs]
    assert status[0] == [done] and enable[0][-1] == 0
    assert status[2] == [done | error, error, 0]
    assert status[3][0] == done | error
    assert status[4][0] == done
    assert status[5][0] == 0


def test_reset_clears_counters(frames):
    build, scene = frames
    for epoch in scene.epochs[1:]:
        first = [access for access in epoch.apb if access.kind == "R"]
        assert first[0].addr == regs.IRQ_ENABLE and first[0].data == 0
        for head in range(build.num_heads):
            for offset in regs.ERRORS + [regs.DISCARDED]:
                assert head_reads(epoch, head, offset)[0] == 0
    last = scene.epochs[-1]
    for head in range(build.num_heads):
        assert head_reads(last, head, regs.FRAME_COUNT)[0] == 0
        for offset in regs.STATISTICS:
            assert head_reads(last, head, offset) == [0]


@pytest.mark.parametrize("build", BUILDS, ids=lambda build: build.line())
def test_second_frame_is_dropped_whole(build):
    scene = software.build_stats_drops("stats_drops", build, 1)
    epoch = scene.epochs[0]
    assert scene.drops
    for head in range(build.num_heads):
        fill, dropped = scene.stats[head][0]
        assert fill[:2] == dropped[:2] == (0, 0)
        records = dropped[ECHOES_IN] - dropped[REMOVED]
        assert head_reads(epoch, head, regs.ST_ADMITTED) == [0]
        ghost = head_reads(epoch, head, regs.ST_DROP_GHOST)[0]
        pixel = head_reads(epoch, head, regs.ST_DROP_PIXEL)[0]
        assert ghost > 0 and pixel > 0 and ghost + pixel == records
        assert head_reads(epoch, head, regs.DROP_TOTAL)[0] == records
    drop_bits = software.irq_bits(range(build.num_heads), software.EGRESS_DROP)
    assert reads(epoch, regs.IRQ_STATUS)[0] & drop_bits == drop_bits
