#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from pathlib import Path

TITLE = re.compile(r"^UNIT-BOUNDARY CROSSINGS, (SETUP|HOLD) AT \w+$")
CHECKS = ("SETUP", "HOLD")
HEADER = ["from", "port", "to", "ports", "bits", "slack", "startpoint", "->", "endpoint"]
SLACK = re.compile(r"^(-?\d+\.\d|none)$")
LITERAL = re.compile(r"``([^`]+)``")
ROW = re.compile(r"^   \* - ?(.*)$")
CELL = re.compile(r"^     - ?(.*)$")


class CheckError(Exception):
    pass


# TIMING REPORT
def read_table(path, lines, start, title):
    if start >= len(lines) or lines[start].split() != HEADER:
        raise CheckError(f"{path}: no header line under {title}")
    crossings = []
    for line in lines[start + 1:]:
        match = re.fullmatch(r"crossings: (\d+)", line)
        if match:
            if int(match.group(1)) != len(crossings):
                raise CheckError(f"{path}: {title}: {len(crossings)} crossings listed, "
                                 f"{match.group(1)} counted")
            return crossings
        fields = line.split()
        if (len(fields) != len(HEADER) or not fields[4].isdigit() or not SLACK.match(fields[5])
                or fields[7] != "->"):
            raise CheckError(f"{path}: unparsed line: {line}")
        crossings.append({"from": fields[0], "port": fields[1], "to": fields[2],
                          "ports": fields[3].split(",")})
    raise CheckError(f"{path}: {title} has no count line")


def read_crossings(path):
    """Crossings of the setup table, which the hold table must list in the same order."""
    lines = Path(path).read_text().splitlines()
    tables = {}
    for index, line in enumerate(lines):
        match = TITLE.match(line)
        if match:
            if match.group(1) in tables:
                raise CheckError(f"{path}: two crossing sections of {match.group(1).lower()}")
            tables[match.group(1)] = read_table(path, lines, index + 1, line)
    for check in CHECKS:
        if check not in tables:
            raise CheckError(f"{path}: no crossing section of {check.lower()}")
    if tables["SETUP"] != tables["HOLD"]:
        raise CheckError(f"{path}: the setup and hold sections list different crossings")
    return tables["SETUP"]


# ARCHITECTURE NOTES
def section(lines, title, underline):
    """Lines under a heading, up to the next heading of the same level or above."""
    levels = "=-~"
    start = None
    for index in range(len(lines) - 1):
        heading = lines[index + 1].strip()
        if not lines[index].strip() or len(heading) < 3 or set(heading) != {heading[0]}:
            continue
        if start is None:
            if lines[index].strip() == title and heading[0] == underline:
                start = index + 2
        elif heading[0] in levels[:levels.index(underline) + 1]:
            return lines[start:index]
    if start is None:
        raise CheckError(f"no section {title}")
    return lines[start:]


def first_list_table(lines, title):
    rows = None
    for line in lines:
        if rows is None:
            if line.startswith(".. list-table::"):
                rows = []
            continue
        match = ROW.match(line)
        if match:
            rows.append([match.group(1).strip()])
        elif CELL.match(line) and rows:
            rows[-1].append(CELL.match(line).group(1).strip())
        elif line.startswith("       ") and rows:
            rows[-1][-1] = f"{rows[-1][-1]} {line.strip()}".strip()
        elif line.strip() and not line.startswith("   :"):
            break
    if not rows or len(rows) < 2:
        raise CheckError(f"no table with rows in {title}")
    for row in rows:
        if len(row) != len(rows[0]):
            raise CheckError(f"{title}: row of {len(row)} cells, header of {len(rows[0])}: {row[0]}")
    return rows


def unit_rows(lines):
    rows = first_list_table(lines, "Unit boundaries")
    if "Ports" not in rows[0]:
        raise CheckError("Unit boundaries: no Ports column")
    ports = rows[0].index("Ports")
    entries = []
    for row in rows[1:]:
        match = re.match(r"^(\w+)\b.*\(([^()]*)\)$", row[0])
        names = LITERAL.findall(row[ports])
        if not match or not names:
            raise CheckError(f"Unit boundaries: no unit, receivers or ports in row {row[0]}")
        receivers = {name.strip() for name in re.split(r",|\band\b", match.group(2)) if name.strip()}
        entries.append((match.group(1), receivers, names))
    return entries


def block_rows(lines):
    entries = []
    for row in first_list_table(lines, "Block ports")[1:]:
        names = LITERAL.findall(row[0])
        if not names:
            raise CheckError(f"Block ports: no port name in row {row[0]}")
        entries.extend(names)
    return entries


def matches(name, patterns):
    return any(fnmatch.fnmatchcase(name, pattern) for pattern in patterns)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("report", help="block timing report")
    parser.add_argument("architecture", help="architecture notes in reStructuredText")
    args = parser.parse_args()

    try:
        crossings = read_crossings(args.report)
        boundaries = section(Path(args.architecture).read_text().splitlines(), "Unit boundaries", "-")
        units = unit_rows(boundaries)
        block = block_rows(section(boundaries, "Block ports", "~"))
    except (CheckError, OSError) as error:
        print(f"check_crossings: {error}", file=sys.stderr)
        return 1

    # Block inputs into units are budgeted by the block's own input delays.
    missing = []
    for crossing in crossings:
        source, port, target = crossing["from"], crossing["port"], crossing["to"]
        if source == "block":
            if target == "block":
                missing.append(f"block input {port} reaches block output "
                               f"{','.join(crossing['ports'])} through the top level alone")
        elif target == "block":
            missing += [f"{source} {port} into block output {name}: no row in Block ports"
                        for name in crossing["ports"] if not matches(name, block)]
        elif not any(unit == source.removesuffix("_unit") and target.removesuffix("_unit") in receivers
                     and matches(port, names) for unit, receivers, names in units):
            missing.append(f"{source} {port} into {target} {','.join(crossing['ports'])}: "
                           "no row in Unit boundaries")

    print("CROSSINGS AGAINST THE ARCHITECTURE NOTES")
    print(f"{len(crossings)} crossings of the timing report against {len(units)} rows of Unit boundaries "
          f"and {len(block)} port names of Block ports")
    for line in missing:
        print(f"missing: {line}")
    print("")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
