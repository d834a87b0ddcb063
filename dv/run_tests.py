#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs unit and top-level tests in parallel
# =============================================================================
"""Runs the unit tests and the top-level tests in parallel.

A unit test is a folder under dv/unit with a test.f, built and run by itself.
The top-level tests share one build of dv/top/cdm_top.f. Each is a folder
under dv/top with a test.svh, registered in dv/top/cdm_top_tests.sv, and is
chosen at run time by +test=<name>. The build step runs the testbench with
+list_tests, which prints every registered name.

Each test runs gen.py, then the simulator, then check.py. A folder that also
holds random_init.txt, naming a module, runs a second time with every
register of that module started from random values. The simulator commands
come from the Makefile as templates.

The longest tests start first, by the wall times of dv/test_times.txt, so
that no long test starts near the end of a run. A test that the file does
not list is taken to be as long as the median of its group. --record-times
writes the wall times of the run logs in the build folder into that file.

A test passes when every step exits 0 and the simulation printed TEST PASSED.
Tests listed in dv/known_failures.txt still run; their failures are reported
as known and do not change the exit code, while an unexpected pass is reported
so that the list can be trimmed. A listed test that runs out of time fails.

Tests listed in dv/long_tests.txt form the long tier. --tier ci leaves them
out, --tier long runs only them and --tier all runs every test. A line names a
test folder, which takes every run of it, or one run such as name@random. A
line that names no test fails the run, so that no test drops out of both
tiers by a typing error.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
PASS_LINE = "TEST PASSED"
# A listed test that runs out of time is a failure, never a known one
TIMED_OUT = "timed out after"
TOP_LIST = "dv/top/cdm_top.f"
TOP_REGISTRY = "dv/top/cdm_top_tests.sv"


def selected(name, patterns):
    return not patterns or any(p in name for p in patterns)


def with_random(group, name, folder):
    """The test, once per seed of its seeds.txt or once on the run's seed,
    and its random-start run where the folder asks for one."""
    tests = []
    seeds_file = folder / "seeds.txt"
    if seeds_file.is_file():
        for seed in seeds_file.read_text().split():
            tests.append((group, f"{name}@seed{int(seed)}", folder, None, int(seed)))
    else:
        tests.append((group, name, folder, None, None))
    random_file = folder / "random_init.txt"
    if random_file.is_file():
        tests.append((group, name + "@random", folder, random_file.read_text().split()[0], None))
    return tests


def discover(patterns):
    """Tests as (group, name, folder, random-start module or None, seed or
    None). Group "unit" has its own build, group "shared" runs in the
    top-level build."""
    tests = []
    for group in ("unit", "top"):
        base = ROOT / "dv" / group
        if not base.is_dir():
            continue
        for folder in sorted(base.iterdir()):
            if not selected(folder.name, patterns):
                continue
            if (folder / "test.f").is_file():
                tests += with_random("unit", folder.name, folder)
            elif group == "top" and (folder / "test.svh").is_file():
                tests += with_random("shared", folder.name, folder)
    return tests


def registered(args, log):
    """Builds the top-level testbench and returns the registered names, or
    None with the reason when the build fails."""
    cmd = shlex.split(args.top_build.format(filelist=TOP_LIST, top="tb", cache=args.cache))
    code, out = run_step(cmd, log, args.timeout)
    names = [line.split()[1] for line in out.splitlines()
             if line.startswith("REGISTERED ") and len(line.split()) == 2]
    if code != 0:
        return None, f"top-level build exit {code}"
    if not names:
        return None, "top-level build listed no test"
    return names, None


def load_long(path):
    """Names of the long tier and the lines that can't be read."""
    names, errors = {}, []
    if not path.is_file():
        return names, [f"{os.path.relpath(path, ROOT)} missing"]
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(":")
        if not name.strip() or " " in name.strip() or not reason.strip():
            errors.append(f"{os.path.relpath(path, ROOT)} line {number}: needs a name, a colon and a reason")
            continue
        names[name.strip()] = number
    return names, errors


def in_tier(test, long_names, tier):
    listed = test[1] in long_names or test[2].name in long_names
    return tier == "all" or listed == (tier == "long")


def load_known(path):
    known = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(":")
            known[name.strip()] = reason.strip()
    return known


