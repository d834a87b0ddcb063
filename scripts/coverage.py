#!/usr/bin/env python3
# =============================================================================
# coverage.py : line and branch coverage of the RTL in Verilator
# =============================================================================
"""Exits with 1 when a test fails or can't be built in Verilator, when a
coverage file is missing or has a line it can't read, when a waiver is
malformed or matches no point, when a cover point of the verification plan
is missing from the data, or when the RTL total of lines or of branches is
below 90% and doc/known_issues.rst does not list the missed target.
"""

import argparse
import collections
import concurrent.futures
import fnmatch
import os
import pathlib
import re
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
PASS_LINE = "TEST PASSED"
GOAL = 90.0
# Split the C++ into small files in 32 groups so that a build compiles in
# parallel. With one group per build job a unit test took 8 minutes at -Os.
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "--coverage-line",
             "--coverage-user", "-Wno-fatal", "--top-module", "tb", "dv/coverage.vlt",
             "--output-split", "5000", "--output-split-cfuncs", "500", "--output-groups", "32"]


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# Unit tests build their own test.f. Top-level tests share one build of
# dv/top/cdm_top.f and are chosen by +test=<name>.
TOP_LIST = ROOT / "dv" / "top" / "cdm_top.f"


class Test:
    def __init__(self, folder, filelist, plusargs, seed=None):
        self.name = folder.name if seed is None else f"{folder.name}@seed{seed}"
        self.folder = folder
        self.filelist = filelist
        self.plusargs = plusargs
        self.seed = seed
        self.rank = 0


def listed(path):
    """Patterns of the test list as (pattern, keep). A line is a glob on
    <group>/<name>, a colon and the reason, and a leading ! leaves the
    matching tests out."""
    entries, errors = [], []
    if not path.is_file():
        return entries, [f"{path} missing"]
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        pattern, _, reason = text.partition(":")
        if not pattern.strip() or not reason.strip():
            errors.append(f"test list line {number}: needs a pattern, a colon and a reason")
            continue
        pattern = pattern.strip()
        entries.append((pattern.lstrip("!"), not pattern.startswith("!"), number))
    return entries, errors


def choose(tests, entries):
    """Tests that a keep line matches and no ! line does, and the lines that
    match no test."""
    chosen, used = [], set()
    for test in tests:
        label = f"{test.folder.parent.name}/{test.name}"
        hits = [(keep, number) for pattern, keep, number in entries
                if fnmatch.fnmatch(label, pattern) or fnmatch.fnmatch(label.split("@")[0], pattern)]
        used.update(number for _, number in hits)
        if hits and all(keep for keep, _ in hits):
            test.rank = min(number for _, number in hits)
            chosen.append(test)
    unused = [f"test list line {number}: matches no test"
              for _, _, number in entries if number not in used]
    return chosen, unused


def selected(name, patterns, names):
    """A pattern that is the name of a test selects that test alone, any
    other pattern every test whose name contains it."""
    return not patterns or any(p == name if p in names else p in name for p in patterns)


def discover(patterns):
    tests = []
    names = {folder.name for group in ("top", "unit") for folder in (ROOT / "dv" / group).glob("*")}
    for group in ("top", "unit"):
        for folder in sorted((ROOT / "dv" / group).glob("*")):
            if not selected(folder.name, patterns, names):
                continue
            if (folder / "test.f").is_file():
                tests.append(Test(folder, folder / "test.f", []))
            elif group == "top" and (folder / "test.svh").is_file():
                plusargs = [f"+test={folder.name}"]
                seeds = folder / "seeds.txt"
                if seeds.is_file():
                    tests += [Test(folder, TOP_LIST, plusargs, int(seed))
                              for seed in seeds.read_text().split()]
                else:
                    tests.append(Test(folder, TOP_LIST, plusargs))
    return tests


def sources(test_f):
    files = []
    words = iter(test_f.read_text().split())
    for word in words:
        if word == "-f":
            files += sources(ROOT / next(words))
        elif not word.startswith(("-", "+")):
            files.append(word)
    return files


