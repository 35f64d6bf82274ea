"""Histogram scenes: every one generates, reads back and re-checks."""

import os

import numpy as np
import pytest

from bsu_hist_model.__main__ import main
from bsu_hist_model.arith import RANGE_MAX
from bsu_hist_model.build import Build
from bsu_hist_model.model import run_scene
from bsu_hist_model.scene import read_scene, write_scene
from bsu_hist_model.scenes import SCENES, build_scene
from bsu_hist_model.scenes.review import reflector_positions

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..",
                                    ".."))
REGRESSION = os.path.join(ROOT, "dv", "tests", "hist_regression.txt")
DEFAULT = Build()
# The ends of every parameter, in builds the engine accepts
EDGE_BUILDS = [Build(1, 8, 256, 1, 64), Build(4, 32, 1024, 4, 1024)]


def regression_runs():
    runs = []
    with open(REGRESSION, encoding="ascii") as handle:
        for line in handle:
            words = line.split()
            if words and not words[0].startswith("#"):
                runs.append(words)
    return runs


@pytest.mark.parametrize("name", list(SCENES))
def test_scene_round_trip(name, tmp_path):
    scene = build_scene(name, DEFAULT, 1)
    folder = tmp_path / name
    write_scene(scene, folder)
    again = read_scene(folder)
    run_scene(again)
    assert again.expect == scene.expect
    assert again.stats == scene.stats
    assert again.errors == scene.errors
    assert any(part for head in scene.expect for part in head)


@pytest.mark.parametrize("build", EDGE_BUILDS, ids=lambda b: b.tag())
@pytest.mark.parametrize("name", ["random", "errors", "overflow",
                                  "review_hr3", "review_hr5", "reconfig"])
def test_scene_at_edge_builds(name, build):
    scene = build_scene(name, build, 2)
    assert len(scene.expect) == build.num_heads


def test_command_line(tmp_path, capsys):
    folder = str(tmp_path / "errors")
    assert main(["gen", "errors", folder, "--heads", "1", "--group", "8",
                 "--bins", "256", "--echoes", "2", "--max-cols", "64"]) == 0
    assert main(["check", folder]) == 0
    assert capsys.readouterr().out.strip().endswith("ok")
    with open(os.path.join(folder, "expect0.txt"), "a",
              encoding="ascii") as handle:
        handle.write("00000000 1\n")
    assert main(["check", folder]) == 1
    assert main(["list"]) == 0


def test_regression_names_known_scenes_and_legal_builds():
    runs = regression_runs()
    assert runs
    for words in runs:
        assert words[0] in SCENES
        Build(*(int(value) for value in words[1:6]))
        int(words[6])


def lane_echoes(scene, head=0):
    """Valid echo beats of a head, per pixel."""
    pixels = [[]]
    for part in scene.expect[head]:
        for tdata, tuser in part:
            if tdata >> 30 & 1:
                pixels[-1].append(tdata)
            if tuser & 1:
                pixels.append([])
    return pixels[:-1]


def test_hr1_has_no_phantom_echoes():
    build = DEFAULT
    pixels = lane_echoes(build_scene("review_hr1", build, 1))
    for number, echoes in enumerate(pixels):
        if number % build.group % 2:
            assert echoes == [], f"pixel {number} reports ambient light"
    assert sum(1 for echoes in pixels if echoes) >= build.group // 2


def test_hr2_width_grows_and_range_stays():
    build = DEFAULT
    pixels = lane_echoes(build_scene("review_hr2", build, 1))
    for row, position in enumerate(reflector_positions(build)):
        group = pixels[row * build.group:(row + 1) * build.group]
        strongest = [max(echoes, key=lambda e: e >> 14 & 0x3FF)
                     for echoes in group if echoes]
        assert len(strongest) >= build.group // 2
        # Far beyond saturation the survivors run out on the pulse's leading
        # edge, up to three sigma (6 bins) before its center. A window
        # position would be W / 2 bins further off again.
        for tdata in strongest:
            assert abs((tdata & RANGE_MAX) - position) <= 6
        widths = [tdata >> 24 & 0x1F for tdata in strongest]
        assert widths[-1] > widths[0] and max(widths) >= 3
        assert strongest[-1] >> 29 & 1


def test_hr4_keeps_up_without_errors():
    scene = build_scene("review_hr4", DEFAULT, 1)
    (line,) = scene.stats[0][0]
    assert scene.errors[0] == (0,) * 7
    assert line[:2] == (0, 0) and line[6] == 64


def test_overflow_scene_counts():
    scene = build_scene("overflow", DEFAULT, 1)
    causes = [[line[1] for line in part if line[0]]
              for part in scene.stats[0]]
    assert causes == [[6], [6], [6], []]
    assert [band[0] for band in scene.bands] == [0, 1, 2]
    reads = [access.data for epoch in scene.epochs[:3]
             for access in epoch.apb if access.kind == "R"]
    assert reads == [0x62, 1] * 3


def test_echo_limit_keeps_nearer_ties():
    build = DEFAULT
    pixels = lane_echoes(build_scene("echo_limit", build, 1))
    first = [[tdata & RANGE_MAX for tdata in echoes] for echoes in pixels[:5]]
    # One echo each: the nearest of three equal surfaces, then a stronger
    # surface that replaces it
    assert first[0] == [59] and first[2][0] > 140
    assert len(first[1]) == 1 and first[1][0] >= 240


def test_random_scenes_differ_by_seed():
    one = build_scene("random", DEFAULT, 1)
    two = build_scene("random", DEFAULT, 2)
    assert one.expect != two.expect
    assert np.array_equal(
        np.array([len(p) for h in one.expect for p in h]),
        np.array([len(p) for h in build_scene("random", DEFAULT, 1).expect
                  for p in h]))
