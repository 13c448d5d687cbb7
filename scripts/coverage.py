#!/usr/bin/env python3
"""RTL coverage report"""

import argparse
import collections
import re
import shutil
import subprocess
import sys

sys.dont_write_bytecode = True
from run_tests import ROOT, read_table  # noqa: E402

# Decision arms and plain blocks among the line points
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
BLOCKS = {"block"}
KINDS = {"lines", "branches", "both"}
RECORD = re.compile(r"C '(.*)' (\d+)")


def parse_points(path):
    """Return the points of a coverage data file as (fields, count)."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = RECORD.fullmatch(line)
        if not match:
            raise ValueError(f"{path} line {number}: unparsed record")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if not {"f", "l", "t"} <= fields.keys():
            raise ValueError(f"{path} line {number}: record without file, line or type")
        points.append((fields, int(match.group(2))))
    return points


def expand_lines(text):
    """Return the line numbers of a range list such as 54,61-63."""
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, problems):
    """Return the exclusions as (file, first, last, kind, reason)."""
    exclusions = []
    for number, words in read_table(path):
        where = f"{path.relative_to(ROOT)} line {number}"
        if len(words) < 5:
            problems.append(f"{where}: needs a file, a line or range, a kind, an anchor and a reason")
            continue
        name, span, kind, anchor = words[:4]
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
        if not match or kind not in KINDS:
            problems.append(f"{where}: bad range or kind (lines, branches or both)")
            continue
        if not (ROOT / name).is_file():
            problems.append(f"{where}: no file {name}")
            continue
        first = int(match.group(1))
        source = (ROOT / name).read_text(errors="replace").splitlines()

        # Refuse a range whose first line has moved away from its anchor
        if first > len(source) or anchor not in source[first - 1]:
            problems.append(f"{where}: line {first} of {name} no longer holds {anchor}")
            continue
        exclusions.append((name, first, int(match.group(2) or first), kind, " ".join(words[4:])))
    return exclusions


def percent(hit, total):
    """Return a percentage, or zero when there is nothing to measure."""
    return 100.0 * hit / total if total else 0.0


def cell(hit, total):
    """Return a table cell of hits, points and percentage."""
    share = f"{percent(hit, total):3.0f}%" if total else "   -"
    return f"{hit:5}/{total:<5} {share}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build-root", default="build/coverage")
    parser.add_argument("--runner-exit", type=int, required=True, help="exit code of the test runner")
    parser.add_argument("--target", type=float, required=True, help="percent of lines and of branches")
    parser.add_argument("--exclusions", default="lint/coverage_exclusions.txt")
    parser.add_argument("--cover-points", default="dv/cover_points.list")
    parser.add_argument("--tool", default="verilator_coverage")
    args = parser.parse_args()
    build_root = ROOT / args.build_root
    problems = []

    # Find the data of every test that ran
    results = build_root / "test_results.tsv"
    if not results.is_file():
        print(f"ERROR no test results in {args.build_root}", flush=True)
        print("0 passed, 1 failed", flush=True)
        return 1
    known = {words[0] for _, words in read_table(ROOT / "dv/known_issues.list")}
    data = []
    for line in results.read_text().splitlines():
        name, _, status = line.partition("\t")
        status = status.split("\t")[0]
        path = build_root / name / "coverage.dat"
        if path.is_file():
            data.append(path)
        elif status == "pass":
            problems.append(f"test {name} passed but wrote no coverage data")
        elif name in known:
            print(f"NOTE     {name} is a listed known issue and wrote no coverage data", flush=True)
    if args.runner_exit != 0:
        problems.append(f"the test runner exited with {args.runner_exit}")
    if not data:
        problems.append("no coverage data to merge")
    print(f"Merging the coverage data of {len(data)} tests", flush=True)

    # Merge the data and annotate the sources
    merged = build_root / "merged.dat"
    points = []
    if data:
        merged.unlink(missing_ok=True)
        shutil.rmtree(build_root / "annotated", ignore_errors=True)
        command = [args.tool, "--write", str(merged)] + [str(path) for path in data]
        annotate = [args.tool, "--annotate", str(build_root / "annotated"),
                    "--annotate-min", "1", str(merged)]
        try:
            if subprocess.run(command, cwd=ROOT).returncode != 0 or not merged.is_file():
                raise OSError("merging failed")
            if subprocess.run(annotate, cwd=ROOT, stdout=subprocess.DEVNULL).returncode != 0:
                problems.append("annotating the sources failed")
            points = parse_points(merged)
        except (OSError, ValueError) as error:
            problems.append(f"reading the coverage data: {error}")

    # Sort the points, joining the instances of each RTL line and arm
    lines = collections.defaultdict(dict)
    arms = collections.defaultdict(dict)
    cover_counts = collections.Counter()
    unknown = set()
    for fields, count in points:
        kind, name = fields["t"], fields["f"]
        if kind in ("user", "covergroup"):
            module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
            cover_counts[fields.get("h", "")] += count
            if kind == "user":
                cover_counts[f"{module}.{fields.get('o', '')}"] += count
            continue
        if kind not in ("line", "branch"):
            unknown.add(f"type {kind}")
            continue
        if not name.startswith("rtl/"):
            continue
        comment = fields.get("o", "")
        if comment not in ARMS | BLOCKS:
            unknown.add(f"kind {comment}")
            continue
        for number in expand_lines(fields.get("S", "")):
            lines[name][number] = lines[name].get(number, False) or count > 0
        if comment in ARMS:
            key = (int(fields["l"]), fields.get("n", ""), comment)
            arms[name][key] = arms[name].get(key, False) or count > 0

    problems += [f"unknown point {what}" for what in sorted(unknown)]

    # Apply the exclusions
    excluded_lines = collections.Counter()
    excluded_arms = collections.Counter()
    exclusions = []
    if (ROOT / args.exclusions).is_file():
        exclusions = read_exclusions(ROOT / args.exclusions, problems)
    else:
        problems.append(f"no exclusion list {args.exclusions}")
    for name, first, last, kind, reason in exclusions:
        span = range(first, last + 1)
        matched = 0
        if kind in ("lines", "both"):
            for number in [number for number in lines[name] if number in span]:
                del lines[name][number]
                excluded_lines[name] += 1
                matched += 1
        if kind in ("branches", "both"):
            for key in [key for key in arms[name] if key[0] in span]:
                del arms[name][key]
                excluded_arms[name] += 1
                matched += 1
        if not matched and points:
            problems.append(f"exclusion {name} {first}-{last} matches no point")
        print(f"Excluding {kind} of {name} {first}-{last}: {reason}")

    # Print the table
    print(f"{'RTL file':44} {'lines':>16} {'branches':>16} {'excluded':>9}")
    totals = [0, 0, 0, 0]
    for name in sorted(set(lines) | set(arms)):
        line_hit, line_total = sum(lines[name].values()), len(lines[name])
        arm_hit, arm_total = sum(arms[name].values()), len(arms[name])
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, arm_hit, arm_total))]
        print(f"{name:44} {cell(line_hit, line_total)} {cell(arm_hit, arm_total)} "
              f"{excluded_lines[name]:4}/{excluded_arms[name]:<4}")
    line_percent = percent(totals[0], totals[1])
    arm_percent = percent(totals[2], totals[3])
    print(f"{'total':44} {totals[0]:5}/{totals[1]:<5} {line_percent:5.1f}% "
          f"{totals[2]:5}/{totals[3]:<5} {arm_percent:5.1f}%", flush=True)

    # List the first holes of each file
    for name in sorted(set(lines) | set(arms)):
        holes = sorted({number for number, hit in lines[name].items() if not hit} |
                       {key[0] for key, hit in arms[name].items() if not hit})
        if holes:
            shown = ", ".join(str(number) for number in holes[:20])
            print(f"MISSED   {name} lines {shown}{' ...' if len(holes) > 20 else ''}")

    # Judge the totals and the measured files
    checks = []
    for label, value in (("lines", line_percent), ("branches", arm_percent)):
        passed = value >= args.target
        checks.append(passed)
        shortfall = "" if passed else f", short by {args.target - value:.1f} points"
        verdict = "PASS" if passed else "FAIL"
        print(f"{verdict:8} {label} {value:.1f}% against {args.target:.0f}%{shortfall}")
    read = set()
    for path in [depend for folder in data for depend in folder.parent.glob("V*__ver.d")]:
        read.update(word for word in path.read_text().split() if word.startswith("rtl/"))
    unmeasured = []
    for path in sorted((ROOT / "rtl").rglob("*.v")):
        name = str(path.relative_to(ROOT))
        if name in lines or name in arms:
            continue
        if name in read:
            print(f"NOTE     {name} was built but holds no line or branch point")
        else:
            print(f"FAIL     {name} has no coverage data: no test that ran builds it")
            unmeasured.append(name)
    checks.append(not unmeasured)

    # Check the required cover points
    required = []
    if (ROOT / args.cover_points).is_file():
        required = [words[0] for _, words in read_table(ROOT / args.cover_points)]
    else:
        problems.append(f"no cover point list {args.cover_points}")
    print(f"Checking {len(required)} required cover points"
          f"{' (the list names none yet)' if not required else ''}")
    for name in required:
        hit = cover_counts.get(name, 0) > 0
        checks.append(hit)
        if not hit:
            state = "never hit" if name in cover_counts else "missing from the data"
            print(f"FAIL     cover point {name} {state}")

    for problem in problems:
        print(f"ERROR {problem}")
    checks += [False] * len(problems)
    failed = checks.count(False)
    print(f"{len(checks) - failed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
