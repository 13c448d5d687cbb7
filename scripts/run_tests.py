#!/usr/bin/env python3
"""Test runner"""

import argparse
import hashlib
import os
import pathlib
import queue
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent

# Shares of the step limit at which the longest build or run is reported, and fails the list
STEP_LIMIT_WARN = 50
STEP_LIMIT_FAIL = 75

# Coverage builds differ in their options, so they never share a folder with plain builds
COVERAGE = os.environ.get("COVERAGE") == "1" or "COVERAGE=1" in os.environ.get("MAKEFLAGS", "").split()


def read_table(path):
    """Return the rows of a whitespace table, without comments."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append((number, line.split()))
    return rows


def find_sources(build):
    """Return the file list arguments of a build, named after its top, and whether it has a C++ main."""
    lists = sorted(ROOT.glob(f"dv/**/{build}.f"))
    if lists:
        return f"-f {lists[0].relative_to(ROOT)}", ".cpp" in lists[0].read_text()
    benches = sorted(ROOT.glob(f"dv/**/{build}.sv"))
    if not benches:
        return None, False
    bench = benches[0].relative_to(ROOT)
    shared = bench.parent / "sim.f"
    if not (ROOT / shared).exists():
        shared = pathlib.Path("dv/sim.f")
    return f"-f {shared} {bench}", False


# Process groups of the steps in flight
ACTIVE = set()


def stop_group(pid):
    """Kill a step with every process it started."""
    try:
        os.killpg(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def stop_all(number, _frame):
    """Kill the steps in flight when the runner is stopped, because each runs in a session of its own."""
    for pid in list(ACTIVE):
        stop_group(pid)
    os._exit(128 + number)


def run_make(target, variables, log, timeout):
    """Run one make recipe into a log; return its exit code (None on time-out), wall and CPU seconds."""
    command = ["make", "--no-print-directory", "-C", str(ROOT), target]
    command += [f"{name}={value}" for name, value in variables.items()]
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
        ACTIVE.add(process.pid)
        timer = threading.Timer(timeout, stop_group, [process.pid])
        timer.start()

        # Wait here rather than in Popen, so that the CPU time of make and its children is known
        _, status, usage = os.wait4(process.pid, 0)
        timed_out = not timer.is_alive()
        timer.cancel()
        ACTIVE.discard(process.pid)
        process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (None if timed_out else process.returncode), time.time() - start, cpu


def build_key(test):
    """Name the build a test needs; tests with the same build and parameters share it."""
    text = " ".join([test["build"]] + sorted(test["params"]))
    suffix = "_coverage" if COVERAGE else ""
    return test["build"] + "_" + hashlib.sha256(text.encode()).hexdigest()[:10] + suffix


def make_variables(test, sim, build_root):
    return {
        "SIM": sim,
        "BUILD_ROOT": build_root,
        "TEST": build_key(test),
        "TEST_NAME": test["name"],
        "TOP": test["build"],
        "SOURCES": test["sources"],
        "PARAMS": " ".join(test["params"]),
        "PLUSARGS": " ".join(test["plusargs"]),
        "SEED": test["seed"],
        "HARNESS": "1" if test["harness"] else "",
    }


def next_test(waiting, builds, condition):
    """Take the first waiting test that can start now, and whether its worker makes its build.

    A test whose build another worker is still making is passed over, so that the worker runs
    something else meanwhile. Returns None once no test is left."""
    with condition:
        while waiting:
            for index, test in enumerate(waiting):
                build = builds.get(build_key(test))
                if build is None or build["done"].is_set():
                    break
            else:
                condition.wait()
                continue
            waiting.pop(index)
            if build is None:
                builds[build_key(test)] = {"done": threading.Event(), "ok": False}
            return test, build is None
        return None


def build_once(test, owner, sim, timeout, build_root, builds, condition):
    """Make a test's build if this worker owns it; return the build's record once it is done."""
    with condition:
        build = builds[build_key(test)]
    if owner:
        try:
            folder = ROOT / build_root / build_key(test)
            folder.mkdir(parents=True, exist_ok=True)
            code, seconds, cpu = run_make("sim-build", make_variables(test, sim, build_root),
                                          folder / f"{sim}_build.log", timeout)
            build.update(ok=code == 0, timeout=code is None, seconds=seconds, cpu=cpu)
        finally:
            # Wake the workers that passed over this build's tests, even if the build crashed
            with condition:
                build["done"].set()
                condition.notify_all()
    build["done"].wait()
    return build


def run_test(test, owner, sim, timeout, build_root, builds, condition):
    """Build (once per build) and run one test; return its status, seconds and the times of its steps."""
    start = time.time()
    folder = ROOT / build_root / test["name"]
    folder.mkdir(parents=True, exist_ok=True)
    variables = make_variables(test, sim, build_root)
    steps = {"build_seconds": 0.0, "build_cpu": 0.0, "run_seconds": 0.0, "run_cpu": 0.0}

    # Build the testbench, shared with the tests of the same build, which count its times once
    built = build_once(test, owner, sim, timeout, build_root, builds, condition)
    if owner:
        steps.update(build_seconds=built["seconds"], build_cpu=built["cpu"])
    if not built["ok"]:
        return ("timeout" if built.get("timeout") else "build"), time.time() - start, steps

    # Run it, and accept only an exit code of zero with a PASS line
    log = folder / f"{sim}_run.log"
    code, seconds, cpu = run_make("sim-run", variables, log, timeout)
    steps.update(run_seconds=seconds, run_cpu=cpu)
    if code is None:
        return "timeout", time.time() - start, steps
    passed = any(line.startswith("PASS") for line in log.read_text(errors="replace").splitlines())
    return ("pass" if code == 0 and passed else "fail"), time.time() - start, steps


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", default="verilator")
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--only", nargs="*", default=[], help="names of tests to run")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds a step")
    parser.add_argument("--build-root", default="build", help="folder of the test builds")
    parser.add_argument("--list", default="dv/tests.list", help="test list, relative to the project")
    args = parser.parse_args()

    # Read the lists
    tests = []
    broken = []
    for number, words in read_table(ROOT / args.list):
        if len(words) < 2:
            broken.append(f"{args.list} line {number}: needs a name and a build")
            continue
        name, build, arguments = words[0], words[1], words[2:]
        plusargs = [word for word in arguments if word.startswith("+")]
        params = [word for word in arguments if not word.startswith("+")]
        if any("=" not in word for word in params):
            broken.append(f"{args.list} line {number}: an argument is neither +plusarg nor NAME=VALUE")
            continue
        seed = "1"
        for word in plusargs:
            if word.startswith("+seed="):
                seed = word.split("=", 1)[1]
        sources, harness = find_sources(build)
        if sources is None:
            broken.append(f"{args.list} line {number}: no sources for build {build}")
            continue
        tests.append({"name": name, "build": build, "params": params, "plusargs": plusargs,
                      "seed": seed, "sources": sources, "harness": harness})
    known = {}
    for number, words in read_table(ROOT / "dv/known_issues.list"):
        known[words[0]] = " ".join(words[1:]) or "no reason given"
        if len(words) < 2:
            broken.append(f"dv/known_issues.list line {number}: needs a reason")
    # Take names separated by spaces or commas
    args.only = [name for word in args.only for name in word.split(",") if name]
    if args.only:
        missing = [name for name in args.only if name not in {test["name"] for test in tests}]
        broken += [f"no test named {name}" for name in missing]
        tests = [test for test in tests if test["name"] in args.only]

    if not tests:
        broken.append("no test to run")
    for problem in broken:
        print(f"ERROR {problem}", flush=True)

    # Start one test of each harness build first, then the other harness tests in list order, so
    # that the long top-level runs start as soon as their build is made, and the unit tests last.
    # A worker passes over a test whose build is still being made and runs a later one meanwhile.
    leaders = {}
    for test in tests:
        if test["harness"]:
            leaders.setdefault(build_key(test), test["name"])
    tests.sort(key=lambda test: 0 if test["name"] in leaders.values() else (1 if test["harness"] else 2))

    # Run the tests
    passed = failed = known_failed = 0
    results = []
    print(f"Running {len(tests)} tests on {args.sim}, {args.jobs} at a time", flush=True)
    started = time.time()
    for number in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(number, stop_all)
    waiting = list(tests)
    builds = {}
    condition = threading.Condition()
    finished = queue.Queue()

    def work():
        while True:
            item = next_test(waiting, builds, condition)
            if item is None:
                return
            test, owner = item
            try:
                outcome = run_test(test, owner, args.sim, args.timeout, args.build_root, builds, condition)
            except Exception as error:
                print(f"ERROR {test['name']}: {error!r}", flush=True)
                outcome = ("error", 0.0, {"build_seconds": 0.0, "build_cpu": 0.0, "run_seconds": 0.0, "run_cpu": 0.0})
            finished.put((test, outcome))

    workers = [threading.Thread(target=work, daemon=True) for _ in range(max(1, args.jobs))]
    for worker in workers:
        worker.start()
    for _ in range(len(tests)):
        test, (status, seconds, steps) = finished.get()
        results.append((test["name"], status, seconds, steps))
        note = ""
        if status == "pass":
            passed += 1
            if test["name"] in known:
                note = " (listed as a known issue, now passes)"
        elif test["name"] in known and status != "error":
            known_failed += 1
            note = f" (known issue: {known[test['name']]})"
        else:
            failed += 1
            note = f" (log: {args.build_root}/{test['name']}/{args.sim}_*.log)"
        print(f"{status.upper():8} {test['name']:32} {seconds:7.1f} s, run {steps['run_seconds']:6.0f} s, "
              f"CPU {steps['run_cpu'] + steps['build_cpu']:6.0f} s{note}", flush=True)

    results_path = ROOT / args.build_root / "test_results.tsv"
    results_path.parent.mkdir(parents=True, exist_ok=True)
    columns = ("run_seconds", "run_cpu", "build_seconds", "build_cpu")
    results_path.write_text("".join(f"{name}\t{status}\t{seconds:.1f}\t" +
                                    "\t".join(f"{steps[column]:.1f}" for column in columns) + "\n"
                                    for name, status, seconds, steps in sorted(results, key=lambda row: row[0])))

    # Sum the CPU time, and hold the longest step against the step limit
    build_cpu = sum(steps["build_cpu"] for *_, steps in results)
    run_cpu = sum(steps["run_cpu"] for *_, steps in results)
    print(f"CPU time: {build_cpu:.0f} s in builds, {run_cpu:.0f} s in runs, {build_cpu + run_cpu:.0f} s in all, "
          f"over {time.time() - started:.0f} s of wall time", flush=True)
    longest = max(((steps[kind], name, kind.split("_")[0]) for name, _, _, steps in results
                   for kind in ("run_seconds", "build_seconds")), default=None)
    if longest:
        share = 100.0 * longest[0] / args.timeout
        verdict = "FAIL" if share > STEP_LIMIT_FAIL else ("WARN" if share > STEP_LIMIT_WARN else "NOTE")
        print(f"{verdict:8} longest step: the {longest[2]} of {longest[1]} took {longest[0]:.0f} s, "
              f"{share:.0f} % of the {args.timeout} s step limit", flush=True)
        if verdict == "FAIL":
            failed += 1
    failed += len(broken)
    if known_failed:
        print(f"{known_failed} known issues failed as listed", flush=True)
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