def step(cmd, log, timeout, env=None):
    """Runs cmd in a session of its own and logs its wall and CPU time. The
    CPU time counts every process of the step that was waited for, such as
    the compilers of a build."""
    log.write("$ " + " ".join(cmd) + "\n")
    log.flush()
    start = time.monotonic()
    proc = subprocess.Popen(cmd, cwd=ROOT, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, errors="replace",
                            start_new_session=True, env=env)
    expired = threading.Event()

    def stop():
        expired.set()
        os.killpg(proc.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, stop)
    timer.start()
    out = proc.stdout.read()
    _, status, usage = os.wait4(proc.pid, 0)
    timer.cancel()
    proc.returncode = code = os.waitstatus_to_exitcode(status)
    if expired.is_set():
        # The build's make and compilers run in the same group, so stop them all
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
        out, code = out + f"\ntimeout after {timeout} s\n", -1
    cpu = usage.ru_utime + usage.ru_stime
    log.write(f"{out}\n[exit {code}, {time.monotonic() - start:.1f} s, cpu {cpu:.1f} s]\n")
    return code, out


# -----------------------------------------------------------------------------
# Order of the runs
# -----------------------------------------------------------------------------
# The first top-level test takes the shared build, and the unit tests fill the
# other workers meanwhile. Once the build is done the top-level tests, which
# are the longest, go first, so that none starts at the end of the run.
# Within each kind the tests go longest first, by the simulator's wall times
# that make test records.
TIMES = ROOT / "dv" / "test_times.txt"


def by_length(tests):
    times = {}
    if TIMES.is_file():
        for line in TIMES.read_text().splitlines():
            words = line.split()
            if len(words) == 2 and not line.startswith("#"):
                times[words[0]] = float(words[1])
    return sorted(tests, key=lambda test: -times.get(test.name, 0.0))


# A run that may be stopped early goes in the order of the test list, line by
# line, so that the tests wanted first are done first.
class Queue:
    def __init__(self, tests, in_order=False):
        self.top = by_length([test for test in tests if test.filelist == TOP_LIST])
        self.unit = by_length([test for test in tests if test.filelist != TOP_LIST])
        self.ordered = []
        if in_order:
            self.ordered = sorted(by_length(tests), key=lambda test: test.rank)
            self.top, self.unit = [], []
        self.count = len(tests)
        self.lock = threading.Lock()
        self.done = collections.deque()
        self.ready = threading.Semaphore(0)
        self.top_started = False

    def next(self):
        with self.lock:
            if self.ordered:
                return self.ordered.pop(0)
            built = BUILDS.get("top") is not None and BUILDS["top"][1] is not None
            if self.top and (not self.top_started or built or not self.unit):
                self.top_started = True
                return self.top.pop(0)
            if self.unit:
                # A test whose build another worker is making waits last
                index = next((index for index, test in enumerate(self.unit)
                              if not building(test)), 0)
                test = self.unit.pop(index)
                claim(test)
                return test
            return None

    def work(self, args):
        while (test := self.next()) is not None:
            try:
                result = run_test(test, args)
            except Exception as error:
                result = (test.name, f"script error {error!r}", 0.0)
            (pathlib.Path(args.build) / test.name / "result.txt").write_text(
                f"{result[1] or 'PASS'}\n")
            self.done.append(result)
            self.ready.release()

    def results(self):
        for _ in range(self.count):
            self.ready.acquire()
            yield self.done.popleft()


# Tests with the same file list share the build of the first one
BUILDS = {}
BUILDS_LOCK = threading.Lock()


