"""Scene generation, the scene files and the regression list."""

import os

import pytest

from bsu_model.__main__ import main
from bsu_model.build import Build
from bsu_model.fields import Echo
from bsu_model.model import beat_cycles, run_scene
from bsu_model.scene import read_scene, write_scene
from bsu_model.scenes import SCENES, build_scene, burst_echoes, flush_bursts
from bsu_model.scenes.physical import masked_shares

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..",
                                    ".."))
REGRESSION = os.path.join(ROOT, "dv", "tests", "regression.txt")
CASES = os.path.join(ROOT, "dv", "tests", "cases")
DEFAULT = Build(1, 512, 3, 2)
FULL_SIZE = ("full_rate", "isolation", "latency_in_phase")
OTHER_BUILDS = ("two_heads", "latency_slow_head", "multi_rate", "stall_frame",
                "r1_mixed", "r1_mixed_half", "rate_isolation",
                "rate_isolation_spare", "burst_starve", "burst_starve_equal",
                *(shape.name for shape in burst_echoes.SHAPES),
                # Runs at the flushed-center limit of three and four heads
                *(case.name for case in flush_bursts.CASES if case.counts))
# Scenes whose frames are all cut before any center is scored
NO_RECORDS = ("cut_run",)
SMALL_SCENES = [name for name in SCENES
                if name not in FULL_SIZE + OTHER_BUILDS]


def regression_lines():
    lines = []
    with open(REGRESSION, encoding="ascii") as handle:
        for line in handle:
            words = line.split()
            if words and not words[0].startswith("#"):
                lines.append(words)
    return lines


def files_of(folder):
    contents = {}
    for name in sorted(os.listdir(folder)):
        with open(os.path.join(folder, name), encoding="ascii") as handle:
            contents[name] = handle.read()
    return contents


@pytest.mark.parametrize("name", SMALL_SCENES)
def test_scene_survives_its_files(name, tmp_path):
    scene = build_scene(name, DEFAULT, 1)
    write_scene(scene, tmp_path)
    again = read_scene(tmp_path)
    run_scene(again)
    assert again.records == scene.records
    assert again.stats == scene.stats
    assert [a.line() for e in again.epochs for a in e.apb] == \
        [a.line() for e in scene.epochs for a in e.apb]
    if name in NO_RECORDS:
        assert not any(scene.records[0]) and any(scene.stats[0])
    else:
        assert any(scene.records[0])


def test_scalar_path_gives_the_same_scene():
    for name in ("random", "physical", "errors"):
        fast = build_scene(name, DEFAULT, 3)
        slow = build_scene(name, DEFAULT, 3)
        run_scene(slow, vectorized=False)
        assert slow.records == fast.records
        assert slow.stats == fast.stats


def test_generation_is_repeatable(tmp_path):
    first = tmp_path / "first"
    second = tmp_path / "second"
    for folder in (first, second):
        assert main(["gen", "random", str(folder), "--seed", "9"]) == 0
    assert files_of(first) == files_of(second)


def test_list(capsys):
    assert main(["list"]) == 0
    assert capsys.readouterr().out.split() == list(SCENES)


def test_regression_list():
    lines = regression_lines()
    assert lines
    for words in lines:
        assert words[0] in SCENES
        assert len(words) in (6, 7)
        if len(words) == 7:
            assert words[6] == "later"
        Build(*(int(value) for value in words[1:5]))
    assert {words[0] for words in lines} == set(SCENES)


@pytest.mark.parametrize("words", [w for w in regression_lines()
                                   if w[0] not in FULL_SIZE],
                         ids=lambda words: "_".join(words[:6]))
def test_regression_scene_generates(words, tmp_path):
    args = ["gen", words[0], str(tmp_path), "--heads", words[1],
            "--max-cols", words[2], "--echoes", words[3], "--radius",
            words[4], "--seed", words[5]]
    assert main(args) == 0
    heads = int(words[1])
    for head in range(heads):
        assert (tmp_path / f"expect{head}.txt").exists()
    assert (tmp_path / "control.txt").read_text().startswith("watchdog ")


def test_full_rate_timing():
    scene = build_scene("full_rate", DEFAULT, 1)
    beats = scene.epochs[0].heads[0]
    frame = [beat for beat in beats if beat.tuser & 4]
    assert len(frame) == 1
    cycles = 0
    pixels = 0
    started = False
    for beat in beats:
        if beat.tuser & 4:
            started = True
        if started:
            cycles += beat.gap + 1
            pixels += beat.tuser & 1
    assert pixels == 512 * 128
    assert 58.0 <= cycles / pixels <= 59.0
    assert scene.watchdog > cycles


