#!/usr/bin/env python3
"""Mutation testing: draw one-line RTL faults into a table, then run each on a copy of the tree."""

import argparse
import contextlib
import fcntl
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
from pathlib import Path
from xml.etree import ElementTree

REPO = Path(__file__).resolve().parents[1]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
NOT_UNITS = {"pkg", "common", "include", "lint"}
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]
HEADER = (
    "# Deliberate test bugs: one-line faults planted on purpose to check that the tests catch\n"
    "# them. scripts/mutants.py applies each one to a copy of the repository, never to this\n"
    "# tree, so no RTL file holds one. Rows are only added; a row leaves only when its mutant\n"
    "# does not build or its line is gone. The test column names the pytest cases that catch\n"
    "# the mutant, or the proof that it is equivalent.\n"
)
BUILD = Path(os.environ.get("YWM_BUILD", REPO / "build"))
MUTANT_TIMEOUT_FLOOR = 1200.0
KILLED = "killed"
EQUIVALENT = "equivalent"

# LINE SELECTION
SKIP_START = re.compile(
    r"^\s*(//|`|\.|module\b|endmodule\b|import\b|input\b|output\b|parameter\b|localparam\b|"
    r"typedef\b|logic\b|bit\b|int\b|genvar\b|for\b|function\b|return\b|automatic\b|\)|\(|#)")
STATEMENT = re.compile(r"(<=|[^=!<>]=[^=])|^\s*(end else )?if \(|^\s*(unique |priority )?case \(")
RESET_TEST = re.compile(r"if \(!rst_n")
CONTROL = re.compile(
    r"\b(if|case)\b|\?|valid|ready|gnt|grant|req|_en\b|\ben\b|state|count|ptr|age|busy|done|"
    r"full|empty|last|abort|err|halt|wait|flush|stall|hold|credit|tag|slot|phase|pending|sel|"
    r"rst|first|issue|retire|dispatch|aged")

# OPERATORS (name, pattern, replacement); each changes the first match on the line
OPERATORS = [
    ("eq_to_ne", re.compile(r"=="), "!="),
    ("ne_to_eq", re.compile(r"!="), "=="),
    ("lt_to_le", re.compile(r"(?<=\s)<(?=\s)"), "<="),
    ("gt_to_ge", re.compile(r"(?<=\s)>(?=\s)"), ">="),
    ("plus_to_minus", re.compile(r"(?<=\s)\+(?=\s)"), "-"),
    ("minus_to_plus", re.compile(r"(?<=\s)-(?=\s)"), "+"),
    ("land_to_lor", re.compile(r"&&"), "||"),
    ("lor_to_land", re.compile(r"\|\|"), "&&"),
    ("and_to_or", re.compile(r"(?<=\s)&(?=\s)"), "|"),
    ("or_to_and", re.compile(r"(?<=\s)\|(?=\s)"), "&"),
    ("reset_flip", re.compile(r"(?<=<= )'0(?=;)"), "'1"),
    ("bit_flip", re.compile(r"1'b([01])"), None),
    ("const_plus_one", re.compile(r"(\d+)'d(\d+)"), None),
    ("invert_condition", re.compile(r"\bif \((.*)\) begin"), None),
]


def mutate(code, operator):
    """Return code with one fault of the operator, or None where it does not apply."""
    name, pattern, replacement = operator
    match = pattern.search(code)
    if match is None:
        return None
    if name == "bit_flip":
        new = "1'b1" if match.group(1) == "0" else "1'b0"
    elif name == "const_plus_one":
        width, value = int(match.group(1)), int(match.group(2)) + 1
        if value >= 1 << width:
            return None
        new = f"{width}'d{value}"
    elif name == "invert_condition":
        new = f"if (!({match.group(1)})) begin"
    else:
        new = replacement
    return code[:match.start()] + new + code[match.end():]


def units(root):
    return sorted(p.name for p in (root / "rtl").iterdir() if p.is_dir() and p.name not in NOT_UNITS)


