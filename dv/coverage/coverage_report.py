#!/usr/bin/env python3
"""Merge the coverage data of the test runs, judge rtl/ line and branch coverage and the cover points."""

import argparse
import fnmatch
import re
import subprocess
import sys
from pathlib import Path

POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY_RE = re.compile(r"^\s*(line|branch|user)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)")
COVER_RE = re.compile(r"\b(\w+)\s*:\s*cover\s+property\b")
COVERGROUP_RE = re.compile(r"^\s*covergroup\s+(\w+)\s*;", re.MULTILINE)
DESIGN_TYPES = ("line", "branch")
AREA_GAP = 5
AREA_COUNT = 15


def fail(message):
    sys.exit(f"coverage: {message}")


def run(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"{' '.join(command)} failed:\n{result.stdout}{result.stderr}")
    return result.stdout


def read_points(path):
    points = []
    for number, text in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = POINT_RE.match(text)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        if not {"f", "l", "t"} <= fields.keys():
            fail(f"{path}:{number}: point without file, line or type")
        points.append((fields, int(match.group(2))))
    return points


def write_points(path, points):
    with open(path, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            out.write(f"C '{key}' {count}\n")


def read_exclusions(path):
    exclusions = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split(None, 2)
        if len(words) < 3 or words[0] not in ("file", "lines", "cover", "bin"):
            fail(f"{path}:{number}: expected 'file|lines|cover|bin TARGET REASON'")
        kind, target = words[0], words[1]
        first, last = 0, 0
        if kind == "lines":
            match = re.fullmatch(r"(.+):(\d+)-(\d+)", target)
            if not match:
                fail(f"{path}:{number}: expected FILE:FIRST-LAST")
            target, first, last = match.group(1), int(match.group(2)), int(match.group(3))
        exclusions.append({"kind": kind, "target": target, "first": first, "last": last,
                           "where": f"{path}:{number}", "used": 0})
    return exclusions


def excluded(fields, exclusions, points_file):
    for rule in exclusions:
        if rule["kind"] == "bin":
            continue
        if rule["kind"] == "cover":
            hit = fields["f"] == points_file and fields.get("o") == rule["target"]
        elif rule["kind"] == "file":
            hit = fnmatch.fnmatch(fields["f"], rule["target"])
        else:
            hit = fields["f"] == rule["target"] and rule["first"] <= int(fields["l"]) <= rule["last"]
        if hit:
            rule["used"] += 1
            return rule
    return None


def uncovered_areas(points):
    lines = {}
    for fields, count in points:
        if fields["t"] in DESIGN_TYPES and count == 0:
            lines.setdefault(fields["f"], []).append(int(fields["l"]))
    areas = []
    for file, numbers in lines.items():
        numbers.sort()
        start, end, size = numbers[0], numbers[0], 0
        for number in numbers:
            if number - end > AREA_GAP:
                areas.append((size, f"{file}:{start}-{end}"))
                start, size = number, 0
            end, size = number, size + 1
        areas.append((size, f"{file}:{start}-{end}"))
    return sorted(areas, key=lambda area: (-area[0], area[1]))[:AREA_COUNT]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="coverage directory, holding data/")
    parser.add_argument("--results", required=True, help="test status and log directory")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True, help="cover-point source file")
    parser.add_argument("--stimulus", required=True, help="stimulus covergroup source file")
    parser.add_argument("--line-min", type=float, required=True)
    parser.add_argument("--branch-min", type=float, required=True)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    build = Path(args.dir)
    results = Path(args.results)
    problems = []

    # Test outcomes, as make test counts them
    data_files = []
    outcomes = {}
    for test in args.tests:
        status_file = results / f"{test}.status"
        status = status_file.read_text().strip() if status_file.exists() else "NOT-RUN"
        outcomes[status] = outcomes.get(status, 0) + 1
        data = build / "data" / f"{test}.dat"
        if data.exists():
            data_files.append(str(data))
        note = "" if data.exists() else ", no coverage data"
        if status not in ("PASS", "FIXED"):
            print(f"{status} {test} (log {results}/{test}.log{note})")
    failed = outcomes.get("FAIL", 0) + outcomes.get("NOT-RUN", 0)
    if failed:
        problems.append(f"{failed} tests failed or did not run")
    if not data_files:
        fail("no coverage data")
    print("tests: " + ", ".join(f"{count} {status}" for status, count in sorted(outcomes.items())))
    print(f"coverage: {len(data_files)} of {len(args.tests)} runs merged")

    # Merge per source point. Hierarchy and parameter suffixes are dropped so
    # that unit and top-level runs of one RTL line count as one point.
    run(["verilator_coverage", "--write", str(build / "merged.dat")] + data_files)
    exclusions = read_exclusions(args.exclusions)
    kept, dropped = [], 0
    stimulus = {}
    for fields, count in read_points(build / "merged.dat"):
        if fields["f"] == args.stimulus and fields["t"] == "covergroup":
            name = fields.get("h", "").replace("__vlAnonCG_", "", 1)
            stimulus[name] = stimulus.get(name, 0) + count
            continue
        design = fields["f"].startswith("rtl/") and fields["t"] in DESIGN_TYPES
        cover = fields["f"] == args.points and fields["t"] == "user"
        if not (design or cover):
            continue
        if excluded(fields, exclusions, args.points):
            dropped += 1
            continue
        module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
        fields["page"] = fields.get("page", "").split("/", 1)[0] + "/" + module
        fields["h"] = module
        kept.append((fields, count))
    for rule in exclusions:
        if rule["kind"] == "bin" and rule["target"] in stimulus:
            rule["used"] += 1
    for rule in exclusions:
        if not rule["used"]:
            problems.append(f"exclusion at {rule['where']} matches nothing")
    write_points(build / "design_points.dat", kept)
    run(["verilator_coverage", "--write", str(build / "design.dat"),
         str(build / "design_points.dat")])
    design = read_points(build / "design.dat")

    # Figures from verilator_coverage
    summary = run(["verilator_coverage", "--report", "summary,hier", str(build / "design.dat")])
    (build / "summary.txt").write_text(summary)
    run(["verilator_coverage", "--annotate", str(build / "annotated"), "--annotate-min", "1",
         "--annotate-points", str(build / "design.dat")])
    figures = {}
    for text in summary.splitlines():
        match = SUMMARY_RE.match(text)
        if match and match.group(1) not in figures:
            figures[match.group(1)] = (float(match.group(2)), match.group(3), match.group(4))
    for kind, minimum in (("line", args.line_min), ("branch", args.branch_min)):
        if kind not in figures or figures[kind][2] == "0":
            fail(f"no {kind} figure in the verilator_coverage summary")
        percent, hit, total = figures[kind]
        print(f"{kind:<7} {percent:5.1f}% ({hit}/{total}) over rtl/, target {minimum:g}%")
        if percent < minimum:
            problems.append(f"{kind} coverage {percent:.1f}% below {minimum:g}%")
    print(f"excluded {dropped} points, see {args.exclusions}")

    # Cover points, every label in the source must be in the data
    counts = {}
    for fields, count in design:
        if fields["t"] == "user":
            counts[fields["o"]] = counts.get(fields["o"], 0) + count
    names = COVER_RE.findall(Path(args.points).read_text())
    waived = {rule["target"]: rule for rule in exclusions if rule["kind"] == "cover"}
    hits = 0
    print("cover points:")
    for name in names:
        if name in waived:
            print(f"  excluded {name} ({waived[name]['where']})")
        elif name not in counts:
            print(f"  NO-DATA  {name}")
            problems.append(f"cover point {name} was never built")
        elif counts[name] == 0:
            print(f"  MISSED   {name}")
            problems.append(f"cover point {name} missed")
        else:
            hits += 1
            print(f"  hit      {name} {counts[name]}")
    print(f"cover points hit: {hits} of {len(names)}")

    # Stimulus bins, every covergroup in the source must be in the data
    groups = COVERGROUP_RE.findall(Path(args.stimulus).read_text())
    waived_bins = {rule["target"]: rule for rule in exclusions if rule["kind"] == "bin"}
    print("stimulus bins:")
    total_hit, total_bins = 0, 0
    for group in groups:
        names = sorted(name for name in stimulus if name.split(".", 1)[0] == group)
        if not names:
            print(f"  NO-DATA  {group}")
            problems.append(f"covergroup {group} was never built")
            continue
        hit = 0
        for name in names:
            if name in waived_bins:
                print(f"  excluded {name} ({waived_bins[name]['where']})")
            elif stimulus[name] == 0:
                print(f"  MISSED   {name}")
                problems.append(f"stimulus bin {name} missed")
            else:
                hit += 1
        print(f"  {group}: {hit} of {len(names)} bins hit")
        total_hit += hit
        total_bins += len(names)
    print(f"stimulus bins hit: {total_hit} of {total_bins}")

    print("largest uncovered areas (missed points, file:lines):")
    for size, area in uncovered_areas(design):
        print(f"  {size:4d}  {area}")
    print(f"annotated source in {build}/annotated, per-module figures in {build}/summary.txt")

    if problems:
        print("coverage: FAIL")
        for problem in problems:
            print(f"  {problem}")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