def share_runtime(build):
    """Lets every build take the Verilator runtime objects that the first one
    compiled. Each build compiles them with the same command, and they took
    10 to 20 s of CPU time in each unit build."""
    code = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], cwd=ROOT,
                          stdout=subprocess.PIPE, text=True)
    root = code.stdout.strip()
    if code.returncode != 0 or not root:
        return
    os.environ["OBJCACHE"] = str(ROOT / "scripts" / "objcache.py")
    os.environ["OBJCACHE_ROOT"] = os.path.join(root, "include")
    os.environ["OBJCACHE_DIR"] = str(pathlib.Path(build).resolve() / "runtime")
    # Unit builds also share the runtime headers precompiled, which took half
    # of a unit build. The top-level build keeps its own, since its model
    # header is too large to read as text in every file.
    global UNIT_ENV
    UNIT_ENV = dict(os.environ, OBJCACHE_PCH=str(pathlib.Path(build).resolve() / "pch"))


UNIT_ENV = None


def build_key(test):
    """Top-level tests share one build, and unit tests share theirs when
    their file lists expand to the same words, as do those that include
    another test's list."""
    if test.filelist == TOP_LIST:
        return "top"
    return "\n".join(expanded(test.filelist))


def expanded(test_f):
    words = []
    items = iter(test_f.read_text().split())
    for word in items:
        words += expanded(ROOT / next(items)) if word == "-f" else [word]
    return words


def claim(test):
    """Enters the build of a unit test that a worker has taken, so that
    other workers see it as under way before it starts."""
    with BUILDS_LOCK:
        BUILDS.setdefault(build_key(test), [threading.Lock(), None, None])


def building(test):
    with BUILDS_LOCK:
        entry = BUILDS.get(build_key(test))
    return entry is not None and entry[1] is None


def build_once(test, rel, args, log):
    key = build_key(test)
    if test.filelist == TOP_LIST:
        place = os.path.relpath(pathlib.Path(args.build) / "top", ROOT)
    else:
        place = rel
    with BUILDS_LOCK:
        entry = BUILDS.setdefault(key, [threading.Lock(), None, None])
        if entry[2] is None:
            entry[2] = place
    with entry[0]:
        if entry[1] is None:
            (ROOT / entry[2]).mkdir(parents=True, exist_ok=True)
            entry[1], _ = step(VERILATOR + [
                "-f", os.path.relpath(test.filelist, ROOT),
                "-Mdir", f"{entry[2]}/obj", "-j", str(args.build_jobs)],
                log, args.timeout, env=None if key == "top" else UNIT_ENV)
        else:
            log.write(f"build shared with {entry[2]}\n")
    return entry[1], entry[2]


def run_test(test, args):
    folder = test.folder
    outdir = pathlib.Path(args.build) / test.name
    outdir.mkdir(parents=True, exist_ok=True)
    rel = os.path.relpath(outdir, ROOT)
    data = outdir / "coverage.dat"
    data.unlink(missing_ok=True)
    (outdir / "result.txt").unlink(missing_ok=True)
    start = time.monotonic()
    with open(outdir / "run.log", "w") as log:
        code, build = build_once(test, rel, args, log)
        if code != 0:
            return test.name, f"Verilator build exit {code}", time.monotonic() - start

        if (folder / "gen.py").is_file():
            code, _ = step([sys.executable, str(folder / "gen.py"), rel], log, args.timeout)
            if code != 0:
                return test.name, f"gen.py exit {code}", time.monotonic() - start

        # The model runs from the repository root, where the test's own paths
        # resolve, so its coverage file is named on the command line
        seed = args.seed if test.seed is None else test.seed
        code, out = step([f"{build}/obj/Vtb", f"+outdir={rel}", f"+seed={seed}",
                          f"+verilator+seed+{seed}",
                          f"+verilator+coverage+file+{rel}/coverage.dat"] + test.plusargs,
                         log, args.timeout)
        if code != 0:
            return test.name, f"simulation exit {code}", time.monotonic() - start
        if not any(line.strip() == PASS_LINE for line in out.splitlines()):
            return test.name, "no TEST PASSED", time.monotonic() - start
        if not data.is_file():
            return test.name, "no coverage.dat", time.monotonic() - start

        if (folder / "check.py").is_file():
            code, _ = step([sys.executable, str(folder / "check.py"), rel], log, args.timeout)
            if code != 0:
                return test.name, f"check.py exit {code}", time.monotonic() - start
    return test.name, None, time.monotonic() - start


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
# A record is C '<key><value>...' count, each key preceded by \x01 and each
# value by \x02. Keys used: f file, l line, n column, t type, o comment,
# S lines the point stands for, h instance.
class Unreadable(Exception):
    pass


