#!/usr/bin/env python3
"""RTL coverage report"""

import argparse
import collections
import re
import shlex
import shutil
import subprocess
import sys

sys.dont_write_bytecode = True
from run_tests import ROOT, read_table  # noqa: E402

# Point kinds that Verilator writes with line coverage and user covers
LINE_KINDS = {"block", "if", "else", "elsif", "case", "cond_then", "cond_else"}
ARM_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
EXCLUDE_KINDS = {"lines", "branches", "both"}
RECORD = re.compile(r"C '(.*)' (\d+)")

# Names under which a missed target can stand in the known-issues list
KNOWN_LINES = "coverage_lines"
KNOWN_BRANCHES = "coverage_branches"


def parse_points(path):
    """Return the points of a coverage data file as (fields, count)."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = RECORD.fullmatch(line)
        if not match:
            raise ValueError(f"{path.name} line {number}: unparsed record")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if not {"f", "l", "t"} <= fields.keys():
            raise ValueError(f"{path.name} line {number}: record without file, line or type")
        points.append((fields, int(match.group(2))))
    return points


def expand_lines(text):
    """Return the line numbers of a range list such as 54,61-63."""
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def unit_of(name):
    """Return the unit of an RTL file: its folder under rtl/, or top for the top level."""
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "top"


def read_exclusions(path, problems):
    """Return the exclusions as (file, first, last, kind, reason, where)."""
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        where = f"{path.relative_to(ROOT)} line {number}"
        try:
            words = shlex.split(line, comments=True)
        except ValueError as error:
            problems.append(f"{where}: {error}")
            continue
        if not words:
            continue
        if len(words) < 5:
            problems.append(f"{where}: needs a file, a kind, a first and a last text, and a reason")
            continue
        name, kind, first_text, last_text = words[:4]
        if kind not in EXCLUDE_KINDS:
            problems.append(f"{where}: kind {kind} is not lines, branches or both")
            continue
        if not (ROOT / name).is_file():
            problems.append(f"{where}: no file {name}")
            continue
        source = (ROOT / name).read_text(errors="replace").splitlines()

        # Find the range by its text, so that it follows the code when lines move
        starts = [index for index, text in enumerate(source) if first_text in text]
        if len(starts) != 1:
            problems.append(f"{where}: {name} holds '{first_text}' {len(starts)} times, not once")
            continue
        first = starts[0]
        last = first
        if last_text != "-":
            ends = [index for index in range(first, len(source)) if last_text in source[index]]
            if not ends:
                problems.append(f"{where}: no '{last_text}' in {name} after '{first_text}'")
                continue
            last = ends[0]
        exclusions.append((name, first + 1, last + 1, kind, " ".join(words[4:]), where))
    return exclusions


def percent(hit, total):
    """Return a percentage, or zero when there is nothing to measure."""
    return 100.0 * hit / total if total else 0.0


def cell(hit, total):
    """Return a table cell of hits, points and percentage."""
    share = f"{percent(hit, total):5.1f}%" if total else "     -"
    return f"{hit:6}/{total:<6} {share}"


def merge(tool, data, merged, problems, keep=()):
    """Merge the data files into one, then delete them; return True on success."""
    output = merged.with_suffix(".new")
    output.unlink(missing_ok=True)
    command = [tool, "--write", str(output)] + [str(path) for path in data]
    try:
        code = subprocess.run(command, cwd=ROOT).returncode
    except OSError as error:
        problems.append(f"merging failed: {error}")
        return False
    if code != 0 or not output.is_file():
        problems.append(f"merging failed: {tool} exited with {code}")
        return False
    output.replace(merged)
    for path in data:
        if path not in keep:
            path.unlink()
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build-root", default="build/coverage")
    parser.add_argument("--runner-exit", type=int, help="exit code of the test runner, when it ran here")
    parser.add_argument("--target", type=float, required=True, help="percent of lines and of branches")
    parser.add_argument("--exclusions", default="lint/coverage_exclusions.txt")
    parser.add_argument("--cover-points", default="dv/cover_points.list")
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--holes", type=int, default=20, help="missed lines shown per file")
    parser.add_argument("--merged-only", action="store_true", help="judge the merged data of an earlier run again")
    parser.add_argument("--add", action="store_true", help="add the new data to the merged data of earlier runs")
    parser.add_argument("--prune", action="store_true", help="delete the builds once the data is judged")
    args = parser.parse_args()
    build_root = ROOT / args.build_root
    problems = []
    known = {words[0]: " ".join(words[1:]) for _, words in read_table(ROOT / "dv/known_issues.list")}

    # Take the data of the tests that passed, and drop the rest
    results = build_root / "test_results.tsv"
    if not results.is_file() and not args.merged_only:
        print(f"ERROR no test results in {args.build_root}", flush=True)
        print("0 passed, 1 failed", flush=True)
        return 1
    data = []
    passed = 0
    merged = build_root / "merged.dat"
    listing = build_root / "merged_tests.txt"
    for line in [] if args.merged_only else results.read_text().splitlines():
        name, _, status = line.partition("\t")
        status = status.split("\t")[0]
        path = build_root / name / "coverage.dat"
        if status == "pass":
            passed += 1
            if path.is_file():
                data.append(path)
            else:
                problems.append(f"test {name} passed but wrote no coverage data")
        else:
            note = "a listed known issue" if name in known else "not listed as a known issue"
            print(f"NOTE     {name} ended with {status} ({note}), so its data is left out", flush=True)
            path.unlink(missing_ok=True)
    if args.runner_exit not in (None, 0):
        problems.append(f"the test runner exited with {args.runner_exit}")

    # Merge the new data, and the earlier merge only when asked to add to it
    points = []
    if args.merged_only:
        ready = merged.is_file() and listing.is_file()
        print(f"Judging {args.build_root}/merged.dat again, from the tests in {listing.name}", flush=True)
        if not ready:
            problems.append("no merged data of an earlier run")
    else:
        earlier = []
        if args.add and merged.is_file() and listing.is_file():
            earlier = listing.read_text().split()
            print(f"Adding to the merged data of {len(earlier)} earlier tests", flush=True)
        elif args.add:
            print("No merged data of earlier runs to add to", flush=True)
        print(f"Merging the coverage data of {len(data)} of {passed} passing tests", flush=True)
        names = earlier + [path.parent.name for path in data if path.parent.name not in earlier]
        listing.unlink(missing_ok=True)
        ready = bool(data) and merge(args.tool, ([merged] if earlier else []) + data, merged, problems,
                                     keep=[merged])
        if not data:
            problems.append("no coverage data to merge")
            if not earlier:
                merged.unlink(missing_ok=True)
        if ready:
            listing.write_text("".join(f"{name}\n" for name in names))
    if ready:
        try:
            points = parse_points(merged)
        except ValueError as error:
            problems.append(f"reading the merged data: {error}")
        shutil.rmtree(build_root / "annotated", ignore_errors=True)
        annotate = [args.tool, "--annotate", str(build_root / "annotated"), "--annotate-min", "1", str(merged)]
        if subprocess.run(annotate, cwd=ROOT, stdout=subprocess.DEVNULL).returncode != 0:
            problems.append("annotating the sources failed")

    # Sort the points, joining the instances of each RTL line and arm
    lines = collections.defaultdict(dict)
    arms = collections.defaultdict(dict)
    cover_counts = collections.Counter()
    unknown = set()
    for fields, count in points:
        kind, name, comment = fields["t"], fields["f"], fields.get("o", "")
        if kind == "user":
            module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
            cover_counts[fields.get("h", "")] += count
            cover_counts[f"{module}.{comment}"] += count
            continue
        if kind not in ("line", "branch"):
            unknown.add(f"type {kind}")
            continue
        if not name.startswith("rtl/"):
            continue
        if comment not in LINE_KINDS or (kind == "branch" and comment not in ARM_KINDS):
            unknown.add(f"{kind} kind {comment}")
            continue
        for number in expand_lines(fields.get("S", "")):
            lines[name][number] = lines[name].get(number, False) or count > 0

        # Verilator gives the arms of if and ?: as branch points and case items as line points
        if kind == "branch" or comment == "case":
            key = (int(fields["l"]), fields.get("n", ""), comment)
            arms[name][key] = arms[name].get(key, False) or count > 0
    problems += [f"unknown coverage point {what}" for what in sorted(unknown)]

    # Apply the exclusions; an excluded point that was hit means the reason is wrong
    excluded_lines = collections.Counter()
    excluded_arms = collections.Counter()
    exclusions = []
    if (ROOT / args.exclusions).is_file():
        exclusions = read_exclusions(ROOT / args.exclusions, problems)
    else:
        problems.append(f"no exclusion list {args.exclusions}")
    for name, first, last, kind, reason, where in exclusions:
        print(f"Excluding {kind} of {name} {first}-{last}: {reason}")

        # A file without data fails on its own below
        if name not in lines and name not in arms:
            continue
        span = range(first, last + 1)
        matched = 0
        hit = []
        if kind in ("lines", "both"):
            for number in [number for number in lines[name] if number in span]:
                if lines[name].pop(number):
                    hit.append(f"line {number}")
                excluded_lines[name] += 1
                matched += 1
        if kind in ("branches", "both"):
            for key in [key for key in arms[name] if key[0] in span]:
                if arms[name].pop(key):
                    hit.append(f"{key[2]} arm of line {key[0]}")
                excluded_arms[name] += 1
                matched += 1
        if not matched:
            problems.append(f"{where}: {name} {first}-{last} matches no coverage point")
        if hit:
            problems.append(f"{where}: excluded {', '.join(hit[:4])} of {name} ran in a test")

    # Print the files, then the units, then the totals
    names = sorted(set(lines) | set(arms))
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    print(f"{'RTL file':44} {'lines':>20} {'branches':>20} {'excluded':>9}")
    for name in names:
        counts = (sum(lines[name].values()), len(lines[name]), sum(arms[name].values()), len(arms[name]))
        units[unit_of(name)] = [a + b for a, b in zip(units[unit_of(name)], counts)]
        print(f"{name:44} {cell(*counts[:2])} {cell(*counts[2:])} {excluded_lines[name]:4}/{excluded_arms[name]:<4}")
    print(f"{'unit':44} {'lines':>20} {'branches':>20}")
    totals = [0, 0, 0, 0]
    for unit in sorted(units, key=lambda unit: percent(units[unit][0], units[unit][1])):
        totals = [a + b for a, b in zip(totals, units[unit])]
        print(f"{unit:44} {cell(*units[unit][:2])} {cell(*units[unit][2:])}")
    line_percent = percent(totals[0], totals[1])
    arm_percent = percent(totals[2], totals[3])
    print(f"{'total':44} {cell(*totals[:2])} {cell(*totals[2:])}", flush=True)

    # List the first holes of each file
    for name in names:
        holes = sorted({number for number, hit in lines[name].items() if not hit} |
                       {key[0] for key, hit in arms[name].items() if not hit})
        if holes:
            shown = ", ".join(str(number) for number in holes[:args.holes])
            print(f"MISSED   {name} lines {shown}{' ...' if len(holes) > args.holes else ''}")

    # Judge the totals against the target
    checks = []
    known_failed = 0
    for label, value, total, issue in (("lines", line_percent, totals[1], KNOWN_LINES),
                                       ("branches", arm_percent, totals[3], KNOWN_BRANCHES)):
        if not total:
            problems.append(f"the report has no {label}")
            continue
        if value >= args.target:
            note = " (listed as a known issue, now met)" if issue in known else ""
            print(f"PASS     {label} {value:.1f}% against {args.target:.0f}%{note}")
            checks.append(True)
        elif issue in known:
            print(f"FAIL     {label} {value:.1f}% against {args.target:.0f}% (known issue: {known[issue]})")
            known_failed += 1
        else:
            print(f"FAIL     {label} {value:.1f}% against {args.target:.0f}%, short by {args.target - value:.1f} points")
            checks.append(False)

    # Every RTL file with procedural code and every unit must be in the report
    measured_units = set(units)
    for path in sorted((ROOT / "rtl").rglob("*.v")):
        name = str(path.relative_to(ROOT))
        if name in lines or name in arms:
            continue
        if not re.search(r"\b(always|initial)\b", path.read_text(errors="replace")):
            print(f"NOTE     {name} has no procedural block, so it holds no line or branch point")
        else:
            print(f"FAIL     {name} has no coverage data: no test that passed builds it")
            checks.append(False)
    for folder in sorted(path for path in (ROOT / "rtl").iterdir() if path.is_dir() and any(path.glob("*.v"))):
        if folder.name not in measured_units:
            problems.append(f"the report has no section for unit {folder.name}")

    # Check the required cover points
    required = []
    if (ROOT / args.cover_points).is_file():
        required = [words[0] for _, words in read_table(ROOT / args.cover_points)]
    else:
        problems.append(f"no cover point list {args.cover_points}")
    if not required:
        problems.append(f"{args.cover_points} names no cover point")
    if points and not any(fields["t"] == "user" for fields, _ in points):
        problems.append("the data holds no cover property")
    missed = 0
    for name in required:
        count = cover_counts.get(name, 0)
        if count > 0:
            checks.append(True)
            continue
        state = "never hit" if name in cover_counts else "missing from the data"
        if name in known:
            print(f"FAIL     cover point {name} {state} (known issue: {known[name]})")
            known_failed += 1
        else:
            print(f"FAIL     cover point {name} {state}")
            checks.append(False)
        missed += 1
    print(f"Checked {len(required)} required cover points, {len(required) - missed} hit")

    # Delete the builds once judged
    if args.prune:
        for build in {path.parent for path in build_root.glob("*/V*.mk")}:
            shutil.rmtree(build)

    # Report the disk left in use, then the counts
    size = sum(path.stat().st_size for path in build_root.rglob("*") if path.is_file())
    print(f"Coverage folder {args.build_root} holds {size / 2**20:.0f} MiB", flush=True)
    for problem in problems:
        print(f"ERROR {problem}")
    checks += [False] * len(problems)
    failed = checks.count(False)
    if known_failed:
        print(f"{known_failed} known issues failed as listed")
    print(f"{len(checks) - failed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
