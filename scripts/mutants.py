#!/usr/bin/env python3
import argparse
import contextlib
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
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from queue import Queue
from xml.etree import ElementTree

REPO = Path(__file__).resolve().parents[1]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
BUILD = Path(os.environ.get("YWM_BUILD", REPO / "build"))
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]
COPY_MEMORY = 4 << 30  # a top-level or dot array build peaks at about 4 GB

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

# FAULT OPERATORS
# Each changes the first match on the line.
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"(?<=\s)<(?=\s)", "<="), (r"(?<=\s)>(?=\s)", ">="),
    (r"(?<=\s)\+(?=\s)", "-"), (r"(?<=\s)-(?=\s)", "+"), (r"&&", "||"), (r"\|\|", "&&"),
    (r"(?<=\s)&(?=\s)", "|"), (r"(?<=\s)\|(?=\s)", "&"), (r"(?<=<= )'0(?=;)", "'1"),
    (r"1'b([01])", lambda match: "1'b0" if match[1] == "1" else "1'b1"),
    (r"(\d+)'d(\d+)", lambda match: None if (int(match[2]) + 1) >> int(match[1])
     else f"{match[1]}'d{int(match[2]) + 1}"),
    (r"\bif \((.*)\) begin", lambda match: f"if (!({match[1]})) begin"),
]

RUNNING = set()


def mutate(code, operator):
    pattern, new = operator
    match = re.search(pattern, code)
    new = new(match) if match and callable(new) else new
    return None if match is None or new is None else code[:match.start()] + new + code[match.end():]


def candidate_lines(units):
    for unit in units:
        for path in sorted((REPO / "rtl" / unit).glob("*.sv")):
            if path.name.endswith("_pkg.sv"):
                continue
            in_checks = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if text.strip().startswith("`ifdef YWM_ASSERTS_ON"):
                    in_checks = True
                if in_checks:
                    in_checks = not text.strip().startswith("`endif")
                    continue
                code = text.split("//")[0]
                if (STATEMENT.search(code) and not SKIP_START.match(code)
                        and not RESET_TEST.search(code)
                        and any(mutate(code, op) for op in OPERATORS)):
                    yield f"{path.relative_to(REPO)}:{number}", (unit, text, CONTROL.search(code))


def read_table():
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]
    if lines[0].split("\t") != COLUMNS or any(len(row) != len(COLUMNS) for row in rows):
        raise SystemExit(f"{TABLE} has a malformed header or row")
    return rows


def shuf(items, count, seed):
    if count <= 0 or not items:
        return []
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed).randbytes(1 << 16))
        source.flush()
        return subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                              input="\n".join(items) + "\n", capture_output=True, text=True,
                              check=True).stdout.splitlines()


def draw(args):
    rows = read_table()
    units = args.units or sorted(p.name for p in (REPO / "rtl").iterdir() if p.is_dir()
                                 and p.name not in ("pkg", "common", "include", "lint"))
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    lines = {key: value for key, value in candidate_lines(units) if key not in taken}

    # Half in control logic, a short class topped up from the other
    control = shuf([key for key, value in lines.items() if value[2]], (args.count + 1) // 2,
                   args.seed)
    data = shuf([key for key, value in lines.items() if not value[2]],
                args.count - len(control), args.seed + 1)
    rest = [key for key, value in lines.items() if value[2] and key not in control]
    control += shuf(rest, args.count - len(control) - len(data), args.seed + 2)
    if len(control) + len(data) < args.count:
        raise SystemExit(f"only {len(control) + len(data)} candidate lines")

    # The test column names the unit's test folder until its catching cases are found.
    rng = random.Random(args.seed)
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    with TABLE.open("a") as table:
        for number, key in enumerate(control + data, start=next_id):
            unit, text, _ = lines[key]
            code, _, comment = text.partition("//")
            new = rng.choice([m for m in (mutate(code, op) for op in OPERATORS) if m])
            new += "//" + comment if comment else ""
            file, line = key.split(":")
            test = f"dv/unit/{'dot' if unit == 'opc' else unit}"
            table.write("\t".join([str(number), unit, file, line, text.strip(), new.strip(), test,
                                   "new"]) + "\n")
    print(f"{len(control)} control and {len(data)} datapath mutants added")
    return 0


