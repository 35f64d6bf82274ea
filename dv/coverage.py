#!/usr/bin/env python3
"""Merge the Verilator coverage of the unit and top-level runs and check it against the plan."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
RTL_LISTS = (ROOT / "rtl" / "bsu_rtl.f", ROOT / "rtl" / "bsu_hist.f")
UNIT_DIR = ROOT / "dv" / "unit"
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
PLAN = ROOT / "doc" / "test_plan.rst"
PLAN_SECTION = "Cover points"
THRESHOLD = 90.0

POINT_LINE = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)\s*$")


@dataclass
class Unit:
    """Counters of one RTL file, merged over instances, builds and runs."""
    lines: dict = field(default_factory=dict)
    branches: dict = field(default_factory=dict)
    waived_lines: set = field(default_factory=set)
    waived_branches: set = field(default_factory=set)


@dataclass
class Waiver:
    kind: str
    target: str
    first: int
    last: int
    reason: str
    where: str
    used: bool = False

    def covers(self, path, line):
        return self.kind == "lines" and self.target == path and self.first <= line <= self.last


@dataclass
class CoverPoint:
    name: str
    where: str
    count: int = 0
    runs: list = field(default_factory=list)


def rtl_path(path):
    """rtl/NAME.sv for a design file seen through any checkout, else None."""
    parts = Path(path).parts
    if len(parts) >= 2 and parts[-2] == "rtl":
        return f"rtl/{parts[-1]}"
    return None


def read_rtl_lists(paths):
    """Design files of every top, each once, in list order."""
    files = []
    for path in paths:
        for line in path.read_text().splitlines():
            line = line.split("//", 1)[0].strip()
            if line and not line.startswith(("+", "-")) and line not in files:
                files.append(line)
    return files


def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if part:
            name, _, value = part.partition("\x02")
            fields[name] = value
    return fields


def span_lines(span, line):
    """Source lines of a point: its S field (for example 110-115,131) or its own line."""
    if not span:
        return [line]
    lines = []
    for piece in span.split(","):
        first, _, last = piece.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_data(path):
    """Points of a Verilator coverage file as (fields, count); raises ValueError when unreadable."""
    points = []
    text = path.read_text(errors="replace").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(text[1:], 2):
        if not line.strip():
            continue
        match = POINT_LINE.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: cannot parse")
        points.append((parse_key(match["key"]), int(match["count"])))
    return points


def read_waivers(path):
    """Waivers as 'rtl/FILE.sv:FIRST[-LAST] | text of line FIRST | reason' or 'cover NAME | reason'."""
    waivers, problems, notes = [], [], []
    if not path.exists():
        return waivers, problems, notes
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path.name}:{number}"
        fields = [field.strip() for field in text.split(" | ")]
        cover = re.fullmatch(r"cover (\S+)", fields[0])
        if cover and len(fields) == 2 and fields[1]:
            waivers.append(Waiver("cover", cover[1], 0, 0, fields[1], where))
            continue
        match = re.fullmatch(r"(rtl/[\w.]+):(\d+)(?:-(\d+))?", fields[0])
        if not match or len(fields) != 3 or not all(fields):
            problems.append(f"{where}: expected 'rtl/FILE.sv:FIRST[-LAST] | line text | reason' "
                            f"or 'cover NAME | reason'")
            continue
        first, last = int(match[2]), int(match[3] or match[2])
        moved, note = anchor(match[1], first, fields[1])
        if moved is None:
            problems.append(f"{where}: {note}")
            continue
        if note:
            notes.append(f"{where}: {note}")
        waivers.append(Waiver("lines", match[1], moved, moved + last - first, fields[2], where))
    return waivers, problems, notes


def anchor(path, first, text):
    """Line that a waiver names, found again by its text when the file has moved on."""
    try:
        lines = (ROOT / path).read_text().splitlines()
    except OSError:
        return None, f"{path} does not exist"
    if 0 < first <= len(lines) and text in lines[first - 1]:
        return first, ""
    found = [index + 1 for index, line in enumerate(lines) if text in line]
    if len(found) == 1:
        return found[0], f"{path}:{first} has moved to line {found[0]}"
    return None, f"{path}:{first} no longer holds '{text}'"


def read_plan(path):
    """Names of the required cover points: first cells of the list-table under 'Cover points'."""
    lines = path.read_text().splitlines()
    names, inside = [], False
    for index, line in enumerate(lines):
        underline = index + 1 < len(lines) and re.fullmatch(r"([-=~^])\1{3,}", lines[index + 1])
        if underline and line.strip():
            inside = line.strip() == PLAN_SECTION
            continue
        if inside:
            match = re.match(r"\s*\* - ``([^`]+)``", line)
            if match:
                names.append(match[1])
    return names


def source_path(path):
    """Repository path of a source file seen through any checkout."""
    parts = Path(path).parts
    for top in ("rtl", "dv", "formal"):
        if top in parts:
            return "/".join(parts[len(parts) - 1 - parts[::-1].index(top):])
    return path


def cover_key(fields):
    """Key of a cover point or cover bin, merged over instances, builds and runs."""
    if fields.get("t") == "covergroup":
        return ("covergroup", fields.get("h", ""))
    return ("user", source_path(fields.get("f", "")), fields.get("o", ""))


def scan_run(path):
    """Cover points that one run hit; raises ValueError when the file is not a
    complete Verilator coverage file, which verilator_coverage would skip."""
    text = path.read_text(errors="replace")
    lines = text.splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path}: not a Verilator coverage file")
    if not text.endswith("\n") or len(lines) < 2:
        raise ValueError(f"{path}: cut short")
    hit = set()
    for number, line in enumerate(lines[1:], 2):
        match = POINT_LINE.match(line)
        if not match:
            if line.strip():
                raise ValueError(f"{path}:{number}: cannot parse")
            continue
        if int(match["count"]) and ("\x01t\x02user" in line or "\x01t\x02covergroup" in line):
            hit.add(cover_key(parse_key(match["key"])))
    return hit


def merge(files, merged):
    """Merged data file written by verilator_coverage, or None with the reason."""
    merged.parent.mkdir(parents=True, exist_ok=True)
    merged.unlink(missing_ok=True)
    command = ["verilator_coverage", "--write", str(merged)] + [str(path) for path in files]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=900)
    except (OSError, subprocess.TimeoutExpired) as error:
        return f"verilator_coverage did not run: {error}"
    if result.returncode != 0 or not merged.exists():
        return f"verilator_coverage failed: {(result.stdout + result.stderr).strip()[-400:]}"
    return None


def collect(points, design, waivers):
    units = {path: Unit() for path in design}
    covers = {}
    for fields, count in points:
        kind = fields.get("t")
        if kind in ("covergroup", "user"):
            key = cover_key(fields)
            if kind == "covergroup":
                point = CoverPoint(fields.get("h", ""), source_path(fields.get("f", "")))
            else:
                point = CoverPoint(fields.get("o", ""), f"{key[1]}:{fields.get('l', '')}")
            covers.setdefault(key, point).count += count
            continue
        path = rtl_path(fields.get("f", ""))
        line = int(fields.get("l", 0))
        if path in units and kind in ("line", "branch"):
            # Statement blocks count lines only; every other point is one arm of a decision
            # (if, else, elsif, case item, either side of ?:) and counts its lines as well.
            unit = units[path]
            for number in span_lines(fields.get("S"), line):
                unit.lines[number] = unit.lines.get(number, 0) + count
            if fields.get("o") != "block":
                arm = (line, int(fields.get("n", 0)), fields.get("o", ""))
                unit.branches[arm] = unit.branches.get(arm, 0) + count

    # Waivers take uncovered lines and arms out of the totals
    for path, unit in units.items():
        for waiver in waivers:
            for number, count in unit.lines.items():
                if count == 0 and waiver.covers(path, number):
                    unit.waived_lines.add(number)
                    waiver.used = True
            for arm, count in unit.branches.items():
                if count == 0 and waiver.covers(path, arm[0]):
                    unit.waived_branches.add(arm)
                    waiver.used = True
    return units, covers


def ratio(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures(unit):
    lines = [n for n in unit.lines if n not in unit.waived_lines]
    arms = [a for a in unit.branches if a not in unit.waived_branches]
    line_hit = sum(1 for n in lines if unit.lines[n])
    arm_hit = sum(1 for a in arms if unit.branches[a])
    return line_hit, len(lines), arm_hit, len(arms)


def ranges(numbers):
    spans, numbers = [], sorted(numbers)
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return [f"{a}" if a == b else f"{a}-{b}" for a, b in spans]


def check_points(required, covers, waivers):
    """(rows of the point table, problems); a row names the runs that hit the point."""
    rows, problems = [], []
    for pattern in required:
        matched = [point for key, point in sorted(covers.items())
                   if fnmatch.fnmatchcase(point.name, pattern)]
        if not matched:
            problems.append(f"cover point {pattern}: not found in the coverage data")
            rows.append((pattern, "missing", ""))
            continue
        for point in matched:
            waiver = next((w for w in waivers if w.kind == "cover"
                           and fnmatch.fnmatchcase(point.name, w.target)), None)
            if point.count:
                status = f"hit {point.count}"
                where = ", ".join(point.runs[:2]) + (" ..." if len(point.runs) > 2 else "")
            elif waiver:
                waiver.used = True
                status, where = "waived", waiver.where
            else:
                status, where = "not hit", point.where
                problems.append(f"cover point {point.name} ({point.where}): not hit")
            rows.append((point.name, status, where))
    return rows, problems


def source_line(path, number):
    try:
        return (ROOT / path).read_text().splitlines()[number - 1].strip()
    except (OSError, IndexError):
        return ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=str(ROOT / "build"),
                        help="folder of make test: coverage/ and hist/coverage/ of the top levels, "
                        "unit/*/coverage/")
    parser.add_argument("--threshold", type=float, default=THRESHOLD,
                        help="line and branch percentage each file and the total must reach")
    parser.add_argument("--waivers", default=str(WAIVERS))
    parser.add_argument("--plan", default=str(PLAN), help="document with the cover point table")
    parser.add_argument("--annotate", action="store_true",
                        help="also write annotated sources into coverage/report/annotate")
    parser.add_argument("--runs", metavar="PATTERN", action="append", default=[],
                        help="list every run that hits the points matching PATTERN")
    args = parser.parse_args()
    build = Path(args.build_dir).resolve()
    report_dir = build / "coverage" / "report"
    problems = []

    # Data of every run, the suppressor's top level, the engine's and the units
    runs = []
    for folder, label in ((build / "coverage", ""), (build / "hist" / "coverage", "engine ")):
        found = [(f"{label}{path.stem}", path) for path in sorted(folder.glob("*.dat"))]
        if not found:
            problems.append(f"no top-level coverage data in {folder}")
        runs += found
    for makefile in sorted(UNIT_DIR.glob("*/Makefile")):
        unit = makefile.parent.name
        found = sorted((build / "unit" / unit / "coverage").glob("*.dat"))
        if not found:
            problems.append(f"no coverage data of unit {unit} in {build / 'unit' / unit}")
        runs += [(f"unit {unit} {path.stem}", path) for path in found]

    # Every run file must parse, because the merge skips what it cannot read
    hits = defaultdict(list)
    readable = []
    for name, path in runs:
        try:
            for key in scan_run(path):
                hits[key].append(name)
            readable.append((name, path))
        except (OSError, ValueError) as error:
            problems.append(f"run data unreadable: {error}")
    runs = readable
    top_count = sum(1 for name, path in runs if not name.startswith("unit "))
    files = [path for name, path in runs]

    merged = report_dir / "merged.dat"
    points = []
    if files:
        failure = merge(files, merged)
        if failure:
            problems.append(failure)
        else:
            try:
                points = read_data(merged)
            except (OSError, ValueError) as error:
                problems.append(f"merged report unreadable: {error}")
            if args.annotate:
                subprocess.run(["verilator_coverage", "--annotate", str(report_dir / "annotate"),
                                str(merged)], capture_output=True)

    waivers, waiver_problems, waiver_notes = read_waivers(Path(args.waivers))
    problems += waiver_problems
    design = read_rtl_lists(RTL_LISTS)
    units, covers = collect(points, design, waivers)
    for key, runs_of_point in hits.items():
        if key in covers:
            covers[key].runs = runs_of_point

    # Line and branch figures
    out = [f"Coverage of {top_count} top-level and {len(runs) - top_count} unit runs", "",
           f"{'file':32s} {'lines':>15s} {'branches':>15s}"]
    totals = [0, 0, 0, 0]
    details = []
    for path in design:
        unit = units[path]
        if points and not unit.lines and not unit.branches:
            # A package of types, constants and elaboration-time functions has no
            # statement that runs, so it is listed as such instead of failing.
            if path.endswith("_pkg.sv"):
                out.append(f"{path:32s} no statement that runs (package)")
                continue
            problems.append(f"{path}: no line or branch points in the merged report")
        line_hit, line_total, arm_hit, arm_total = figures(unit)
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, arm_hit, arm_total))]
        line_pct, arm_pct = ratio(line_hit, line_total), ratio(arm_hit, arm_total)
        out.append(f"{path:32s} {line_pct:6.1f}% {line_hit:4d}/{line_total:<4d}"
                   f" {arm_pct:6.1f}% {arm_hit:4d}/{arm_total:<4d}")
        if line_pct < args.threshold:
            problems.append(f"{path}: line coverage {line_pct:.1f}% below {args.threshold:g}%")
        if arm_pct < args.threshold:
            problems.append(f"{path}: branch coverage {arm_pct:.1f}% below {args.threshold:g}%")

        missed = [n for n, count in unit.lines.items() if not count and n not in unit.waived_lines]
        arms = sorted(a for a, count in unit.branches.items()
                      if not count and a not in unit.waived_branches)
        if missed or arms:
            details.append(f"{path}")
            for span in ranges(missed):
                first = int(span.split("-")[0])
                details.append(f"  line   {span:10s} {source_line(path, first)[:90]}")
            for line, column, arm in arms:
                details.append(f"  branch {line}:{column} {arm:9s} {source_line(path, line)[:80]}")
    line_pct, arm_pct = ratio(totals[0], totals[1]), ratio(totals[2], totals[3])
    out.append(f"{'total':32s} {line_pct:6.1f}% {totals[0]:4d}/{totals[1]:<4d}"
               f" {arm_pct:6.1f}% {totals[2]:4d}/{totals[3]:<4d}")
    if points and line_pct < args.threshold:
        problems.append(f"total line coverage {line_pct:.1f}% below {args.threshold:g}%")
    if points and arm_pct < args.threshold:
        problems.append(f"total branch coverage {arm_pct:.1f}% below {args.threshold:g}%")

    # Cover points of the plan
    plan = Path(args.plan)
    required = read_plan(plan) if plan.exists() else []
    if not required:
        problems.append(f"no cover points listed under '{PLAN_SECTION}' in {plan}")
    rows, point_problems = check_points(required, covers, waivers) if points else ([], [])
    problems += point_problems
    out += ["", "Cover points of the plan"]
    out += [f"  {name:52s} {status:12s} {where}" for name, status, where in rows]
    others = [point for key, point in sorted(covers.items())
              if not any(fnmatch.fnmatchcase(point.name, p) for p in required)]
    if others:
        out += ["", "Cover points outside the plan"]
        out += [f"  {point.name:52s} {f'hit {point.count}' if point.count else 'not hit':12s} "
                f"{', '.join(point.runs[:2]) if point.runs else point.where}" for point in others]

    for pattern in args.runs:
        out += ["", f"Runs that hit {pattern}"]
        for key, point in sorted(covers.items()):
            if fnmatch.fnmatchcase(point.name, pattern):
                out += [f"  {point.name}: {', '.join(point.runs) if point.runs else 'none'}"]

    if waiver_notes:
        out += ["", "Waivers whose lines have moved"] + [f"  {note}" for note in waiver_notes]
    stale = [w for w in waivers if not w.used]
    if stale:
        out += ["", "Waivers that matched nothing uncovered (can go)"]
        out += [f"  {w.where}: {w.target}" for w in stale]
    if details:
        out += ["", "Uncovered lines and branch arms"] + details

    out += [""]
    if problems:
        out += [f"coverage FAILED: {len(problems)} problems"] + [f"  {p}" for p in problems]
    else:
        out += ["coverage PASSED"]
    text = "\n".join(out)
    report_dir.mkdir(parents=True, exist_ok=True)
    (report_dir / "report.txt").write_text(text + "\n")
    print(text)
    print(f"report: {report_dir / 'report.txt'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