def changed_lines(root, path, revision):
    """Line numbers of path added or changed since revision, from git diff."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", str(path.relative_to(root))],
                          cwd=root, capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def candidate_lines(root, unit_names, since=None):
    """Yield (unit, file, line number, text, is control) for every line a fault can go on.

    With since, only lines added or changed after that git revision are offered.
    """
    for unit in unit_names:
        for path in sorted((root / "rtl" / unit).glob("*.sv")):
            if path.name.endswith("_pkg.sv"):
                continue
            allowed = changed_lines(root, path, since) if since else None
            in_checks = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                stripped = text.strip()
                if stripped.startswith("`ifdef YWM_ASSERTS_ON"):
                    in_checks = True
                if in_checks:
                    in_checks = not stripped.startswith("`endif")
                    continue
                code = text.split("//")[0]
                if SKIP_START.match(code) or not STATEMENT.search(code) or RESET_TEST.search(code):
                    continue
                if allowed is not None and number not in allowed:
                    continue
                if not any(mutate(code, op) for op in OPERATORS):
                    continue
                yield unit, str(path.relative_to(root)), number, text, bool(CONTROL.search(code))


# units whose RTL is tested through another unit's testbench
TESTED_WITH = {"opc": "dot"}


def catching_test(root, unit):
    unit_dir = root / "dv" / "unit" / TESTED_WITH.get(unit, unit)
    tests = sorted(unit_dir.glob("test_*.py")) if unit_dir.is_dir() else []
    return str(tests[0].relative_to(root)) if tests else "dv/top"


# TABLE


def read_table(path):
    rows = []
    if path.exists():
        for text in path.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                raise SystemExit(f"{path}: malformed row: {text}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    lines = [HEADER + "\t".join(COLUMNS)]
    lines += ["\t".join(str(row[c]) for c in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def shuf(items, count, seed):
    """Draw count items with shuf, fed a byte stream fixed by the seed."""
    if count <= 0 or not items:
        return []
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed).randbytes(1 << 16))
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True,
                                check=True)
    return result.stdout.splitlines()


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    unit_names = args.units or units(REPO)
    pool = {True: [], False: []}
    texts = {}
    for unit, file, number, text, control in candidate_lines(REPO, unit_names, args.since):
        if (file, number) in taken:
            continue
        key = f"{file}:{number}"
        pool[control].append(key)
        texts[key] = (unit, file, number, text)
    # Half in control logic; a short class is topped up from the other.
    control = shuf(pool[True], (args.count + 1) // 2, args.seed)
    data = shuf(pool[False], args.count - len(control), args.seed + 1)
    if len(control) + len(data) < args.count:
        rest = [k for k in pool[True] if k not in control]
        control += shuf(rest, args.count - len(control) - len(data), args.seed + 2)
    picked = control + data
    if len(picked) < args.count:
        raise SystemExit(f"only {len(picked)} candidate lines for {args.count} mutants")
    print(f"{len(control)} control and {len(data)} datapath lines drawn")

    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    rng = random.Random(args.seed)
    for key in picked:
        unit, file, number, text = texts[key]
        code, _, comment = text.partition("//")
        options = [m for m in (mutate(code, op) for op in OPERATORS) if m]
        new = rng.choice(options) + ("//" + comment if comment else "")
        rows.append({"id": next_id, "unit": unit, "file": file, "line": number,
                     "old": text.strip(), "new": new.strip(), "test": catching_test(REPO, unit),
                     "status": "new"})
        next_id += 1
    write_table(args.table, rows)
    print(f"{len(picked)} mutants added to {args.table}")
    return 0


# RUN


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    ignore = shutil.ignore_patterns(".git", "build", "__pycache__", ".pytest_cache")
    shutil.copytree(REPO, target, ignore=ignore)


def locate(lines, row):
    """Return the index of the row's line in the file, following it if it moved."""
    number = int(row["line"]) - 1
    if 0 <= number < len(lines) and lines[number].strip() == row["old"]:
        return number
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def lint_unit(copy, unit, env):
    unit_list = f"rtl/{unit}/ywm_{unit}.f"
    if not (copy / unit_list).exists():
        unit_list = "rtl/ywm_top.f"
    filelists = ["rtl/pkg/ywm_pkg.f", "rtl/common/ywm_common.f", unit_list]
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
    for filelist in filelists:
        command += ["-f", filelist]
    return subprocess.run(command, cwd=copy, env=env, capture_output=True, text=True).returncode == 0


