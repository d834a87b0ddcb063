#!/usr/bin/env python3
# =============================================================================
# mutants.py : draws and runs one-line RTL faults
# =============================================================================
"""Mutation testing of the RTL.

draw: picks lines with shuf across the units named, or only their files
named, or only the lines changed since a revision, half of them control logic, picks each line's fault from a fixed list of operators, and appends
the rows to the table. Rows already in the table are never redrawn.

run: applies each row to a copy of its file and runs the row's test against
the copy. A row is killed when the test fails after the copy has built. A
copy that does not build, or a row whose old text is no longer on its line,
is an error of the table, not a kill. A row whose old text has moved is
found as the one exact match within WINDOW lines of its recorded line, and
relocate writes such moves back into the table. A row whose waiver column reads
"eqy: <job>" is run as an equivalence proof of the copy instead, and passes
only if the proof does. Any other waiver text excuses a survivor, at most two.
Each test's gen.py runs once, and its inputs are copied to every row of the
test. The simulator template of the Makefile ends a run at its first error,
which already fails the test, so a killed row stops there.
"""

import argparse
import csv
import os
import pathlib
import random
import re
import shlex
import shutil
import subprocess
import sys
import threading

ROOT = pathlib.Path(__file__).resolve().parent.parent
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# Lines either side of a row's recorded line searched for its moved text
WINDOW = 200

