#!/usr/bin/env python3
"""Planted faults"""

import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants.tsv"
SEED = ROOT / "scripts/mutants.seed"
WORK = ROOT / "build/mutants"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]
HEADER = ("# Deliberate test bugs. Each row is applied to a copy of the tree under build/mutants/<id>/,\n"
          "# never to the design, and the named test must fail on that copy. A row whose last column\n"
          "# begins with \"plants nothing:\" changes a constant to the value it already has, so it is not run.\n")
UNIT_FOLDERS = {"page_writer": "rtl/pgw"}
CPU_SECONDS = {}
MAX_WAIVERS = 2
REQUIRED_FAULTS = 30

# A row whose last column begins with this text stays in the table but plants no fault, so it is not run
PLANTS_NOTHING = "plants nothing:"

# Limits of an equivalence proof: CPU seconds of each of its processes, and wall seconds in all
PROOF_CPU_SECONDS = 1200
PROOF_WALL_SECONDS = 7200

# A row whose last column begins with this text is settled by the SymbiYosys job it names
PROOF = "sby "

# Lines that hold logic, and the names that mark control logic
SKIP_LINE = re.compile(r"^\s*(//|`|module\b|input\b|output\b|inout\b|integer\b|localparam\b"
                       r"|parameter\b|genvar\b|function\b|task\b|for\b|case\b|always\b|initial\b|\.)")
DECLARATION = re.compile(r"^\s*(wire|reg)\b[^=]*;")
LOGIC_LINE = re.compile(r"(<=|=|\bif\s*\()")
CONTROL_NAME = re.compile(r"(valid|ready|state|busy|full|empty|count|ptr|req|grant|ack|stall|pending"
                          r"|flag|_en\b|enable|sel|last|hit|done|start|stop|lock|credit|push|pop|free"
                          r"|_ce\b|ren\b|wen\b)", re.I)


def load_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def random_source(name):
    """Write a byte stream derived from the committed seed and a purpose; return its path."""
    # Stretch the short seed with SHA-256, because shuf reads many bytes of its random source and a
    # separate stream per purpose keeps one draw from repeating another.
    WORK.mkdir(parents=True, exist_ok=True)
    seed = SEED.read_bytes()
    digest = hashlib.sha256(seed + name.encode()).digest()
    path = WORK / ("random_" + hashlib.sha256(name.encode()).hexdigest()[:16] + ".bin")
    blocks = [hashlib.sha256(digest + count.to_bytes(4, "big")).digest() for count in range(2048)]
    path.write_bytes(b"".join(blocks))
    return path


def shuffle(items, count, purpose):
    """Draw count items with shuf from a fixed random source."""
    if not items:
        return []
    source = random_source(purpose)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:-1]


LITERAL = re.compile(r"^(\d+)?\s*'[sS]?([bBoOdDhH])\s*([0-9a-fA-F_]+)$")
REPLICATION = re.compile(r"^\{[^{}]+\{\s*1'b([01])\s*\}\s*\}$")
CONSTANT_PART = re.compile(r"\s*(?:(?:localparam|parameter|integer|signed)\s+|\[[^\]]*\]\s*)*([A-Za-z_]\w*)\s*=\s*(.+)$",
                           re.S)


def constant_kind(value, names):
    """Return "zero" or "ones" when a constant expression is all zeros or all ones of its width."""
    value = value.strip()
    while value.startswith("(") and value.endswith(")") and value.count("(") == 1:
        value = value[1:-1].strip()
    if value in names:
        return names[value]
    if re.fullmatch(r"\d+", value):
        return "zero" if int(value) == 0 else None
    if value in ("~0", "-1"):
        return "ones"
    match = REPLICATION.match(value)
    if match:
        return "zero" if match.group(1) == "0" else "ones"
    match = LITERAL.match(value)
    if not match:
        return None
    digits = match.group(3).replace("_", "")
    number = int(digits, {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(2).lower()])
    if number == 0:
        return "zero"
    if match.group(1) and number == (1 << int(match.group(1))) - 1:
        return "ones"
    return None


