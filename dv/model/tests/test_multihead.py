"""Scenes with several heads, at reduced sizes where the real one is large."""

import pytest

from bsu_model import regs
from bsu_model.build import Build
from bsu_model.fields import FRAME_START, PIXEL_END, Echo
from bsu_model.model import beat_cycles, run_scene
from bsu_model.scene import Access, SceneError, read_scene, write_scene
from bsu_model.scenes import build_scene, multihead

from beat_lists import pixel_starts

TWO = Build(2, 512, 3, 2)
FOUR = Build(4, 512, 3, 2)


@pytest.fixture
def small_reference(monkeypatch):
    monkeypatch.setattr(multihead, "REFERENCE_ROWS", 8)
    monkeypatch.setattr(multihead, "REFERENCE_COLS", 32)


def pixel_sizes(beats):
    """Valid echoes of every pixel of a beat list."""
    sizes = []
    count = 0
    for beat in beats:
        count += Echo.unpack(beat.tdata).valid
        if beat.tuser & PIXEL_END:
            sizes.append(count)
            count = 0
    return sizes


def frame_starts(beats):
    return [cycle for beat, cycle in zip(beats, beat_cycles(beats))
            if beat.tuser & FRAME_START]


def reads(scene, addr):
    return [access for epoch in scene.epochs for access in epoch.apb
            if access.kind == "R" and access.addr == addr]


@pytest.mark.parametrize("build", [TWO, FOUR], ids=["two", "four"])
def test_isolation_checks_that_head_1_loses_nothing(build, small_reference):
    scene = build_scene("isolation", build, 61)
    assert scene.sink == "random 5 61"
    assert scene.drops and scene.lossless_heads == (1,)
    beats = scene.epochs[0].heads
    assert set(pixel_sizes(beats[0])) == {3}
    assert set(pixel_sizes(beats[1])) == {1}
    assert all(not heads for heads in beats[2:])
    assert len(frame_starts(beats[0])) == len(frame_starts(beats[1])) == 2

    # Head 1's drop count and drop interrupt read back as zero, head 0's
    # are left to the testbench.
    drop_total = reads(scene, regs.head_address(1, regs.DROP_TOTAL))
    assert [access.data for access in drop_total] == [0]
    assert not reads(scene, regs.head_address(0, regs.DROP_TOTAL))
    status = reads(scene, regs.IRQ_STATUS)[-1]
    assert status.mask & 1 << 9 and not status.mask & 1 << 8
    assert not status.data & 1 << 9

    # Equal weights and pool shares
    share = build.pool_pages // build.num_heads
    writes = {(access.addr, access.data) for access in scene.epochs[0].apb
              if access.kind == "W"}
    for head in (0, 1):
        assert (regs.head_address(head, regs.POOL_SHARE), share) in writes
        assert (regs.head_address(head, regs.EGRESS_WEIGHT), 1) in writes
        assert (regs.head_address(head, regs.SCHED_WEIGHT), 1) in writes


def test_isolation_runs_at_the_reference_rate(small_reference):
    scene = build_scene("isolation", TWO, 1)
    for beats in scene.epochs[0].heads:
        first, second = frame_starts(beats)
        assert (second - first) / (8 * 32) == pytest.approx(58.6, abs=0.1)
        assert len(pixel_sizes(beats)) == (8 + TWO.radius) * 32


def test_drop_counts_of_dropping_heads_are_refused(small_reference):
    scene = build_scene("isolation", TWO, 1)
    scene.epochs[0].apb.append(Access(
        "R", scene.epochs[0].apb[-1].cycle,
        regs.head_address(0, regs.DROP_TOTAL)))
    with pytest.raises(SceneError):
        run_scene(scene)


@pytest.mark.parametrize("build", [TWO, FOUR], ids=["two", "four"])
def test_stall_frame_survives_its_files(build, tmp_path):
    scene = build_scene("stall_frame", build, 3)
    write_scene(scene, tmp_path)
    again = read_scene(tmp_path)
    assert again.lossless_heads == scene.lossless_heads == \
        tuple(range(1, build.num_heads, 2))
    run_scene(again)
    assert again.records == scene.records
    assert again.stats == scene.stats


@pytest.mark.parametrize("build", [TWO, FOUR], ids=["two", "four"])
def test_stall_frame_covers_every_first_frame(build):
    scene = build_scene("stall_frame", build, 2)
    kind, start, release = scene.sink.split()
    assert kind == "stall"
    room = multihead.head_room(build)
    for head, beats in enumerate(scene.epochs[0].heads):
        cycles = beat_cycles(beats)
        first, second = frame_starts(beats)
        assert int(start) <= first and second >= int(release)
        before = [c for c in cycles if c < second]
        assert before[-1] < int(release)
        sizes = pixel_sizes([b for b, c in zip(beats, cycles) if c < second])
        if head % 2:
            assert sum(sizes) <= room
        else:
            assert sum(sizes) > room
            assert set(sizes) == {build.echoes}