def records(path):
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        body, _, count = text[3:].rpartition("' ")
        if not text.startswith("C '") or not count.isdigit():
            raise Unreadable(f"{path} line {number} can't be read")
        try:
            fields = dict(item.split("\x02", 1) for item in body.split("\x01")[1:])
        except ValueError:
            raise Unreadable(f"{path} line {number} can't be read") from None
        yield fields, int(count)


def read_points(path):
    points = collections.defaultdict(int)
    spans = {}
    for fields, count in records(path):
        if not fields.get("f", "").startswith("rtl/") or fields.get("t") not in ("line", "branch"):
            continue
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        points[key] += count
        spans[key] = expand(fields.get("S", fields["l"]))
    return points, spans


def read_user(path):
    """Cover bins as {(group, bin): count}. A covergroup bin is named by its
    group, coverpoint or cross, and bin, a cover property by its label."""
    user = collections.defaultdict(int)
    for fields, count in records(path):
        if fields.get("t") == "covergroup":
            parts = fields.get("h", "").split(".")
            group = re.sub(r"^__vlAnonCG_", "", parts[0])
            user[(group, ".".join(parts[1:]))] += count
        elif fields.get("t") == "user":
            user[(fields.get("o", ""), "hit")] += count
    return user


# Cover points of the verification plan, section 5, and the groups and cover
# properties of the testbench that collect them
PLAN = (
    ("Mode and guard", ("cg_mode_guard",)),
    ("Constellation and rate", ("cg_constellation_rate",)),
    ("Bandwidth", ("cg_bandwidth_offset",)),
    ("APB access", ("cg_apb_register", "cg_apb_table_waits", "cg_apb_error")),
    ("Lock state", ("cg_lock_state", "cg_lock_event")),
    ("FFT overrun", ("cg_fft_overrun", "c_fft_seq_break")),
    ("Erased symbol", ("cg_erased_symbol",)),
    ("RS decoding", ("cg_rs_decoding",)),
    ("Outer sync", ("cg_outer_sync",)),
    ("Packet FIFO", ("cg_packet_fifo",)),
    ("AXI4-Stream", ("c_tready_low_first", "c_tready_low_middle", "c_tready_low_last")),
    ("Per-carrier MER", ("cg_carrier_mer",)),
)
PLAN_DOC = ROOT / "doc" / "verification.rst"
PLAN_SECTION = "Cover Points"


def plan_titles():
    """First column of the table in the plan's cover point section. A row
    starts wherever that column is not blank."""
    lines = PLAN_DOC.read_text().splitlines()
    heading = [n for n, text in enumerate(lines)
               if re.fullmatch(r"\d+\.\s+" + PLAN_SECTION, text.strip())]
    if not heading:
        return None
    borders, titles = [], []
    for text in lines[heading[0] + 2:]:
        if re.fullmatch(r"\d+\.\s+\S.*", text) or len(borders) == 3:
            break
        if re.fullmatch(r"\s*=+(\s+=+)+\s*", text):
            borders.append(text)
            continue
        if len(borders) == 2 and text.strip():
            indent = len(borders[0]) - len(borders[0].lstrip())
            width = len(borders[0].split()[0])
            title = text[indent:indent + width].strip()
            if title:
                titles.append(title)
    return titles if len(borders) == 3 else None