# Fault operators, tried in a fixed order after a seeded shuffle
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("<=", "<"), (">=", ">"), (" < ", " <= "),
    (" > ", " >= "), ("&&", "||"), ("||", "&&"), (" + ", " - "),
    (" - ", " + "), ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" & ", " | "),
    (" | ", " & "), (" ^ ", " | "), ("<<<", ">>>"), (">>>", "<<<"), ("<<", ">>"),
    (">>", "<<"), ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"state|count|valid|ready|first|last|flush|ptr|pointer|busy|done|"
    r"start|lock|enable|_en\b|phase_ok|drop|full|empty|slot|timer")
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?[\w.\[\]:+\-' ]+?\s*(<=|=)(?!=)")
SKIP = re.compile(r"^\s*(//|`|input|output|logic|localparam|parameter|typedef|"
                  r"import|module|endmodule|end|begin|else\s*begin|case|"
                  r"endcase|default|always|assign\s+\w+\s*=\s*[\w']+;|\)|\.)")


def candidate_lines(path):
    """Assignment lines outside assertion blocks that an operator can change."""
    lines = path.read_text().splitlines()
    in_checks = False
    result = []
    for number, text in enumerate(lines, start=1):
        if "ifndef SYNTHESIS" in text:
            in_checks = True
        if in_checks:
            if "endif" in text:
                in_checks = False
            continue
        code = text.split("//")[0]
        if "=" not in code or SKIP.match(code):
            continue
        match = ASSIGNMENT.match(code)
        right = code[match.end():] if match else code
        if not any(find_operator(right, old, 0) >= 0 for old, _ in OPERATORS):
            continue
        result.append((number, text))
    return result


def shuf(items, seed):
    """Draws with shuf from a seeded byte source, the same on every host."""
    data = "\n".join(items) + "\n"
    proc = subprocess.run(["shuf", f"--random-source={seed_file(seed)}"],
                          input=data, capture_output=True, text=True, check=True)
    return [line for line in proc.stdout.splitlines() if line]


def seed_file(seed):
    path = ROOT / "build" / "mutants" / f"seed_{seed}.bin"
    path.parent.mkdir(parents=True, exist_ok=True)
    rng = random.Random(seed)
    path.write_bytes(bytes(rng.getrandbits(8) for _ in range(1 << 16)))
    return path


def mutate(text, seed):
    """Applies the first operator, in a seeded order, found right of the assignment."""
    code, sep, comment = text.partition("//")
    match = ASSIGNMENT.match(code)
    start = match.end() if match else 0
    rng = random.Random(f"{seed}:{text}")
    operators = OPERATORS[:]
    rng.shuffle(operators)
    for old, new in operators:
        index = find_operator(code, old, start)
        if index >= 0:
            return code[:index] + new + code[index + len(old):] + sep + comment
    return None


def find_operator(code, operator, start):
    """First place of an operator that is not part of a longer one."""
    index = code.find(operator, start)
    while index >= 0:
        before = code[index - 1] if index > 0 else " "
        after = code[index + len(operator)] if index + len(operator) < len(code) else " "
        edge = operator.strip()
        clash = (edge[0] in "<>=!&|" and before == edge[0]) or \
                (edge[-1] in "<>=&|" and after in edge[-1] + "=") or \
                (edge == "!" and after == "=")
        if not clash:
            return index
        index = code.find(operator, index + 1)
    return -1


def read_table(path):
    if not path.is_file():
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def changed_lines(revision, rel):
    """Line numbers of rel that differ from revision, by git diff."""
    proc = subprocess.run(["git", "diff", "-U0", revision, "--", rel], cwd=ROOT,
                          capture_output=True, text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", proc.stdout, re.M):
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(first, first + count))
    return numbers


def draw(args):
    table = pathlib.Path(args.table)
    rows = read_table(table)
    taken = {(r["file"], r["line"]) for r in rows}
    control, datapath = [], []
    for unit in args.units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            rel = path.relative_to(ROOT).as_posix()
            if args.files and rel not in args.files:
                continue
            changed = changed_lines(args.changed_since, rel) if args.changed_since else None
            for number, text in candidate_lines(path):
                if (rel, str(number)) in taken:
                    continue
                if changed is not None and number not in changed:
                    continue
                key = f"{unit}|{rel}|{number}"
                is_control = unit == "ctrl" or CONTROL_WORDS.search(text.split("//")[0])
                (control if is_control else datapath).append(key)
    half = args.count // 2
    picked = shuf(control, args.seed)[:half] + shuf(datapath, args.seed)[:args.count - half]
    next_id = 1 + max([int(r["id"]) for r in rows] or [0])
    for key in picked:
        unit, rel, number = key.split("|")
        text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
        new = mutate(text, args.seed)
        if new is None:
            continue
        kind = "control" if key in control else "datapath"
        rows.append({"id": str(next_id), "unit": unit, "kind": kind, "file": rel,
                     "line": number, "old": text.strip(), "new": new.strip(),
                     "test": args.tests.get(rel, args.tests.get(unit, "")),
                     "waiver": ""})
        next_id += 1
    write_table(table, rows)
    print(f"{len(picked)} rows drawn, {len(rows)} in the table")
    return 0


def flatten(filelist):
    """File list entries with nested -f lists expanded."""
    words = filelist.read_text().split()
    entries = []
    index = 0
    while index < len(words):
        if words[index] == "-f" and index + 1 < len(words):
            entries += flatten(ROOT / words[index + 1])
            index += 2
            continue
        entries.append(words[index])
        index += 1
    return entries


def locate(row, lines):
    """Index of the row's old text: on its recorded line, or else the one
    exact match within WINDOW lines of it. None when absent or ambiguous."""
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index
    low = max(0, index - WINDOW)
    high = min(len(lines), index + WINDOW + 1)
    places = [i for i in range(low, high) if lines[i].strip() == row["old"]]
    return places[0] if len(places) == 1 else None


def relocate(args):
    """Rewrites the line numbers of moved rows. A row whose text is gone or
    ambiguous is reported and left as it is, and fails the command."""
    table = pathlib.Path(args.table)
    rows = read_table(table)
    moved = gone = 0
    cache = {}
    for row in rows:
        if args.units and row["unit"] not in args.units:
            continue
        source = ROOT / row["file"]
        if row["file"] not in cache:
            cache[row["file"]] = source.read_text().splitlines() if source.is_file() else []
        index = locate(row, cache[row["file"]])
        if index is None:
            print(f"LINE GONE    {row['id']:>3} {row['file']}:{row['line']}")
            gone += 1
        elif index + 1 != int(row["line"]):
            print(f"MOVED        {row['id']:>3} {row['file']}:{row['line']} -> {index + 1}")
            row["line"] = str(index + 1)
            moved += 1
    write_table(table, rows)
    print(f"{moved} rows moved, {gone} lines gone")
    return 1 if gone else 0


# Inputs of each test, written once by its gen.py and copied into the output
# folder of every row of that test. gen.py takes no seed and writes the same
# files whatever folder it is given.
GENERATED = {}
GENERATED_LOCK = threading.Lock()


def generated(folder, args, step):
    """Folder of the inputs that gen.py wrote for the test, or None when it
    failed. The first row of a test runs it and later rows wait for it."""
    with GENERATED_LOCK:
        entry = GENERATED.setdefault(folder.name, [threading.Lock(), None, False])
    with entry[0]:
        if not entry[2]:
            entry[2] = True
            inputs = ROOT / "build" / "mutants" / "inputs" / folder.name
            if inputs.exists():
                shutil.rmtree(inputs)
            inputs.mkdir(parents=True)
            code, _ = step([sys.executable, str(folder / "gen.py"),
                            os.path.relpath(inputs, ROOT)])
            entry[1] = inputs if code == 0 else None
    return entry[1]


def run_row(row, args):
    build = ROOT / "build" / "mutants" / row["id"]
    if build.exists():
        shutil.rmtree(build)
    build.mkdir(parents=True)
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    copy = build / source.name
    copy.write_text("".join(lines))

    folder = ROOT / "dv" / "unit" / row["test"]
    if not (folder / "test.f").is_file():
        folder = ROOT / "dv" / "top" / row["test"]
    if not (folder / "test.f").is_file():
        return "no test"
    entries = flatten(folder / "test.f")
    if row["file"] not in entries:
        return "file not in test"
    filelist = build / "test.f"
    filelist.write_text("\n".join(
        os.path.relpath(copy, ROOT) if e == row["file"] else e for e in entries) + "\n")
    outdir = os.path.relpath(build / "out", ROOT)
    log = open(build / "run.log", "w")

    def step(cmd):
        try:
            proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE,
                                  stderr=subprocess.STDOUT, text=True,
                                  timeout=args.timeout)
        except subprocess.TimeoutExpired:
            log.write(f"$ {' '.join(cmd)}\nTIMEOUT\n")
            return None, ""
        log.write(f"$ {' '.join(cmd)}\n{proc.stdout}\n[exit {proc.returncode}]\n")
        return proc.returncode, proc.stdout

    if row["waiver"].startswith("eqy:"):
        # An equivalence proof between the product file and the copy, with the
        # token MUTANT_COPY in the job standing for the copy.
        job = ROOT / row["waiver"].split(":", 1)[1].strip()
        if not job.is_file():
            return "no proof job"
        work = build / "eqy.eqy"
        work.write_text(job.read_text().replace("MUTANT_COPY", str(copy)))
        # The partitions of a proof run two at a time, so that one long
        # proof does not hold the end of the run on one core
        code, out = step(["eqy", "-j", str(PROOF_JOBS), "-f", str(work), "-d", str(build / "eqy")])
        return "equivalent" if code == 0 else "not proved"

    rel_list = os.path.relpath(filelist, ROOT)
    code, _ = step(shlex.split(args.build_check.format(filelist=rel_list, top="tb")))
    if code != 0:
        return "does not build"
    if (folder / "gen.py").is_file():
        inputs = generated(folder, args, step)
        if inputs is None:
            return "gen failed"
        shutil.copytree(inputs, ROOT / outdir, dirs_exist_ok=True)
        log.write(f"inputs of {row['test']} copied from {os.path.relpath(inputs, ROOT)}\n")
    code, out = step(shlex.split(args.sim.format(filelist=rel_list, top="tb",
                                                 seed=args.seed, outdir=outdir)))
    if code is None:
        return "timeout"
    if code != 0 or "TEST PASSED" not in out.splitlines():
        return "killed"
    if (folder / "check.py").is_file():
        code, _ = step([sys.executable, str(folder / "check.py"), outdir])
        if code is None:
            return "timeout"
        if code != 0:
            return "killed"
    return "survived"