def test_ids(row):
    """The pytest node ids (or a file) named in the row's test column."""
    return row["test"].split()


def baseline_of(outcomes, test):
    """The baseline outcomes of a node id, or of every case of a whole test file.

    Only a case of a whole file may be a known failure (xfail); a named case must pass.
    """
    if "::" in test:
        result = outcomes.get(test, ("missing", 0.0))
        return [("named xfail", result[1]) if result[0] == "xfail" else result]
    cases = [result for node, result in outcomes.items() if node.startswith(f"{test}::")]
    return cases or [("missing", 0.0)]


def test_file(row):
    return test_ids(row)[0].split("::")[0]


def compiler_cache():
    """Environment that sends every C++ compile of a Verilator build through ccache.

    ccache keys an object on the source file, every header it includes and the compiler
    options, so a generated file that a mutant changes is always compiled again.
    """
    if shutil.which("ccache") is None:
        raise SystemExit("ccache is not on PATH; make mutants needs it (apt package ccache)")
    cache = os.environ.get("CCACHE_DIR", str(BUILD / "ccache"))
    return {"OBJCACHE": "ccache", "CCACHE_DIR": cache, "CCACHE_NOHASHDIR": "1",
            "CCACHE_MAXSIZE": "20G"}


def pytest_outcomes(junit):
    """Map each node id in a pytest JUnit file to (outcome, seconds)."""
    outcomes = {}
    if not junit.exists():
        return outcomes
    for case in ElementTree.parse(junit).getroot().iter("testcase"):
        node = case.get("classname", "").replace(".", "/") + ".py::" + case.get("name", "")
        outcome = "passed"
        for child in case:
            if child.tag in ("failure", "error"):
                outcome = "failed" if child.tag == "failure" else "error"
            elif child.tag == "skipped":
                outcome = "xfail" if "xfail" in (child.get("type") or "") else "skipped"
        outcomes[node] = (outcome, float(case.get("time", 0.0)))
    return outcomes


def cocotb_failures(run_folder):
    """Names of the cocotb test cases that failed, from the results files under run_folder."""
    failed = []
    for results in sorted(run_folder.rglob("results.xml")):
        for case in ElementTree.parse(results).getroot().iter("testcase"):
            if any(child.tag in ("failure", "error") for child in case):
                failed.append(case.get("name"))
    return failed


# process groups of the pytest runs in progress, and the locks of the copies in use
RUNNING = set()
HELD = []


def stop_runs(signum, frame):
    for group in list(RUNNING):
        with contextlib.suppress(ProcessLookupError):
            os.killpg(group, signal.SIGKILL)
    raise SystemExit(128 + signum)


def run_pytest(root, tests, env, timeout, junit, jobs=1, exitfirst=False):
    """Return ('pass' | 'fail' | 'timeout' | 'error', seconds)."""
    start = time.monotonic()
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
               f"--junitxml={junit}", "-o", "junit_family=xunit2"]
    command += ["-x"] if exitfirst else []
    command += ["-n", str(jobs), "--dist", "load"] if jobs > 1 else []
    command += tests
    # The run gets a session of its own, so that a time-out also stops its builds and
    # simulators.
    process = subprocess.Popen(command, cwd=root, env=env, stdout=subprocess.DEVNULL,
                               stderr=subprocess.DEVNULL, start_new_session=True)
    RUNNING.add(process.pid)
    try:
        returncode = process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return "timeout", time.monotonic() - start
    finally:
        RUNNING.discard(process.pid)
    outcome = {0: "pass", 1: "fail"}.get(returncode, "error")
    return outcome, time.monotonic() - start


def apply_mutant(path, row):
    """Write the row's new text over its line and return the original file, or None if gone."""
    if not path.exists():
        return None
    original = path.read_text()
    lines = original.splitlines()
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines) + "\n")
    return original