# -----------------------------------------------------------------------------
# Wall times
# -----------------------------------------------------------------------------
TIMES_HEADER = """\
# Wall seconds of each test in its latest logged run, written by
# dv/run_tests.py --record-times from the run logs. Only the order in which
# make test starts the tests depends on it. One line each, name seconds
"""


def load_times(path):
    times = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) == 2 and not line.startswith("#"):
                times[words[0]] = float(words[1])
    return times


def logged_seconds(log):
    """Sum of the step times of a run log, or None without a whole run."""
    text = log.read_text(errors="replace")
    steps = [float(m) for m in re.findall(r"^\[exit -?\d+, ([0-9.]+) s\]$", text, re.M)]
    return sum(steps) if steps else None


def record_times(tests, build, path):
    times = load_times(path)
    for test in tests:
        log = pathlib.Path(build) / test[1] / "run.log"
        seconds = logged_seconds(log) if log.is_file() else None
        if seconds is not None:
            times[test[1]] = seconds
    path.write_text(TIMES_HEADER + "".join(f"{name} {times[name]:.0f}\n" for name in sorted(times)))
    return len(times)


def longest_first(tests, times):
    """Tests by their listed time, longest first. An unlisted test takes the
    median of the listed tests of its group."""
    def median(group):
        values = sorted(times[t[1]] for t in tests if t[0] == group and t[1] in times)
        return values[len(values) // 2] if values else 0.0
    medians = {group: median(group) for group in ("unit", "shared")}
    return sorted(tests, key=lambda t: -times.get(t[1], medians[t[0]]))


def step_reason(step, code, timeout):
    if code is None:
        return f"{step} {TIMED_OUT} {timeout} s"
    return f"{step} exit {code}"


def run_step(cmd, log, timeout):
    start = time.monotonic()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True,
                              timeout=timeout)
        out = proc.stdout
        code = proc.returncode
    except subprocess.TimeoutExpired as exc:
        out = (exc.stdout or b"").decode(errors="replace") if isinstance(
            exc.stdout, bytes) else (exc.stdout or "")
        out += f"\nTIMEOUT after {timeout} s\n"
        code = None
    log.write(f"$ {' '.join(shlex.quote(c) for c in cmd)}\n{out}\n"
              f"[exit {-1 if code is None else code}, {time.monotonic() - start:.1f} s]\n")
    return code, out


def sim_command(test, args, rel_out):
    group, name, folder, random_module, seed = test
    if group == "unit":
        template = args.sim if random_module is None else args.sim_random
        filelist = os.path.relpath(folder / "test.f", ROOT)
    else:
        template = args.top_sim if random_module is None else args.top_sim_random
        filelist = TOP_LIST
    return shlex.split(template.format(
        filelist=filelist, top="tb", seed=args.seed if seed is None else seed,
        outdir=rel_out, cache=args.cache,
        test=folder.name, random_module=random_module))


