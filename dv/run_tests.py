#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs unit and top-level tests in parallel
# =============================================================================
"""Discovers every folder under dv/unit and dv/top that holds a test.f and runs
it: gen.py, then the simulator, then check.py. The simulator command comes from
the Makefile as a template with {filelist}, {top}, {seed} and {outdir}.
A folder that also holds random_init.txt, naming a module, runs a second time
with every register of that module started from random values.

A test passes when every step exits 0 and the simulation printed TEST PASSED.
Tests listed in dv/known_failures.txt still run; their failures are reported
as known and do not change the exit code, while an unexpected pass is reported
so that the list can be trimmed.
"""

import argparse
import concurrent.futures
import os
import pathlib
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
PASS_LINE = "TEST PASSED"


def discover(patterns):
    """Tests as (group, name, folder, random-start module or None)."""
    tests = []
    for group in ("unit", "top"):
        base = ROOT / "dv" / group
        if not base.is_dir():
            continue
        for folder in sorted(base.iterdir()):
            if (folder / "test.f").is_file():
                name = folder.name
                if patterns and not any(p in name for p in patterns):
                    continue
                tests.append((group, name, folder, None))
                random_file = folder / "random_init.txt"
                if random_file.is_file():
                    module = random_file.read_text().split()[0]
                    tests.append((group, name + "@random", folder, module))
    return tests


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
        code = -1
    log.write(f"$ {' '.join(shlex.quote(c) for c in cmd)}\n{out}\n"
              f"[exit {code}, {time.monotonic() - start:.1f} s]\n")
    return code, out


def run_test(test, args):
    group, name, folder, random_module = test
    outdir = pathlib.Path(args.build) / name
    outdir.mkdir(parents=True, exist_ok=True)
    rel_out = os.path.relpath(outdir, ROOT)
    metrics = []
    start = time.monotonic()
    with open(outdir / "run.log", "w") as log:
        reason = None
        gen = folder / "gen.py"
        if gen.is_file():
            code, _ = run_step([sys.executable, str(gen), rel_out], log,
                               args.timeout)
            if code != 0:
                reason = f"gen.py exit {code}"
        if reason is None:
            template = args.sim if random_module is None else args.sim_random
            cmd = shlex.split(template.format(
                filelist=os.path.relpath(folder / "test.f", ROOT),
                top="tb", seed=args.seed, outdir=rel_out,
                random_module=random_module))
            code, out = run_step(cmd, log, args.timeout)
            metrics += [l for l in out.splitlines() if l.startswith("METRIC")]
            if code != 0:
                reason = f"simulation exit {code}"
            elif not any(l.strip() == PASS_LINE for l in out.splitlines()):
                reason = "simulation did not print TEST PASSED"
        check = folder / "check.py"
        if reason is None and check.is_file():
            code, out = run_step([sys.executable, str(check), rel_out], log,
                                 args.timeout)
            metrics += [l for l in out.splitlines() if l.startswith("METRIC")]
            if code != 0:
                reason = f"check.py exit {code}"
    return name, reason, metrics, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True,
                        help="simulator command template")
    parser.add_argument("--sim-random", default=None,
                        help="template for a run from a random start state")
    parser.add_argument("--build", default=str(ROOT / "build" / "tests"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--known", default=str(ROOT / "dv" / "known_failures.txt"))
    parser.add_argument("patterns", nargs="*")
    args = parser.parse_args()

    tests = discover(args.patterns)
    if args.sim_random is None:
        tests = [t for t in tests if t[3] is None]
    known = load_known(pathlib.Path(args.known))
    if not tests:
        print("no test found")
        print("0 passed, 1 failed")
        return 1

    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run_test, t, args) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            name, reason, metrics, seconds = future.result()
            for line in metrics:
                print(f"  {name}: {line}")
            if reason is None:
                passed += 1
                note = " (listed as a known failure: remove it)" if name in known else ""
                print(f"PASS  {name}  {seconds:.0f} s{note}")
            elif name in known:
                expected += 1
                print(f"KNOWN {name}  {reason}  [{known[name]}]")
            else:
                failed += 1
                print(f"FAIL  {name}  {reason}  (log {args.build}/{name}/run.log)")

    if expected:
        print(f"{expected} known failures, listed in doc/known_issues.rst")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