def run_mutant(worker, row, tests, timeout, exitfirst=True, jobs=1):
    """Apply one row to the worker's copy, run tests there and return (status, failed nodes).

    A mutant counts as killed only when a cocotb test case of the run failed, which is a
    testbench check or its cycle watchdog. A build error, a crash without results or a
    time-out is not a kill.
    """
    copy, build = worker["copy"], worker["build"]
    env = dict(os.environ, YWM_BUILD=str(build), TMPDIR="/tmp", **compiler_cache())
    # Every testbench is built again in the copy. The compiler cache serves the
    # generated C++ files that the mutant leaves unchanged.
    shutil.rmtree(build, ignore_errors=True)
    build.mkdir(parents=True)
    junit = build / "junit.xml"

    path = copy / row["file"]
    original = apply_mutant(path, row)
    if original is None:
        return "gone", []
    try:
        if not lint_unit(copy, row["unit"], env):
            return "no-build", []
        outcome, _ = run_pytest(copy, tests, env, timeout, junit, jobs=jobs,
                                exitfirst=exitfirst)
    finally:
        path.write_text(original)
    outcomes = pytest_outcomes(junit)
    failed = [f"{node} ({seconds:.0f} s)" for node, (result, seconds) in outcomes.items()
              if result == "failed"]

    # A known failure (xfail) of a whole file fails in its cocotb results too, so its
    # cases do not count.
    known = {node.partition("[")[2].rstrip("]") for node, (result, _) in outcomes.items()
             if result == "xfail"}
    if outcome == "fail" and set(cocotb_failures(build / "run")) - known:
        return KILLED, failed
    return {"pass": "survived", "fail": "error"}.get(outcome, outcome), failed


def make_workers(count, purpose):
    work = BUILD / "mutants" / purpose
    # A second run in the same build folder would overwrite these copies under the first.
    work.mkdir(parents=True, exist_ok=True)
    lock = open(work.with_suffix(".lock"), "a")
    try:
        fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
    except BlockingIOError:
        raise SystemExit(f"another mutant run is using {work}") from None
    HELD.append(lock)
    workers = [{"copy": work / f"copy{i}", "build": work / f"build{i}", "last": None}
               for i in range(count)]
    for worker in workers:
        copy_tree(worker["copy"])
    return workers


def share_out(workers, rows, task):
    """Run task(worker, row) for every row, one row at a time per worker.

    A worker takes the next row of the test file it ran last, if any, so that its copy
    builds the same testbenches again and the compiler cache hits the most.
    """
    pending = list(rows)
    lock = threading.Lock()
    results = []

    def next_row(worker):
        with lock:
            if not pending:
                return None
            same = [row for row in pending if test_file(row) == worker["last"]]
            row = (same or pending)[0]
            pending.remove(row)
            worker["last"] = test_file(row)
            return row

    def loop(worker):
        while (row := next_row(worker)) is not None:
            result = task(worker, row)
            with lock:
                results.append((row, result))

    threads = [threading.Thread(target=loop, args=(worker,), daemon=True) for worker in workers]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return results


def select(args):
    rows = read_table(args.table)
    chosen = [r for r in rows if (not args.units or r["unit"] in args.units)
              and (not args.ids or int(r["id"]) in args.ids)]
    return rows, chosen