def run_test(test, args, blocked):
    group, name, folder, random_module, seed = test
    outdir = pathlib.Path(args.build) / name
    outdir.mkdir(parents=True, exist_ok=True)
    rel_out = os.path.relpath(outdir, ROOT)
    metrics = []
    start = time.monotonic()
    with open(outdir / "run.log", "w") as log:
        reason = blocked
        gen = folder / "gen.py"
        if reason is None and gen.is_file():
            code, _ = run_step([sys.executable, str(gen), rel_out], log,
                               args.timeout)
            if code != 0:
                reason = step_reason("gen.py", code, args.timeout)
        if reason is None:
            code, out = run_step(sim_command(test, args, rel_out), log, args.timeout)
            metrics += [l for l in out.splitlines() if l.startswith("METRIC")]
            if code != 0:
                reason = step_reason("simulation", code, args.timeout)
            elif not any(l.strip() == PASS_LINE for l in out.splitlines()):
                reason = "simulation did not print TEST PASSED"
        check = folder / "check.py"
        if reason is None and check.is_file():
            code, out = run_step([sys.executable, str(check), rel_out], log,
                                 args.timeout)
            metrics += [l for l in out.splitlines() if l.startswith("METRIC")]
            if code != 0:
                reason = step_reason("check.py", code, args.timeout)
    return name, reason, metrics, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True,
                        help="simulator command template")
    parser.add_argument("--sim-random", default=None,
                        help="template for a run from a random start state")
    parser.add_argument("--top-build", default=None,
                        help="template that builds the top-level testbench")
    parser.add_argument("--top-sim", default=None,
                        help="template that runs one top-level test")
    parser.add_argument("--top-sim-random", default=None,
                        help="template for a top-level run from a random start state")
    parser.add_argument("--cache", default=None,
                        help="folder of the shared top-level build")
    parser.add_argument("--build", default=str(ROOT / "build" / "tests"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--known", default=str(ROOT / "dv" / "known_failures.txt"))
    parser.add_argument("--long", default=str(ROOT / "dv" / "long_tests.txt"),
                        help="tests of the long tier")
    parser.add_argument("--tier", choices=("ci", "long", "all"), default="all",
                        help="ci leaves the long tier out, long runs only it")
    parser.add_argument("--times", default=str(ROOT / "dv" / "test_times.txt"),
                        help="wall times that set the order of the tests")
    parser.add_argument("--record-times", action="store_true",
                        help="write the times of the run logs into --times after the run")
    parser.add_argument("--no-run", action="store_true",
                        help="with --record-times, take the logs of an earlier run")
    parser.add_argument("patterns", nargs="*")
    args = parser.parse_args()

    tests = discover(args.patterns)
    long_names, long_errors = load_long(pathlib.Path(args.long))
    every = {name for t in discover([]) for name in (t[1], t[2].name)}
    long_errors += [f"{os.path.relpath(args.long, ROOT)} line {number}: {name} is no test"
                    for name, number in long_names.items() if name not in every]
    if long_errors:
        for text in long_errors:
            print(f"ERROR {text}")
        print("0 passed, 1 failed")
        return 1
    tests = [t for t in tests if in_tier(t, long_names, args.tier)]
    if args.sim_random is None:
        tests = [t for t in tests if t[3] is None or t[0] != "unit"]
    if args.top_sim_random is None:
        tests = [t for t in tests if t[3] is None or t[0] != "shared"]
    known = load_known(pathlib.Path(args.known))
    if args.no_run:
        if not args.record_times:
            print("--no-run needs --record-times")
            return 1
        count = record_times(tests, args.build, pathlib.Path(args.times))
        print(f"{count} wall times in {args.times}")
        return 0
    tests = longest_first(tests, load_times(pathlib.Path(args.times)))
    if not tests:
        print("no test found")
        print("0 passed, 1 failed")
        return 1

    # One build of the top-level testbench, checked against the folders
    blocked = {}
    if any(t[0] == "shared" for t in tests):
        if None in (args.top_build, args.top_sim, args.cache):
            print("top-level tests need --top-build, --top-sim and --cache")
            print("0 passed, 1 failed")
            return 1
        args.cache = os.path.abspath(args.cache)
        build_dir = pathlib.Path(args.build)
        build_dir.mkdir(parents=True, exist_ok=True)
        start = time.monotonic()
        with open(build_dir / "top_build.log", "w") as log:
            names, reason = registered(args, log)
        print(f"top-level build {time.monotonic() - start:.0f} s"
              + (f", {reason} (log {args.build}/top_build.log)" if reason else ""))
        for name in names or []:
            folder = ROOT / "dv" / "top" / name
            if selected(name, args.patterns) and not (folder / "test.svh").is_file():
                tests.append(("shared", name, folder, None, None))
                blocked[name] = f"registered without {os.path.relpath(folder, ROOT)}/test.svh"
        for test in tests:
            if test[0] != "shared" or test[1] in blocked:
                continue
            if reason:
                blocked[test[1]] = reason
            elif test[2].name not in names:
                blocked[test[1]] = f"not registered in {TOP_REGISTRY}"

    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run_test, t, args, blocked.get(t[1])) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            name, reason, metrics, seconds = future.result()
            for line in metrics:
                print(f"  {name}: {line}")
            if reason is None:
                passed += 1
                note = " (listed as a known failure: remove it)" if name in known else ""
                print(f"PASS  {name}  {seconds:.0f} s{note}")
            elif name in known and TIMED_OUT not in reason:
                expected += 1
                print(f"KNOWN {name}  {reason}  [{known[name]}]")
            else:
                failed += 1
                print(f"FAIL  {name}  {reason}  (log {args.build}/{name}/run.log)")

    if args.record_times:
        record_times(tests, args.build, pathlib.Path(args.times))
    if expected:
        print(f"{expected} known failures, listed in doc/known_issues.rst")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