def cover_report(user, out):
    """Writes every bin with its count and returns the plan's cover points
    that the script or the data lacks."""
    missing = []
    titles = plan_titles()
    if titles is None:
        return [f"no cover point table in {PLAN_DOC.relative_to(ROOT)}, section {PLAN_SECTION}"]
    known = dict(PLAN)
    missing += [f"{title}: no group named for it in this script" for title in titles
                if title not in known]
    out.write("\nCover points of the verification plan\n")
    for title, groups in PLAN:
        if title not in titles:
            missing.append(f"{title}: not in the verification plan")
            continue
        bins = [(key, count) for key, count in sorted(user.items()) if key[0] in groups]
        hit = sum(1 for _, count in bins if count)
        out.write(f"\n{title}: {hit} of {len(bins)} bins hit\n")
        for (group, name), count in bins:
            out.write(f"  {count:10}  {group}.{name}\n")
        missing += [f"{title}: {group}" for group in groups
                    if not any(key[0] == group for key, _ in bins)]
    return missing


def expand(text):
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# -----------------------------------------------------------------------------
# Waivers
# -----------------------------------------------------------------------------
# Each line holds a file or glob, the lines (N, N-M, /regex/, /from/,/to/ or *
# for the whole file) and the reason. A waiver removes every point that starts
# on a line it names.
def read_waivers(path):
    waivers, errors = [], []
    if not path.is_file():
        return waivers, [f"{path} missing"]
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"(\S+)\s+(/.*?/(?:,/.*?/)?|\*|\d+(?:-\d+)?)\s*(.*)$", text)
        if not match or not match.group(3):
            errors.append(f"waiver line {number}: needs file, range or /pattern/, and a reason")
            continue
        waivers.append((number,) + match.groups())
    return waivers, errors


def named_lines(file, where):
    source = (ROOT / file).read_text(errors="replace").splitlines()
    if where == "*":
        return set(range(1, len(source) + 1))
    if not where.startswith("/"):
        low, _, high = where.partition("-")
        return set(range(int(low), int(high or low) + 1))
    first, _, last = where.partition("/,/")
    first, last = first.strip("/"), last.strip("/")
    lines, inside = set(), False
    for number, text in enumerate(source, 1):
        inside = inside or bool(re.search(first, text))
        if inside:
            lines.add(number)
            inside = bool(last) and not re.search(last, text)
    return lines


def apply_waivers(waivers, points):
    errors = []
    for number, glob, where, _ in waivers:
        lines = {}
        hits = []
        for key in points:
            file, line = key[0], key[1]
            if fnmatch.fnmatch(file, glob):
                if file not in lines:
                    lines[file] = named_lines(file, where)
                if line in lines[file]:
                    hits.append(key)
        if not hits:
            errors.append(f"waiver line {number}: matches no point")
        for key in hits:
            points.pop(key, None)
    return errors


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
# Block points stand for straight-line code. Every other comment (if, else,
# elsif, case, cond_then, cond_else) is one arm of a decision and counts as
# a branch, whether Verilator files it under line or branch.
def measure(points, spans):
    per_file = collections.defaultdict(lambda: {"lines": {}, "branches": [0, 0]})
    for key, count in points.items():
        file, _, _, _, comment = key
        entry = per_file[file]
        for number in spans[key]:
            entry["lines"][number] = entry["lines"].get(number, False) or count > 0
        if comment != "block":
            entry["branches"][1] += 1
            entry["branches"][0] += count > 0
    return per_file


def ranges(numbers):
    out = []
    for number in sorted(numbers):
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return out


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(per_file, gaps, out):
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    out.write(f"{'file':44} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}\n")
    for file in sorted(per_file):
        entry = per_file[file]
        line_hit = sum(entry["lines"].values())
        line_total = len(entry["lines"])
        branch_hit, branch_total = entry["branches"]
        parts = pathlib.PurePath(file).parts
        unit = parts[1] if len(parts) > 2 else "top"
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            units[unit][index] += value
            units["total"][index] += value
        out.write(f"{file:44} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f} "
                  f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}\n")

    out.write(f"\n{'unit':44} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}\n")
    for unit in sorted(units, key=lambda u: (u == "total", u)):
        line_hit, line_total, branch_hit, branch_total = units[unit]
        out.write(f"{unit:44} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f} "
                  f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}\n")

    out.write("\nLargest uncovered line ranges\n")
    missed = []
    for file, entry in per_file.items():
        for low, high in ranges(n for n, hit in entry["lines"].items() if not hit):
            missed.append((high - low + 1, file, low, high))
    for size, file, low, high in sorted(missed, key=lambda m: (-m[0], m[1], m[2]))[:gaps]:
        out.write(f"  {file}:{low}-{high}  {size} lines\n")
    return units["total"]


