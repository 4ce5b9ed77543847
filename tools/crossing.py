#!/usr/bin/env python3
"""Worst paths between the top-level units, from the reports of synth.tcl."""
import argparse
import pathlib
import re
import sys

# timing of the whole (report_checks)
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)$")
STARTPOINT = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
HEADING = re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
STEP = re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+ [v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+ -> \S+ \(\S+\) \S+$")
ARRIVAL = re.compile(r"^\s+-?[\d.]+\s+arrival at (\S+) \(\S+\)$")
REQUIRED = re.compile(r"^\s+-?[\d.]+\s+required$")
SLACK = re.compile(r"^\s+(-?[\d.]+)\s+slack \((met|violated)\)$")
NO_PATH = "no path is found"

# estimate of the layout (report_estimate)
MODULE = re.compile(r"^Module (\S+): period [\d.]+, of which the aim leaves [\d.]+ unused$")
ESTIMATE_PATH = re.compile(
    r"^Path from (\S+) to (\S+): starts at -?[\d.]+, arrives at -?[\d.]+, "
    r"is needed at -?[\d.]+, slack (-?[\d.]+)$")


def fail(message):
    sys.exit(f"crossing: {message}")


def owner(pin, units):
    """Unit of a register or macro pin; None for a port of the top."""
    if "/" not in pin:
        return None
    prefix = pin.split("/", 1)[0]
    return prefix if prefix in units else "top"


def read_units(path):
    units = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 3 or not fields[0].isdigit() or not fields[2].isdigit():
            fail(f"{path}:{number}: unparsed line: {line!r}")
        if int(fields[2]) == 0 and fields[1] != "top":
            fail(f"{path}:{number}: unit {fields[1]} has no registers")
        units[fields[1]] = (int(fields[0]), int(fields[2]))
    if "top" not in units or len(units) < 2:
        fail(f"{path}: no units")
    return units


def read_checks(path, unit, units):
    """Paths of report_checks into one unit; each must start in another unit."""
    lines = [line for line in path.read_text().splitlines() if line.strip()]
    if lines == [NO_PATH]:
        return []
    if not lines:
        fail(f"{path}: empty report")
    paths = []
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        where = f"{path}:{number}"
        if not line.strip():
            continue
        match = ENDPOINT.match(line)
        if match:
            if current is not None:
                fail(f"{where}: path of {current['end']} has no slack line")
            current = {"end": match.group(1), "slack": float(match.group(2)), "start": None}
            continue
        if current is None:
            fail(f"{where}: unparsed line: {line!r}")
        match = STARTPOINT.match(line)
        if match:
            current["start"] = match.group(1)
            continue
        if HEADING.match(line) or STEP.match(line) or REQUIRED.match(line) or ARRIVAL.match(line):
            continue
        match = SLACK.match(line)
        if match:
            if current["start"] is None:
                fail(f"{where}: path of {current['end']} has no startpoint")
            if abs(float(match.group(1)) - current["slack"]) > 0.001:
                fail(f"{where}: slack differs from that of the endpoint line")
            start_unit = owner(current["start"], units)
            end_unit = owner(current["end"], units)
            if end_unit != unit or start_unit in (None, unit):
                fail(f"{where}: path from {current['start']} to {current['end']} "
                     f"does not cross into {unit}")
            paths.append((current["slack"], start_unit, end_unit, current["start"], current["end"]))
            current = None
            continue
        fail(f"{where}: unparsed line: {line!r}")
    if current is not None:
        fail(f"{path}: the last path has no slack line")
    return paths


def read_estimate(path, top, units):
    """Paths of the estimate in the section of the top, each with the units at its ends."""
    paths = []
    section = None
    for line in path.read_text().splitlines():
        match = MODULE.match(line)
        if match:
            section = match.group(1)
            continue
        match = ESTIMATE_PATH.match(line)
        if match:
            if section is None:
                fail(f"{path}: path before the first module section")
            if section == top:
                start, end, slack = match.group(1), match.group(2), float(match.group(3))
                paths.append((slack, owner(start, units), owner(end, units), start, end))
        elif line.startswith("Path "):
            fail(f"{path}: unparsed path line: {line!r}")
    if not paths:
        fail(f"{path}: no path in the section of {top}")
    return paths


def register(pin):
    """Register or macro of a pin, without its cell tag and bit index."""
    cell = pin.rsplit("/", 1)[0]
    cell = cell.split("$", 1)[0]
    return re.sub(r"(\[\d+\])+$", "", cell)


def pairs(paths):
    """The worst path between each pair of registers, with the number of endpoints listed."""
    worst = {}
    count = {}
    for path in paths:
        key = (register(path[3]), register(path[4]))
        count[key] = count.get(key, 0) + 1
        if key not in worst:
            worst[key] = path
    return [(worst[key], count[key]) for key in worst]


def table(rows, out):
    out.append(f"{'slack ps':>10}  {'from':<24} {'to':<24} startpoint -> endpoint")
    for slack, start_unit, end_unit, start, end in rows:
        out.append(f"{slack:>10.1f}  {start_unit:<24} {end_unit:<24} {start} -> {end}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path, help="output folder of synthesis")
    parser.add_argument("--top", required=True)
    parser.add_argument("--count", type=int, default=10)
    parser.add_argument("--output", type=pathlib.Path, required=True)
    args = parser.parse_args()

    crossing = args.folder / "crossing"
    units_file = crossing / "units.txt"
    estimate_file = args.folder / "estimate.txt"
    for path in (units_file, estimate_file):
        if not path.is_file():
            fail(f"missing report {path}")
    units = read_units(units_file)

    paths = []
    for unit, (number, registers) in units.items():
        if registers == 0:
            continue
        report = crossing / f"into_{number}.txt"
        if not report.is_file():
            fail(f"missing report {report}")
        paths.extend(read_checks(report, unit, units))
    if not paths:
        fail("no path crosses between units")
    paths.sort(key=lambda path: (path[0], path[4]))

    estimate = read_estimate(estimate_file, args.top, units)
    estimate_crossing = sorted(
        (path for path in estimate if path[1] and path[2] and path[1] != path[2]),
        key=lambda path: (path[0], path[4]))

    out = [f"units: {' '.join(name for name in units if name != 'top')}, and top for the rest of {args.top}",
           "",
           f"Worst {min(args.count, len(paths))} paths between units by the timing of the whole",
           "(ideal clock, wires by fan-out, before repair; the worst path into each endpoint)"]
    table(paths[:args.count], out)
    grouped = pairs(paths)
    out += ["",
            f"Worst {min(args.count, len(grouped))} pairs of registers between units, by the same timing",
            "(bit indexes dropped; the count is of the endpoints listed for the pair)"]
    out.append(f"{'slack ps':>10}  {'from':<24} {'to':<24} {'count':>5}  start register -> end register")
    for (slack, start_unit, end_unit, start, end), number in grouped[:args.count]:
        out.append(f"{slack:>10.1f}  {start_unit:<24} {end_unit:<24} {number:>5}  "
                   f"{register(start)} -> {register(end)}")
    out += ["",
            f"Paths of the estimate of the layout that cross between units",
            f"({len(estimate_crossing)} of the {len(estimate)} in the section of {args.top}; "
            f"a pin of a module that is built apart ends its path there)"]
    if estimate_crossing:
        table(estimate_crossing, out)
    else:
        out.append("none")
    text = "\n".join(out) + "\n"
    args.output.write_text(text)
    print(text, end="")


if __name__ == "__main__":
    main()