def pytest(root, tests, env, timeout, log, options=()):
    """Return pytest's exit code, or None on a time-out, and the CPU seconds of its processes."""
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "--runxfail",
               *options, *tests]
    with open(log, "w") as output:
        # A session of its own lets a time-out stop the builds and simulators too.
        process = subprocess.Popen(command, cwd=root, env=env, stdout=output,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        RUNNING.add(process.pid)
        expired = threading.Event()

        def expire():
            expired.set()
            with contextlib.suppress(ProcessLookupError):
                os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
            RUNNING.discard(process.pid)
    code = None if expired.is_set() else os.waitstatus_to_exitcode(status)
    return code, usage.ru_utime + usage.ru_stime


def stop(signum, frame):
    for group in list(RUNNING):
        with contextlib.suppress(ProcessLookupError):
            os.killpg(group, signal.SIGKILL)
    os._exit(128 + signum)


def run_mutant(copy, row, env, timeout):
    path = copy / row["file"]
    original = path.read_text()
    lines = original.splitlines()
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        moved = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(moved) != 1:
            return "line gone", 0.0
        index = moved[0]
    lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
    path.write_text("\n".join(lines) + "\n")

    # A fresh build folder, so that only this mutant's cocotb results are read
    build = copy / "build"
    shutil.rmtree(build, ignore_errors=True)
    build.mkdir()
    log = BUILD / "mutants" / f"mutant_{row['id']}.log"
    try:
        code, cpu = pytest(copy, row["test"].split(), dict(env, YWM_BUILD=str(build)), timeout,
                           log, ["-x"])
    finally:
        path.write_text(original)

    # A kill is a failed testbench check, the testbench's cycle watchdog or an RTL assertion.
    # The simulator ends early on an assertion and on a crash alike (SimFailure), so only an
    # assertion message in the log makes such a failure a kill. A build error fails no case.
    failures = [child.get("type") for results in build.rglob("results.xml")
                for child in ElementTree.parse(results).getroot().iter()
                if child.tag in ("failure", "error")]
    asserted = "Assertion failed in" in log.read_text(errors="replace")
    if code == 1 and any(kind != "SimFailure" or asserted for kind in failures):
        return "killed", cpu
    return {None: "timed out", 0: "survived"}.get(code, "not run (build error or crash)"), cpu


def run(args):
    rows = [row for row in read_table() if not args.ids or int(row["id"]) in args.ids]
    for row in rows:
        row["test"] = " ".join(args.tests) if args.tests else row["test"]
        # A row names test cases, never a whole file, and an equivalent row names its proofs.
        proof = row["status"] == "equivalent"
        wrong = [test for test in row["test"].split()
                 if "::" not in test or proof != test.startswith("dv/formal/mutants/")]
        if not args.tests and (wrong or row["status"] not in ("killed", "equivalent")):
            raise SystemExit(f"mutant {row['id']}: status {row['status']}, tests {wrong}")
    if not rows:
        raise SystemExit("no mutants selected")

    cores = len(os.sched_getaffinity(0))
    memory = os.sysconf("SC_PAGE_SIZE") * os.sysconf("SC_PHYS_PAGES")
    copies = args.jobs or max(1, min(cores // 2, memory // COPY_MEMORY - 1))
    env = dict(os.environ, TMPDIR="/tmp", YWM_BUILD_JOBS=str(max(1, cores // copies)))
    env.setdefault("CCACHE_MAXSIZE", "20G")
    (BUILD / "mutants").mkdir(parents=True, exist_ok=True)
    started = time.monotonic()

    # BASELINE
    # Every named case passes on the unchanged tree before its failure can count, and the
    # proofs of the equivalent mutants run here. It uses the build folder of make test.
    tests = sorted({test for row in rows for test in row["test"].split()})
    log = BUILD / "mutants" / "baseline.log"
    code, cpu = pytest(REPO, tests, env, args.timeout, log, ["-n", str(min(copies, len(tests)))])
    print(f"baseline of {len(tests)} cases and proofs: exit {code} after "
          f"{time.monotonic() - started:.0f} s, {cpu:.0f} s CPU, {copies} jobs", flush=True)
    if code != 0:
        print(log.read_text()[-6000:])
        return 1
    for row in rows:
        if row["status"] == "equivalent":
            print(f"mutant {row['id']} ({row['file']}): proved equivalent", flush=True)

    # MUTANTS
    free = Queue()
    for index in range(copies):
        copy = BUILD / "mutants" / f"copy{index}"
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(REPO, copy, ignore=shutil.ignore_patterns(
            ".git", "build", "work", "__pycache__", ".pytest_cache"))
        free.put(copy)

    def task(row):
        copy = free.get()
        start = time.monotonic()
        try:
            outcome, cpu = run_mutant(copy, row, env, args.timeout)
        finally:
            free.put(copy)
        print(f"mutant {row['id']} ({row['file']}): {outcome} in "
              f"{time.monotonic() - start:.0f} s, {cpu:.0f} s CPU", flush=True)
        return outcome

    # The dot array builds are the longest. One copy takes their rows in turn from the start,
    # so that no two of them build at once, and the other copies take the rest.
    faults = [row for row in rows if row["status"] != "equivalent"]
    arrays = [row for row in faults if "dv/unit/dot/" in row["test"]]
    with ThreadPoolExecutor(copies) as pool:
        chain = pool.submit(lambda: [task(row) for row in arrays])
        outcomes = list(pool.map(task, [row for row in faults if row not in arrays]))
        outcomes += chain.result()
    survivors = len(faults) - outcomes.count("killed")
    print(f"{outcomes.count('killed')} killed, {len(rows) - len(faults)} proved equivalent, "
          f"{survivors} not killed, in {time.monotonic() - started:.0f} s with {copies} copies")
    return 1 if survivors else 0


def main():
    parser = argparse.ArgumentParser(description="one-line RTL faults of the mutation table")
    parser.add_argument("command", choices=["draw", "run"],
                        help="add newly drawn rows, or run each row on a copy of the tree")
    parser.add_argument("--count", type=int, default=30, help="rows to draw")
    parser.add_argument("--units", nargs="*", help="units to draw from")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ids", type=int, nargs="*", help="rows to run")
    parser.add_argument("--jobs", type=int, help="copies of the tree side by side")
    parser.add_argument("--timeout", type=float, default=3600.0)
    parser.add_argument("--tests", nargs="*",
                        help="run these tests instead of the named cases, to find one that fails")
    args = parser.parse_args()
    signal.signal(signal.SIGINT, stop)
    signal.signal(signal.SIGTERM, stop)
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