def run(args):
    rows, chosen = select(args)
    # A row proved equivalent names its proof as its test; the proof runs with
    # the other tests, so it is not applied to a copy here.
    proved = [r for r in chosen if r["status"] == EQUIVALENT]
    selected = [r for r in chosen if r["status"] != EQUIVALENT]
    for row in proved:
        print(f"mutant {row['id']} ({row['file']}:{row['line']}): equivalent, {row['test']}")
    if not selected and proved:
        return 0
    if not selected:
        print("no mutants selected")
        return 1
    compiler_cache()
    started = time.monotonic()

    # BASELINE
    # Every named test must pass on the unchanged tree before a failure can count as a
    # kill. The baselines run in this tree with its own build folder, so they reuse the
    # simulator builds that make test left there.
    tests = sorted({test for row in selected for test in test_ids(row)})
    junit = BUILD / "mutants" / "baseline.xml"
    junit.parent.mkdir(parents=True, exist_ok=True)
    junit.unlink(missing_ok=True)
    env = dict(os.environ, YWM_BUILD=str(BUILD), TMPDIR="/tmp")
    outcome, seconds = run_pytest(REPO, tests, env, args.timeout, junit,
                                  jobs=min(args.jobs, len(tests)))
    baseline = pytest_outcomes(junit)
    print(f"baseline of {len(tests)} tests: {outcome} in {seconds:.0f} s", flush=True)
    timeout = {}
    for row in selected:
        results = [result for test in test_ids(row) for result in baseline_of(baseline, test)]
        if any(result not in ("passed", "xfail") for result, _ in results):
            row["status"] = "error"
            print(f"mutant {row['id']}: baseline of {row['test']} did not pass", flush=True)
            continue
        # The mutant also builds its testbench in its copy.
        timeout[row["id"]] = min(args.timeout,
                                 max(MUTANT_TIMEOUT_FLOOR, 5 * sum(t for _, t in results)))

    # MUTANTS
    runnable = [r for r in selected if r["id"] in timeout]
    runnable.sort(key=lambda r: (-timeout[r["id"]], test_file(r)))
    workers = make_workers(max(1, min(args.jobs, len(runnable))), "run")

    def task(worker, row):
        status, _ = run_mutant(worker, row, test_ids(row), timeout[row["id"]])
        print(f"mutant {row['id']} ({row['file']}:{row['line']}): {status}", flush=True)
        return status

    for row, status in share_out(workers, runnable, task):
        row["status"] = status
    write_table(args.table, rows)

    counts = {}
    for row in selected:
        counts[row["status"]] = counts.get(row["status"], 0) + 1
    print(", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    print(f"{len(selected)} mutants in {time.monotonic() - started:.0f} s "
          f"with {len(workers)} copies")
    return 0 if counts.get(KILLED, 0) == len(selected) else 1


def find(args):
    """Run each row against its whole test file and list the test cases that fail."""
    _, chosen = select(args)
    selected = [r for r in chosen if r["status"] != EQUIVALENT]
    if not selected:
        print("no mutants selected")
        return 1
    workers = make_workers(max(1, min(args.jobs, len(selected))), "find")

    def task(worker, row):
        status, failed = run_mutant(worker, row, [test_file(row)], args.timeout,
                                    exitfirst=False, jobs=args.test_jobs)
        print(f"mutant {row['id']} ({row['file']}:{row['line']}): {status} by "
              f"{' '.join(failed) or 'nothing'}", flush=True)
        return status

    share_out(workers, selected, task)
    return 0


def prune(args):
    rows = read_table(args.table)
    kept = [r for r in rows if r["status"] not in ("no-build", "gone")]
    for row in rows:
        if row not in kept:
            print(f"removed mutant {row['id']} ({row['status']})")
    write_table(args.table, kept)
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows for newly drawn lines")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--units", nargs="*")
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--since", metavar="REVISION",
                             help="draw only from lines added or changed after this git revision")
    run_parser = commands.add_parser("run", help="run mutants on copies and record the outcome")
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--ids", type=int, nargs="*")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--timeout", type=float, default=1800.0)
    find_parser = commands.add_parser("find", help="run mutants against their whole test file "
                                      "and list the test cases that fail")
    find_parser.add_argument("--units", nargs="*")
    find_parser.add_argument("--ids", type=int, nargs="*")
    find_parser.add_argument("--jobs", type=int, default=2)
    find_parser.add_argument("--timeout", type=float, default=3600.0)
    find_parser.add_argument("--test-jobs", type=int, default=1,
                             help="pytest workers in each copy")
    commands.add_parser("prune", help="remove rows that do not build or whose line is gone")
    args = parser.parse_args()
    signal.signal(signal.SIGINT, stop_runs)
    signal.signal(signal.SIGTERM, stop_runs)
    return {"draw": draw, "run": run, "find": find, "prune": prune}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
