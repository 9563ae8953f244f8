#!/usr/bin/env python3
"""Merge the Verilator coverage and the cover points of a build folder and check the targets."""

import argparse
import fnmatch
import re
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

import yaml
from cocotb_coverage.coverage import merge_coverage

REPO = Path(__file__).resolve().parents[1]
WAIVERS = REPO / "dv" / "common" / "coverage_waivers.vlt"
KNOWN_UNHIT = REPO / "dv" / "common" / "cover_points_unhit.yml"
TARGET = 90.0
KINDS = ("line", "branch")
UNITS = ("cmd", "bar", "tdma", "tmem", "seq", "opc", "dot", "acc", "epi", "top", "common")
# the package and the assertion macros are shared by every unit
UNIT_OF_FOLDER = {"pkg": "common", "include": "common"}
HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
RTL_FOLDER = re.compile(r"(?:^|/)rtl/([^/]+)/[^/]+$")
# Verilator 5.052 never counts a case item or an if branch whose statement returns from
# a function, although the function itself is counted.
RETURNING_ITEM = re.compile(r"^\s*[\w', ]+:\s*return\b")
RETURNING_IF = re.compile(r"^\s*(end\s+)?(else\s+)?if\b.*\breturn\b")
WAIVER = re.compile(r'^coverage_off\s+-file\s+"([^"]+)"(?:\s+-lines\s+(\d+)(?:\s*-\s*(\d+))?)?\s*$')


class ReportError(Exception):
    pass


# WAIVERS
def read_waivers(path):
    """(file pattern, first line, last line, reason) of every coverage_off in the waiver file."""
    waivers, reason = [], []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if line.startswith("//"):
            reason.append(line[2:].strip())
        elif not line:
            reason = []
        elif line == "`verilator_config":
            continue
        else:
            match = WAIVER.match(line)
            if not match:
                raise ReportError(f"{path.name}:{number}: not a coverage_off line: {line}")
            if not reason:
                raise ReportError(f"{path.name}:{number}: waiver without a reason")
            pattern, first, last = match.groups()
            first = int(first) if first else None
            waivers.append((pattern, first, int(last) if last else first, " ".join(reason)))
    return waivers


def waived(point, waivers):
    for index, (pattern, first, last, _) in enumerate(waivers):
        if fnmatch.fnmatch(point["f"], pattern) and (
                first is None or first <= int(point["l"]) <= last):
            return index
    return None


# VERILATOR DATA
def read_points(path):
    """Every record of a coverage data file as (fields, count)."""
    lines = path.read_text(errors="replace").splitlines()
    if not lines or lines[0] != HEADER:
        raise ReportError(f"{path}: not a Verilator coverage file")
    points = []
    for number, line in enumerate(lines[1:], 2):
        match = RECORD.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line[:120]!r}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if not {"f", "l", "t"} <= fields.keys():
            raise ReportError(f"{path}:{number}: record without file, line or type")
        points.append((fields, int(match.group(2))))
    return points


def unit_of(filename):
    match = RTL_FOLDER.search(filename)
    if not match:
        return None
    return UNIT_OF_FOLDER.get(match.group(1), match.group(1))


def line_figures(merged, waivers):
    """Hits per source point, merged over instances and runs, with the waived points apart.

    A point is one line or branch record of one source position. Each instance of a module,
    in the engine or in a unit testbench, carries its own copy, and the point counts as hit
    when any copy was hit.
    """
    hits = {}
    waived_points = defaultdict(set)
    for fields, count in read_points(merged):
        if fields["t"] not in KINDS:
            continue
        key = (fields["t"], fields["f"], int(fields["l"]), fields.get("n", ""),
               fields.get("o", ""))
        index = waived(fields, waivers)
        if index is not None:
            waived_points[index].add(key)
            continue
        if unit_of(fields["f"]) not in UNITS:
            raise ReportError(f"coverage point outside rtl/ and not waived: "
                              f"{fields['f']}:{fields['l']}")
        hits[key] = hits.get(key, 0) + count
    return hits, waived_points


def table(hits):
    """{(unit, kind): [hit, total]} including the whole RTL as unit 'all'."""
    figures = defaultdict(lambda: [0, 0])
    for (kind, filename, _, _, _), count in hits.items():
        for unit in (unit_of(filename), "all"):
            figures[unit, kind][0] += count > 0
            figures[unit, kind][1] += 1
    return figures


def percent(hit, total):
    return 100.0 * hit / total