def test_latency_heads_share_their_beat_timing(small_reference):
    scene = build_scene("latency_in_phase", Build(4, 512, 4, 2), 1)
    assert scene.latency and scene.sink == "always"
    timings = [[(beat.gap, beat.tuser) for beat in beats]
               for beats in scene.epochs[0].heads]
    assert all(timing == timings[0] for timing in timings)
    assert set(pixel_sizes(scene.epochs[0].heads[3])) == {4}


def test_multi_rate_heads_differ(monkeypatch):
    monkeypatch.setattr(multihead, "RATES", [
        (1.0, 6, 64, 2, 0, 0, 0),
        (1.65, 8, 32, 2, 1100, 0, 300),
        (2.6, 6, 24, 2, 2300, 30, 0),
        (4.0, 5, 16, 2, 500, 4, 2000),
    ])
    scene = build_scene("multi_rate", FOUR, 1)
    firsts = []
    intervals = []
    for head, beats in enumerate(scene.epochs[0].heads):
        starts = frame_starts(beats)
        assert len(starts) == 2
        firsts.append(starts[0])
        _, rows, cols, _, _, line_blank, frame_blank = multihead.RATES[head]
        blank = rows * line_blank + frame_blank
        intervals.append((starts[1] - starts[0] - blank) / (rows * cols))
    assert len(set(firsts)) == 4
    assert intervals[0] == pytest.approx(58.6, abs=0.5)
    assert intervals == sorted(intervals)


@pytest.mark.parametrize("name", ["r1_mixed", "r1_mixed_half"])
def test_r1_mixed_pixels(name):
    build = Build(4, 512, 3, 1)
    scene = build_scene(name, build, 1)
    for beats in scene.epochs[0].heads:
        assert set(pixel_sizes(beats)) == {1, 3}
    assert scene.latency == (name == "r1_mixed")
    assert scene.sink == ("always" if name == "r1_mixed" else "random 50 1")
    assert not scene.drops
    with pytest.raises(SceneError):
        build_scene(name, FOUR, 1)


@pytest.fixture
def small_bound(monkeypatch):
    monkeypatch.setattr(multihead, "BOUND_ROWS", 8)
    monkeypatch.setattr(multihead, "BOUND_COLS", 32)


@pytest.mark.parametrize("build", [Build(3, 512, 3, 2), Build(4, 512, 4, 2)],
                         ids=["three", "four"])
def test_final_bound_bursts_with_a_rotating_leader(build, small_bound):
    scene = multihead.build_final_bound("final_bound", build, 1)
    assert scene.sink == "always" and not scene.drops
    assert all(not line[0] for stats in scene.stats for line in stats[0])
    fast = 2 * build.num_heads
    bursts = []
    for beats in scene.epochs[0].heads:
        assert set(pixel_sizes(beats)) == {build.echoes}
        starts = pixel_starts(beats)
        assert len(starts) == 8 * 32
        for first in range(0, len(starts), multihead.BURST):
            burst = starts[first:first + multihead.BURST]
            assert all(second - first == fast
                       for first, second in zip(burst, burst[1:]))
        bursts.append(starts[::multihead.BURST])
        average = (starts[-multihead.BURST] - starts[0]) / (len(starts) - 8)
        assert average == pytest.approx(58.6, abs=0.1)

    # One head leads each burst, the others start together behind it.
    leaders = set()
    leads = set()
    for number, firsts in enumerate(zip(*bursts)):
        leader = firsts.index(min(firsts))
        others = {cycle for head, cycle in enumerate(firsts)
                  if head != leader}
        assert len(others) == 1
        leaders.add(leader)
        leads.add(others.pop() - firsts[leader])
        assert leader == number % build.num_heads
    assert leaders == set(range(build.num_heads))
    assert leads <= set(multihead.BOUND_LEADS) and len(leads) >= 8


def test_final_bound_one_head_keeps_its_bursts(small_bound):
    build = Build(1, 512, 3, 2)
    scene = multihead.build_final_bound("final_bound", build, 1)
    starts = pixel_starts(scene.epochs[0].heads[0])
    assert len(starts) == 8 * 32
    gaps = [second - first for first, second in zip(starts, starts[1:])]
    assert gaps.count(3) == len(gaps) - len(gaps) // multihead.BURST
