#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
NETS = ("VDD", "VSS")
# Layouts whose input launch is not taken at one of their own registers
OWN_LAUNCH_EXEMPT = ("ywm_dot_array", "ywm_top")
# The timer gives a worst slack of about 1e42 ps when it times no path.
NO_PATH_SLACK = 1e20


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def corner_figures(path):
    figures = {}
    for line in read(path):
        if not line.strip():
            continue
        match = re.fullmatch(r"(cells|macros|unrouted_nets|powered_macros) (\d+)", line)
        if match:
            figures[match[1]] = int(match[2])
            continue
        match = re.fullmatch(r"area (\d+\.\d+)", line)
        if match:
            figures["area"] = float(match[1])
            continue
        match = re.fullmatch(
            r"(WC|BC) (setup|hold) (worst_slack|total_negative_slack) (-?\d+\.\d+)", line
        )
        if match:
            figures[(match[1], match[2], match[3])] = float(match[4])
            continue
        match = re.fullmatch(
            r"(WC|BC) register_clock_arrival min (-?\d+\.\d+) max (-?\d+\.\d+)", line
        )
        if match:
            figures[(match[1], "clock_arrival")] = (float(match[2]), float(match[3]))
            continue
        match = re.fullmatch(
            r"(WC|BC) hold_early_launch worst_slack (-?\d+\.\d+) "
            r"reference_arrival (-?\d+\.\d+) earliest_arrival (-?\d+\.\d+)",
            line,
        )
        if match:
            figures[(match[1], "early_launch")] = tuple(float(value) for value in match.groups()[1:])
            continue
        match = re.fullmatch(r"(WC|BC) hold_early_launch skipped", line)
        if match:
            figures[(match[1], "early_launch")] = None
            continue
        match = re.fullmatch(
            r"power_grid (VDD|VSS) (pass|fail) unconnected_instances (\d+) unconnected_shapes (\d+)",
            line,
        )
        if match:
            figures[("power_grid", match[1])] = (match[2] == "pass", int(match[3]), int(match[4]))
            continue
        raise ReportError(f"{path}: unparsed line: {line}")

    wanted = ["cells", "macros", "area", "unrouted_nets", "powered_macros"]
    wanted += [("power_grid", net) for net in NETS]
    wanted += [(corner, "clock_arrival") for corner in CORNERS]
    wanted += [(corner, "early_launch") for corner in CORNERS]
    wanted += [
        (corner, check, figure)
        for corner in CORNERS
        for check in CHECKS
        for figure in ("worst_slack", "total_negative_slack")
    ]
    missing = [str(key) for key in wanted if key not in figures]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return figures


def drc_violations(path):
    # The router's report lists each violation as a type line, its sources
    # and its box. A clean route leaves the report empty.
    count = 0
    for line in read(path):
        if line.startswith("violation type:"):
            count += 1
        elif not re.fullmatch(r"\s*(srcs:.*|bbox = .*|)", line):
            raise ReportError(f"{path}: unparsed line: {line}")
    return count


def router_violations(path):
    counts = re.findall(r"Number of violations = (\d+)", "\n".join(read(path)))
    if not counts:
        raise ReportError(f"{path}: no violation count from the router")
    return int(counts[-1])


def run_figures(path):
    text = "\n".join(read(path))
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not wall or not peak:
        raise ReportError(f"{path}: no wall time or peak memory")
    seconds = 0.0
    for part in wall[1].split(":"):
        seconds = seconds * 60 + float(part)
    return seconds, int(peak[1]) / 1024 / 1024


def table(work, variant, design, time_file, macros):
    """Print the table of one layout run and return whether it passed."""
    reports = work / "reports/asap7" / design / variant
    logs = work / "logs/asap7" / design / variant
    try:
        figures = corner_figures(reports / "6_corners.rpt")
        drc = drc_violations(reports / "5_route_drc.rpt")
        router = router_violations(logs / "5_2_route.log")
        run = run_figures(time_file)
    except ReportError as error:
        print(f"{design} ({variant}): FAIL, {error}")
        return False

    # figure, value, pass
    rows = [
        ("cells", f"{figures['cells']}", True),
        ("macros", f"{figures['macros']}", figures["macros"] == macros),
        ("area (um2)", f"{figures['area']:.1f}", True),
    ]
    for corner in CORNERS:
        for check in CHECKS:
            worst = figures[(corner, check, "worst_slack")]
            total = figures[(corner, check, "total_negative_slack")]
            if worst >= NO_PATH_SLACK:
                rows.append((f"{corner} {check} worst slack (ps)", "no path", False))
            else:
                rows.append((f"{corner} {check} worst slack (ps)", f"{worst:.1f}", worst >= 0))
            rows.append((f"{corner} {check} total negative slack (ps)", f"{total:.1f}", total >= 0))
    for corner in CORNERS:
        early, late = figures[(corner, "clock_arrival")]
        rows.append((f"{corner} register clock arrival (ps)", f"{early:.1f}-{late:.1f}", True))

    # A layout that launches its inputs from its own register must give the
    # hold slack with that launch moved to its earliest register, and one
    # that launches them otherwise must say that it was not timed.
    exempt = design in OWN_LAUNCH_EXEMPT
    for corner in CORNERS:
        early_launch = figures[(corner, "early_launch")]
        name = f"{corner} hold slack, early launch (ps)"
        if early_launch is None:
            rows.append((name, "skipped", None if exempt else False))
            continue
        slack, reference, _ = early_launch
        rows.append((f"{corner} launch pin clock arrival (ps)", f"{reference:.1f}", True))
        if slack >= NO_PATH_SLACK:
            rows.append((name, "no path", False))
        else:
            rows.append((name, f"{slack:.1f}", slack >= 0 and not exempt))
    rows.append(("unrouted nets", str(figures["unrouted_nets"]), figures["unrouted_nets"] == 0))
    rows.append(("router DRC violations", str(max(drc, router)), drc == 0 and router == 0))
    for net in NETS:
        passed, instances, shapes = figures[("power_grid", net)]
        rows.append((f"{net} power grid check", "pass" if passed else "fail", passed))
        rows.append((f"{net} unconnected instances", str(instances), instances == 0))
        rows.append((f"{net} unconnected shapes", str(shapes), shapes == 0))
    powered = figures["powered_macros"]
    rows.append(("macros on VDD and VSS", str(powered), powered == figures["macros"] == macros))
    rows.append(("wall time (s)", f"{run[0]:.0f}", True))
    rows.append(("peak memory (GB)", f"{run[1]:.2f}", True))

    print(f"{design} ({variant})")
    print(f"  {'figure':<34} {'value':>10}  result")
    for name, value, passed in rows:
        result = {True: "ok", False: "FAIL", None: "n/a"}[passed]
        print(f"  {name:<34} {value:>10}  {result}")
    if any(passed is None for _, _, passed in rows):
        print("  hold with an early launch is not timed for this layout, because its inputs are"
              " not launched from one of its own registers")
    failed = [name for name, _, passed in rows if passed is False]
    print(f"  {'FAIL' if failed else 'pass'}")
    return not failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--variant", default="pnr")
    parser.add_argument("--run", action="append", nargs=3, required=True,
                        metavar=("DESIGN", "TIME", "MACROS"),
                        help="a layout run, the output of /usr/bin/time -v for it and its macro count")
    args = parser.parse_args()

    passed = True
    for design, time_file, macros in args.run:
        passed = table(args.work, args.variant, design, Path(time_file), int(macros)) and passed
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