def report_lines(data, out, waivers, annotate):
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True)
    if annotate:
        subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                        "--annotate-min", "1", str(merged)], check=True, capture_output=True)
    hits, waived_points = line_figures(merged, waivers)
    figures = table(hits)
    failed = False

    print(f"{'unit':8} {'lines':>22} {'branches':>22}")
    for unit in (*UNITS, "all"):
        cells = []
        for kind in KINDS:
            hit, total = figures.get((unit, kind), (0, 0))
            if unit == "all" and total == 0:
                raise ReportError(f"no {kind} points in {merged}")
            cell = f"{hit}/{total} {percent(hit, total):5.1f}%" if total else "no points"
            below = total and percent(hit, total) < TARGET
            cells.append(f"{cell}{' <' if below else '  '}")
            if unit == "all" and below:
                failed = True
        print(f"{unit:8} {cells[0]:>22} {cells[1]:>22}")
    print(f"'<' marks a figure below the {TARGET:.0f}% target, which applies to 'all'")

    for index, (pattern, first, last, reason) in enumerate(waivers):
        where = pattern if first is None else f"{pattern} lines {first}-{last}"
        print(f"waiver {where}: {len(waived_points[index])} points in the data ({reason})")

    # unhit points of the RTL, one line each, for reading the holes
    sources = {}
    returning = defaultdict(int)
    hit_lines = {(filename, line) for (_, filename, line, _, _), count in hits.items() if count}
    with open(out / "unhit.txt", "w") as handle:
        for (kind, filename, line, column, comment), count in sorted(
                hits.items(), key=lambda item: (item[0][1], item[0][2], item[0][3])):
            if count:
                continue
            if filename not in sources:
                path = Path(filename)
                sources[filename] = path.read_text().splitlines() if path.exists() else []
            lines = sources[filename]
            text = lines[line - 1] if line <= len(lines) else ""
            following = lines[line].strip() if line < len(lines) else ""
            if comment in ("case", "if", "elsif") and (
                    RETURNING_ITEM.match(text) or RETURNING_IF.match(text)
                    or (comment == "if" and following.startswith("return"))):
                start = next((number for number in range(line, 0, -1)
                              if re.match(r"\s*function\b", lines[number - 1])), None)
                if start is not None and (filename, start) in hit_lines:
                    returning[unit_of(filename)] += 1
            name = re.sub(r".*?(rtl/)", r"\1", filename)
            handle.write(f"{name}:{line}:{column} {kind} {comment}: {text.strip()}\n")
    print(f"unhit points listed in {out / 'unhit.txt'}")
    if returning:
        listed = ", ".join(f"{unit} {count}" for unit, count in sorted(returning.items()))
        print(f"unhit case items and if branches that return from a function, which Verilator "
              f"does not count: {listed}")
    return failed


# COVER POINTS
def report_points(files, out):
    merged = out / "cover_points.yml"
    merge_coverage(lambda message: None, str(merged), *map(str, files))
    database = yaml.safe_load(merged.read_text()) or {}
    items = {name: item for name, item in database.items() if "bins:_hits" in item}
    if not items:
        raise ReportError(f"no cover points in {merged}")
    known = yaml.safe_load(KNOWN_UNHIT.read_text()) or {}
    missed, excused, stale = 0, 0, []
    for name, item in sorted(items.items()):
        print(f"{name}: {item['coverage']} of {item['size']} bins")
        for bin_, count in item["bins:_hits"].items():
            reason = known.get(name, {}).get(str(bin_))
            if count and reason:
                stale.append(f"{name} {bin_}")
            elif not count and reason:
                excused += 1
                print(f"    unhit, known issue: {bin_} ({reason})")
            elif not count:
                missed += 1
                print(f"    unhit: {bin_}")
    listed = {(name, str(bin_)) for name, bins in known.items() for bin_ in bins}
    absent = sorted(f"{name} {bin_}" for name, bin_ in listed
                    if str(bin_) not in map(str, items.get(name, {}).get("bins:_hits", {})))
    for entry in stale:
        print(f"known unhit bin is now hit, remove it from {KNOWN_UNHIT.name}: {entry}")
    for entry in absent:
        print(f"{KNOWN_UNHIT.name} names a bin that no cover point has: {entry}")
    print(f"{len(items)} cover points, {missed} bins unhit and {excused} more listed as known "
          f"issues, from {len(files)} runs")
    return bool(missed or stale or absent)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--waivers", type=Path, default=WAIVERS)
    parser.add_argument("--annotate", action="store_true",
                        help="also write the sources annotated with their counts")
    args = parser.parse_args()
    start = time.monotonic()
    out = args.build / "coverage_report"
    out.mkdir(parents=True, exist_ok=True)

    # Only the test runs count, not the mutant copies that share the build folder.
    def found(pattern):
        return sorted((args.build / "run").rglob(pattern))

    try:
        data = found("coverage*.dat")
        if not data:
            raise ReportError(f"no Verilator coverage data under {args.build}")
        points = found("coverage_*.yml")
        if not points:
            raise ReportError(f"no cover point data under {args.build}")
        print(f"RTL lines and branches, {len(data)} runs merged")
        failed = report_lines(data, out, read_waivers(args.waivers), args.annotate)
        print("Cover points")
        failed |= report_points(points, out)
    except (ReportError, subprocess.CalledProcessError, OSError, KeyError, ValueError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1
    print(f"report took {time.monotonic() - start:.1f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