def declared_constants(text, names):
    """Add the localparams and parameters of a source text to names, as name to constant kind."""
    text = re.sub(r"//[^\n]*", "", text)
    for statement in re.findall(r"\b(?:localparam|parameter)\b([^;]*);", text):
        depth, start, parts = 0, 0, []
        for index, char in enumerate(statement):
            depth += {"(": 1, "{": 1, "[": 1, ")": -1, "}": -1, "]": -1}.get(char, 0)
            if char == "," and depth == 0:
                parts.append(statement[start:index])
                start = index + 1
        parts.append(statement[start:])
        for part in parts:
            match = CONSTANT_PART.match(part)
            if match:
                names[match.group(1)] = constant_kind(match.group(2), names)
    return names


def include_constants():
    """Return the constants of the shared include files."""
    names = {}
    for path in sorted((ROOT / "rtl").glob("**/*.vh")):
        declared_constants(path.read_text(errors="replace"), names)
    return names


INCLUDE_CONSTANTS = include_constants()
FILE_CONSTANTS = {}


def constants_of(path):
    """Return the constants that a source file sees: the include files' and its own."""
    if path not in FILE_CONSTANTS:
        FILE_CONSTANTS[path] = declared_constants(path.read_text(errors="replace"), dict(INCLUDE_CONSTANTS))
    return FILE_CONSTANTS[path]


def assigned_name(text):
    match = re.match(r"\s*(?:assign\s+)?([A-Za-z_][A-Za-z0-9_]*)", text)
    return match.group(1) if match else ""


def classify(text):
    if re.search(r"\bif\s*\(|\?", text):
        return "control"
    return "control" if CONTROL_NAME.search(assigned_name(text)) else "data"


def condition_span(text):
    """Return the span of the condition of an if on this line, or None."""
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    depth, start = 0, match.end() - 1
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return start + 1, index
    return None


def assignment_rhs(text):
    """Return the span of the right-hand side of an assignment, or None."""
    match = re.match(r"(\s*(?:assign\s+)?[A-Za-z_][\w\[\]:+\-* ]*?\s*(?:<=|=)\s*)(.+?)(;\s*)$", text)
    if not match or re.match(r"\s*(if|for|while)\b", text):
        return None
    return match.end(1), match.end(2)


def operators(line, names=None):
    """Return the applicable faults of a line as (name, new text), leaving its comment alone."""
    names = INCLUDE_CONSTANTS if names is None else names
    text, mark, comment = line.partition("//")
    text = text.rstrip() if mark else text
    tail = line[len(text):]
    faults = []
    span = condition_span(text)
    if span:
        faults.append(("invert condition", text[:span[0]] + "!(" + text[span[0]:span[1]] + ")" + text[span[1]:]))
    for name, pattern, replacement in [
        ("== to !=", r"==", "!="),
        ("!= to ==", r"!=", "=="),
        ("&& to ||", r"&&", "||"),
        ("|| to &&", r"\|\|", "&&"),
        ("& to |", r"(?<![&|~])&(?![&])", "|"),
        ("| to &", r"(?<![&|~])\|(?![|])", "&"),
        ("+ to -", r"(?<![+:])\+(?![:+])", "-"),
        ("< to <=", r" < ", " <= "),
        ("off by one", r"(?<![\w'.])(\d+)(?![\w'])", None),
    ]:
        match = re.search(pattern, text)
        if not match:
            continue
        new = str(int(match.group(1)) + 1) if replacement is None else replacement
        faults.append((name, text[:match.start()] + new + text[match.end():]))
    rhs = assignment_rhs(text)
    if rhs:
        # A stuck value equal to the constant already there would plant nothing
        kind = constant_kind(text[rhs[0]:rhs[1]], names)
        if kind != "zero":
            faults.append(("stuck at 0", text[:rhs[0]] + "0" + text[rhs[1]:]))
        if kind != "ones":
            faults.append(("stuck at 1", text[:rhs[0]] + "~0" + text[rhs[1]:]))
    return [(name, new + tail) for name, new in faults if new != text]