# -----------------------------------------------------------------------------
# Missed target
# -----------------------------------------------------------------------------
# A shortfall against the goal passes only while the targets table of the
# known issues holds a row that starts with this text.
SHORTFALL_ROW = "Line and branch coverage of 90%"


def shortfall_listed(path):
    """The text of the row that lists the missed coverage target, or None."""
    if not path.is_file():
        return None
    for text in path.read_text().splitlines():
        if text.strip().startswith(SHORTFALL_ROW):
            return " ".join(text.split())
    return None


# -----------------------------------------------------------------------------
# Earlier results
# -----------------------------------------------------------------------------
def load_known(path):
    """Tests of dv/known_failures.txt, whose failure is reported but does not
    fail the run, as in make test."""
    known = set()
    if path.is_file():
        for text in path.read_text().splitlines():
            name = text.partition(":")[0].strip()
            if name and not text.startswith("#"):
                known.add(name)
    return known


def earlier_results(tests, build):
    """Results of tests that an earlier run left in the build folder, in the
    form of the queue, with a reason for each test that has none."""
    for test in tests:
        result = pathlib.Path(build) / test.name / "result.txt"
        text = result.read_text().strip() if result.is_file() else "not run"
        yield test.name, None if text == "PASS" else text, 0.0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "cov"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--build-jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--gaps", type=int, default=40)
    parser.add_argument("--waivers", default=str(ROOT / "dv" / "coverage_waivers.txt"))
    parser.add_argument("--list", default=str(ROOT / "dv" / "coverage_tests.txt"),
                        help="tests of the run, when no pattern is given; empty for every test")
    parser.add_argument("--known-issues", default=str(ROOT / "doc" / "known_issues.rst"))
    parser.add_argument("--known", default=str(ROOT / "dv" / "known_failures.txt"))
    parser.add_argument("--in-order", action="store_true",
                        help="run the tests in the order of the lines of the test list")
    parser.add_argument("--no-run", action="store_true",
                        help="merge the passing tests of earlier runs in the build folder")
    parser.add_argument("patterns", nargs="*")
    args = parser.parse_args()
    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    share_runtime(build)

    waivers, errors = read_waivers(pathlib.Path(args.waivers))
    tests = discover(args.patterns)
    if not args.patterns and args.list:
        entries, list_errors = listed(pathlib.Path(args.list))
        tests, unused = choose(tests, entries)
        errors += list_errors + unused
    if not tests:
        errors.append("no test found")

    # Build and run, or take the results of earlier runs
    failed, expected = [], []
    known = load_known(pathlib.Path(args.known))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        if args.no_run:
            results, futures = earlier_results(tests, build), []
        else:
            queue = Queue(tests, args.in_order)
            futures = [pool.submit(queue.work, args) for _ in range(args.jobs)]
            results = queue.results()
        for name, reason, seconds in results:
            if reason and name.split("@")[0] in known:
                expected.append(name)
                print(f"KNOWN {name}  {reason}  (listed in {os.path.relpath(args.known, ROOT)})",
                      flush=True)
            elif reason:
                failed.append(name)
                print(f"FAIL  {name}  {reason}  (log {args.build}/{name}/run.log)", flush=True)
            else:
                print(f"PASS  {name}  {seconds:.0f} s", flush=True)
        for future in futures:
            future.result()
    failed_or_known = set(failed) | set(expected)

    # Merge
    inputs = [str(build / test.name / "coverage.dat") for test in tests
              if test.name not in failed_or_known and (build / test.name / "coverage.dat").is_file()]
    merged = build / "merged.dat"
    merged.unlink(missing_ok=True)
    if inputs:
        code = subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs,
                              cwd=ROOT).returncode
        if code != 0 or not merged.is_file():
            errors.append(f"verilator_coverage --write exit {code}")
    if not merged.is_file():
        errors.append("no merged coverage")
        for text in errors:
            print(f"ERROR {text}")
        return 1
    code = subprocess.run(["verilator_coverage", "--annotate", str(build / "annotate"),
                           "--annotate-min", "1", "--annotate-points", str(merged)],
                          cwd=ROOT, stdout=subprocess.DEVNULL).returncode
    if code != 0:
        errors.append(f"verilator_coverage --annotate exit {code}")

    # Figures
    try:
        points, spans = read_points(merged)
        user = read_user(merged)
    except Unreadable as error:
        errors.append(str(error))
        for text in errors:
            print(f"ERROR {text}")
        return 1
    files = sorted({key[0] for key in points})
    in_lists = {f for test in tests for f in sources(test.filelist) if f.startswith("rtl/")}
    unmeasured = sorted(in_lists - set(files))
    raw = measure(points, spans)
    # A run of chosen tests leaves some waivers unused, which is no fault
    unused = apply_waivers(waivers, points)
    if args.patterns:
        for text in unused:
            print(f"note  {text}")
    else:
        errors += unused
    per_file = measure(points, spans)
    with open(build / "coverage.txt", "w") as out:
        line_hit, line_total, branch_hit, branch_total = report(per_file, args.gaps, out)
        line_raw = sum(sum(entry["lines"].values()) for entry in raw.values())
        line_raw_total = sum(len(entry["lines"]) for entry in raw.values())
        branch_raw = sum(entry["branches"][0] for entry in raw.values())
        branch_raw_total = sum(entry["branches"][1] for entry in raw.values())
        out.write(f"\nTotal before waivers: lines {line_raw}/{line_raw_total} "
                  f"{percent(line_raw, line_raw_total):.1f}%, branches {branch_raw}/"
                  f"{branch_raw_total} {percent(branch_raw, branch_raw_total):.1f}%\n")
        out.write("\nRTL files without a measured point (packages, or used only by failed tests)\n")
        out.writelines(f"  {file}\n" for file in unmeasured)
        missing_groups = cover_report(user, out)
    print((build / "coverage.txt").read_text())
    if args.patterns:
        for text in missing_groups:
            print(f"note  cover point missing from the data: {text}")
    else:
        errors += [f"cover point missing from the data: {text}" for text in missing_groups]

    # Goal, or the missed target as listed in the known issues
    line_pct = percent(line_hit, line_total)
    branch_pct = percent(branch_hit, branch_total)
    if line_total == 0 or branch_total == 0:
        errors.append("no RTL line or branch point measured")
    figures = (f"lines {line_hit}/{line_total} {line_pct:.1f}%, "
               f"branches {branch_hit}/{branch_total} {branch_pct:.1f}%")
    listing = shortfall_listed(pathlib.Path(args.known_issues))
    if line_pct < GOAL or branch_pct < GOAL:
        if listing:
            print(f"MISSED {figures}, below the {GOAL:.0f}% goal "
                  f"[listed in {args.known_issues}: {listing}]")
        else:
            errors.append(f"{figures}, below the {GOAL:.0f}% goal and not listed as a missed "
                          f"target in {args.known_issues} (a row starting '{SHORTFALL_ROW}')")
    elif listing and not args.patterns:
        print(f"note  both figures meet {GOAL:.0f}%: remove the missed target from {args.known_issues}")
    if failed:
        errors.append(f"{len(failed)} of {len(tests)} tests failed: {' '.join(sorted(failed))}")
    for text in errors:
        print(f"ERROR {text}")
    if expected:
        print(f"{len(expected)} known failures left out of the merge: {' '.join(sorted(expected))}")
    print(figures)
    print(f"{len(tests) - len(failed) - len(expected)} passed, {len(failed)} failed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