def test_labels_cover_every_echo():
    scene = build_scene("physical", DEFAULT, 2)
    labelled = {(l.frame, l.row, l.col, l.echo_index) for l in scene.labels}
    frame = -1
    count = 0
    row = col = 0
    for beat in scene.epochs[0].heads[0]:
        if beat.tuser & 4:
            frame += 1
            row = col = count = 0
        if frame >= 0 and Echo.unpack(beat.tdata).valid:
            assert (frame, row, col, count) in labelled
        count += 1
        if beat.tuser & 1:
            count = 0
            col += 1
            if beat.tuser & 2:
                row += 1
                col = 0
    assert {l.label for l in scene.labels} == {"halo", "true"}


@pytest.mark.parametrize("radius", [1, 2])
def test_physical_scenes_meet_the_masking_targets(radius):
    # The scenes draw halos from the programmed kernel, so the specified
    # algorithm must reach the targets on them.
    for seed in (1, 2, 3):
        scene = build_scene("physical", Build(1, 512, 3, radius), seed)
        shares = masked_shares(scene)
        halo_masked, halos = shares["halo"]
        true_masked, trues = shares["true"]
        assert halos > 50 and trues > 500
        assert halo_masked >= 0.97 * halos
        assert true_masked <= 0.01 * trues


def test_two_heads_overlap():
    scene = build_scene("two_heads", Build(2, 512, 3, 2), 1)
    spans = []
    for beats in scene.epochs[0].heads:
        cycles = beat_cycles(beats)
        spans.append((cycles[0], cycles[-1]))
    assert spans[1][0] < spans[0][1] and spans[0][0] < spans[1][1]
    assert [line[:2] for line in scene.stats[1][0]] == [
        (0, 0), (1, 4), (0, 0), (0, 0), (1, 2), (0, 0)]
    assert all(line[0] == 0 for line in scene.stats[0][0])


def test_other_heads_stay_quiet():
    scene = build_scene("random", Build(2, 512, 3, 2), 4)
    assert scene.epochs[0].heads[1] == []
    assert scene.records[1] == [[]]


@pytest.mark.parametrize("name", sorted(os.listdir(CASES)))
def test_fixed_cases_match_the_model(name, tmp_path):
    folder = os.path.join(CASES, name)
    written = read_scene(folder)
    scene = read_scene(folder)
    run_scene(scene)
    assert scene.records == written.records
    assert scene.stats == written.stats


def pack(row, col, echo_index, range_bin, amp, width, pileup, ghost,
         confidence, last):
    return (range_bin | amp << 14 | width << 24 | pileup << 29 | ghost << 30
            | confidence << 31 | col << 41 | row << 51 | echo_index << 61
            | last << 63)


def test_hand_worked_case():
    # Aggressor at (2, 4): pile-up, width 25, I = 3000, range 1000.
    # (2, 5): KERNEL[11] = 20, dr 5, w 128, F = 7_680_000, F x M = 184_320_000
    #         A 175 is a ghost at confidence 128, A 176 is not (127), and
    #         range 1009 is past the gate of 8.
    # (2, 3): KERNEL[12] = 10, dr 0, F = 7_650_000, A 0 gives 255.
    # (3, 4): dr 8 is inside the gate but WTABLE[2] = 0, so F = 0.
    # (4, 6): KERNEL[0] = 5, F = 3_825_000, L(F x M) = 210, L(20) = 34: 144.
    # The second frame has margin 0: A 0 gives 128 and still a ghost.
    flag = [
        pack(0, 0, 0, 1000, 50, 2, 0, 0, 0, 1),
        pack(2, 3, 0, 1000, 0, 2, 0, 1, 255, 1),
        pack(2, 4, 0, 1000, 1023, 25, 1, 0, 0, 1),
        pack(2, 5, 0, 1005, 175, 3, 0, 1, 128, 0),
        pack(2, 5, 1, 1005, 176, 3, 0, 0, 127, 0),
        pack(2, 5, 2, 1009, 100, 3, 0, 0, 0, 1),
        pack(3, 4, 0, 1008, 30, 2, 0, 0, 0, 1),
        pack(4, 6, 0, 1000, 20, 2, 0, 1, 144, 1),
    ]
    no_margin = [
        pack(0, 0, 0, 1000, 50, 2, 0, 0, 0, 1),
        pack(2, 3, 0, 1000, 0, 2, 0, 1, 128, 1),
        pack(2, 4, 0, 1000, 1023, 25, 1, 0, 0, 1),
        pack(2, 5, 0, 1005, 175, 3, 0, 0, 0, 0),
        pack(2, 5, 1, 1005, 176, 3, 0, 0, 0, 0),
        pack(2, 5, 2, 1009, 100, 3, 0, 0, 0, 1),
        pack(3, 4, 0, 1008, 30, 2, 0, 0, 0, 1),
        pack(4, 6, 0, 1000, 20, 2, 0, 0, 0, 1),
    ]
    scene = read_scene(os.path.join(CASES, "hand_worked"))
    assert scene.records == [[flag + no_margin]]
    assert scene.stats == [[[(0, 0, 8, 1, 3, 0, 0), (0, 0, 8, 1, 1, 0, 0)]]]
    run_scene(scene)
    assert scene.records == [[flag + no_margin]]