def candidates(unit):
    folder = ROOT / UNIT_FOLDERS.get(unit, f"rtl/{unit}")
    lines = []
    for path in sorted(folder.glob("*.v")):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            if "\t" in text or SKIP_LINE.match(code) or DECLARATION.match(code):
                continue
            if not LOGIC_LINE.search(code):
                continue
            if operators(text, constants_of(path)):
                lines.append((f"{path.relative_to(ROOT)}:{number}", text, classify(text)))
    return lines


def draw(args):
    rows = load_table()
    used = {(row["file"], row["line"]) for row in rows}
    pool = [item for item in candidates(args.unit) if tuple(item[0].split(":")) not in used]
    control = args.control if args.control is not None else (args.count + 1) // 2
    added = []
    for kind, count in [("control", control), ("data", args.count - control)]:
        names = [place for place, _, item_kind in pool if item_kind == kind]
        if len(names) < count:
            sys.exit(f"mutants: {args.unit} has only {len(names)} {kind} lines for {count} rows")
        for place in shuffle(names, count, f"lines:{args.unit}:{kind}:{len(rows)}"):
            text = next(item[1] for item in pool if item[0] == place)
            faults = operators(text, constants_of(ROOT / place.split(":")[0]))
            choice = shuffle([name for name, _ in faults], 1, f"operator:{place}")[0]
            new = dict(faults)[choice]
            file, line = place.split(":")
            added.append({"unit": args.unit, "file": file, "line": line, "kind": kind,
                          "old": text, "new": new, "test": args.test, "waiver": ""})
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    with TABLE.open("a") as handle:
        for offset, row in enumerate(added):
            row["id"] = f"M{next_id + offset:02d}"
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
            print(f"drew {row['id']} {row['kind']:7} {row['file']}:{row['line']}: {row['new'].strip()}")
    return 0