# Proofs take the longest, then the rows of the longest tests, so that no
# long row starts near the end. A killed row ends at its first error.
TIMES = ROOT / "dv" / "test_times.txt"
PROOF_SECONDS = 1000.0
PROOF_JOBS = 2


def test_times():
    times = {}
    if TIMES.is_file():
        for line in TIMES.read_text().splitlines():
            words = line.split()
            if len(words) == 2 and not line.startswith("#"):
                times[words[0]] = float(words[1])
    return times


def expected_seconds(row, times):
    if row["waiver"].startswith("eqy:"):
        return PROOF_SECONDS
    return times.get(row["test"], 0.0)


def run(args):
    rows = read_table(pathlib.Path(args.table))
    rows = [r for r in rows if r["unit"] in args.units]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids]
    if not rows:
        print("no mutant rows for these units")
        print("0 passed, 1 failed")
        return 1
    import concurrent.futures
    times = test_times()
    order = sorted(rows, key=lambda row: -expected_seconds(row, times))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        done = dict(zip((r["id"] for r in order), pool.map(lambda r: run_row(r, args), order)))
    results = [(row, done[row["id"]]) for row in rows]
    killed = bad = 0
    waivers = 0
    failures = []
    for row, result in results:
        waived = result == "survived" and bool(row["waiver"]) and \
            not row["waiver"].startswith("eqy:")
        waivers += waived
        if result in ("killed", "equivalent"):
            killed += 1
        elif not waived:
            bad += 1
            failures.append(f"row {row['id']}: {result}, see build/mutants/{row['id']}/run.log")
        tag = "WAIVED" if waived else result.upper()
        print(f"{tag:12} {row['id']:>3} {row['file']}:{row['line']}  {row['test']}")
    if waivers > 2:
        print(f"{waivers} survivors waived, more than the 2 allowed")
        bad += waivers - 2
    # Failures again at the end, where a log tail shows them
    for line in failures:
        print(f"FAILED {line}")
    print(f"{killed} passed, {bad} failed")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", type=int, default=1)
    p_draw.add_argument("--test", action="append", default=[],
                        help="unit=test or file=test that catches its faults")
    p_draw.add_argument("--changed-since", default="",
                        help="draw only lines changed since this git revision")
    p_draw.add_argument("--files", nargs="+", default=[],
                        help="draw only from these files of the units")
    p_run = sub.add_parser("run")
    p_run.add_argument("--sim", required=True)
    p_run.add_argument("--build-check", required=True)
    p_run.add_argument("--seed", type=int, default=1)
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    p_run.add_argument("--timeout", type=int, default=1800)
    p_run.add_argument("--ids", nargs="+", default=[], help="run only these rows")
    p_relocate = sub.add_parser("relocate")
    for p in (p_draw, p_run, p_relocate):
        p.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "table.csv"))
        p.add_argument("--units", nargs="+", required=p is not p_relocate)
    args = parser.parse_args()
    if args.command == "relocate":
        return relocate(args)
    if args.command == "draw":
        args.tests = dict(t.split("=", 1) for t in args.test)
        return draw(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