def run_one(row):
    """Apply one row to a copy of the tree and run its test; return the outcome."""
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns(".git", "build", "build_*"))
    target = copy / row["file"]
    if not target.exists():
        return "line gone"
    lines = target.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        # Follow a line that moved, as long as its text is still unique in the file
        matches = [number for number, text in enumerate(lines) if text == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    lines[index] = row["new"]
    target.write_text("\n".join(lines))

    # A row that names a proof job is settled by the miter in that job, which compares the original
    # with the copy from reset on
    if row["waiver"].startswith(PROOF):
        job = (ROOT / row["waiver"].split()[1]).read_text()
        config = WORK / f"{row['id']}.sby"
        config.write_text(job.replace("GOLD", str(ROOT)).replace("GATE", str(copy)))
        # Limit the CPU time of each solver process rather than the wall time alone, because the
        # planted faults run at a low priority and a loaded machine can stretch their wall time
        # many times over
        with open(WORK / f"{row['id']}.log", "w") as handle:
            process = subprocess.Popen(["prlimit", f"--cpu={PROOF_CPU_SECONDS}", "sby", "-f",
                                        "-d", str(WORK / f"{row['id']}_sby"), str(config)],
                                       cwd=WORK, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
            timer = threading.Timer(PROOF_WALL_SECONDS, os.killpg, [process.pid, signal.SIGKILL])
            timer.start()

            # Wait here rather than in Popen, so that the CPU time of the job and its solvers is known
            _, status, usage = os.wait4(process.pid, 0)
            timed_out = not timer.is_alive()
            timer.cancel()
        CPU_SECONDS[row["id"]] = ("equivalence", usage.ru_utime + usage.ru_stime)
        if timed_out:
            return "undecided"
        return "equivalent" if os.waitstatus_to_exitcode(status) == 0 else "not proved"

    # Keep the shared compiler cache of the main tree
    environment = dict(os.environ, CCACHE_DIR=str(ROOT / "build/ccache"))
    log = WORK / f"{row['id']}.log"
    with open(log, "w") as handle:
        subprocess.run([sys.executable, "scripts/run_tests.py", "--only", row["test"], "--jobs", "1"],
                       cwd=copy, env=environment, stdout=handle, stderr=subprocess.STDOUT)
    results = copy / "build/test_results.tsv"
    fields = results.read_text().split("\t") if results.exists() else []
    status = fields[1] if len(fields) > 1 else "no result"
    if len(fields) >= 7:
        CPU_SECONDS[row["id"]] = ("test", float(fields[6]), float(fields[4]))
    return {"fail": "killed", "pass": "survived", "build": "not built", "timeout": "timed out"}.get(status, status)


def plants_nothing(row):
    return row["waiver"].startswith(PLANTS_NOTHING)


def run(args):
    if not TABLE.exists():
        print("mutants: dv/mutants.tsv is missing")
        print("0 passed, 1 failed")
        return 1
    table = load_table()
    print(HEADER, end="")
    failed = 0

    # Count the real faults and the waivers of the whole table
    real = [row for row in table if not plants_nothing(row)]
    waivers = sum(1 for row in real if row["waiver"] and not row["waiver"].startswith(PROOF))
    print(f"mutants: the table holds {len(real)} real faults, {waivers} of them waived, and "
          f"{len(table) - len(real)} rows that plant nothing")
    if len(real) < REQUIRED_FAULTS:
        print(f"mutants: {len(real)} real faults, fewer than the {REQUIRED_FAULTS} required")
        failed += 1
    if waivers > MAX_WAIVERS:
        print(f"mutants: {waivers} waivers, more than the {MAX_WAIVERS} allowed")
        failed += 1

    # Pick the rows to run, and name the ones that plant nothing
    rows = table
    if args.ids:
        unknown = sorted(set(args.ids) - {row["id"] for row in table})
        if unknown:
            print(f"mutants: no such rows: {' '.join(unknown)}")
            failed += 1
        rows = [row for row in table if row["id"] in args.ids]
    for row in rows:
        if plants_nothing(row):
            print(f"mutants: {row['id']} not run, {row['waiver']}")
    rows = [row for row in rows if not plants_nothing(row)]

    # Run the rows, a few at a time
    outcomes = {}
    print(f"mutants: running {len(rows)} rows, {args.jobs} at a time", flush=True)
    started = time.time()
    # Start the rows that rebuild the top level first, because they take longest
    ordered = sorted(rows, key=lambda row: not row["test"].startswith("top_"))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, row): row["id"] for row in ordered}
        for future in concurrent.futures.as_completed(futures):
            outcomes[futures[future]] = future.result()
            print(f"mutants: {futures[future]} {outcomes[futures[future]]}", flush=True)
    killed = 0
    print(f"{'id':4} {'unit':12} {'kind':8} {'test':24} {'outcome':10} place")
    for row in rows:
        outcome = outcomes[row["id"]]
        if outcome in ("killed", "equivalent"):
            killed += 1
        elif outcome == "survived" and row["waiver"]:
            outcome = "waived"
        else:
            failed += 1
        print(f"{row['id']:4} {row['unit']:12} {row['kind']:8} {row['test']:24} {outcome:10} "
              f"{row['file']}:{row['line']}")
        if outcome == "waived":
            print(f"     waiver: {row['waiver']}")
    builds = sum(entry[1] for entry in CPU_SECONDS.values() if entry[0] == "test")
    runs = sum(entry[2] for entry in CPU_SECONDS.values() if entry[0] == "test")
    proofs = sum(entry[1] for entry in CPU_SECONDS.values() if entry[0] == "equivalence")
    print(f"mutants: CPU time {builds:.0f} s in test builds, {runs:.0f} s in test runs and {proofs:.0f} s in "
          f"equivalence proofs, over {time.time() - started:.0f} s of wall time")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append rows for one unit")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--test", required=True, help="test that should catch the rows")
    draw_parser.add_argument("--control", type=int, help="rows in control logic (default: half)")
    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--ids", nargs="*", default=[])
    run_parser.add_argument("-j", "--jobs", type=int, default=3)
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
