#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)$")
STARTPOINT = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
STEP = re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+ [v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+ -> \S+ \(\S+\) (\S+)$")
ARRIVAL = re.compile(r"^\s+(-?[\d.]+)\s+arrival at (\S+) \(\S+\)$")
SLACK = re.compile(r"^\s+(-?[\d.]+)\s+slack \((met|violated)\)$")


def fail(message):
    sys.exit(f"reset budget: {message}")


def read_paths(path):
    """Endpoint, startpoint, arrival and slack of each path of a report_checks report."""
    if not path.is_file():
        fail(f"missing {path}")
    paths = []
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if match := ENDPOINT.match(line):
            current = {"endpoint": match[1]}
            paths.append(current)
        elif match := STARTPOINT.match(line):
            if current is None:
                fail(f"{path}:{number}: startpoint without endpoint")
            current["startpoint"] = match[1]
        elif match := STEP.match(line):
            if current is None:
                fail(f"{path}:{number}: step without endpoint")
            current["net"] = match[1]
        elif match := ARRIVAL.match(line):
            if current is None or match[2] != current["endpoint"]:
                fail(f"{path}:{number}: arrival at another pin than the endpoint")
            current["arrival"] = float(match[1])
        elif match := SLACK.match(line):
            if current is None:
                fail(f"{path}:{number}: slack without endpoint")
            current["slack"] = float(match[1])
    for entry in paths:
        if {"startpoint", "net", "arrival", "slack"} - entry.keys():
            fail(f"{path}: path to {entry['endpoint']} is not whole")
    if not paths:
        fail(f"{path}: no path")
    return paths


def read_table(path, columns):
    if not path.is_file():
        fail(f"missing {path}")
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split("\t")
        if len(fields) != columns:
            fail(f"{path}:{number}: unparsed line: {line!r}")
        rows.append((number, fields))
    if not rows:
        fail(f"{path}: empty")
    return rows


def read_nets(reset_dir):
    """Pins and startpoints of each net that reaches reset pins."""
    path = reset_dir / "nets.txt"
    nets = {}
    for number, fields in read_table(path, 4):
        if not fields[0].isdigit() or not fields[2].isdigit():
            fail(f"{path}:{number}: unparsed line")
        nets[fields[0]] = {"name": fields[1], "pins": int(fields[2]), "sources": fields[3].split()}
    return nets


def time_net(reset_dir, number, net):
    """Arrival and slack of the latest path into the pins of one net, read once."""
    if "arrival" not in net:
        report = reset_dir / f"net_{number}.txt"
        paths = read_paths(report)
        for entry in paths:
            if entry["net"] != net["name"]:
                fail(f"{report}: path to {entry['endpoint']} ends on net {entry['net']}, "
                     f"not {net['name']}")
        net["arrival"] = max(entry["arrival"] for entry in paths)
        net["slack"] = min(entry["slack"] for entry in paths)
    return net["arrival"], net["slack"]


def read_instances(path, nets):
    rows = read_table(path, 3)
    number, head = rows[0]
    if head[0] != "budget":
        fail(f"{path}:1: no budget line")
    budget = (float(head[1]), float(head[2]))
    instances = []
    for number, fields in rows[1:]:
        counts = {}
        for item in fields[2].split():
            net, _, count = item.partition(":")
            if net not in nets or not count.isdigit():
                fail(f"{path}:{number}: unknown net or count {item!r}")
            counts[net] = int(count)
        instances.append({"path": fields[0], "unit": fields[1], "nets": counts})
    if not instances:
        fail(f"{path}: no laid-out unit instance")
    return budget, instances


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir", type=pathlib.Path)
    parser.add_argument("--source", required=True, help="instance of the reset synchronizer")
    parser.add_argument("--output", type=pathlib.Path, required=True)
    args = parser.parse_args()

    reset_dir = args.out_dir / "reset"
    nets = read_nets(reset_dir)
    (low, high), instances = read_instances(reset_dir / "instances.txt", nets)
    block = read_paths(reset_dir / "block.txt")[0]

    failures = []
    if low > 0:
        failures.append(f"minimum {low:g} ps: synthesis times no minimum delay, so only 0 ps can be "
                        "shown, by the reset leaving a register on the same clock")
    if block["slack"] < 0:
        failures.append(f"recovery missed by {-block['slack']:.1f} ps at {block['endpoint']}")

    rows = []
    latest = None
    for instance in instances:
        result = "PASS"
        arrival = slack = None
        driven = [net for net in instance["nets"] if nets[net]["sources"]]
        pins = sum(instance["nets"][net] for net in driven)
        tied = sum(instance["nets"].values()) - pins
        sources = sorted({source for net in driven for source in nets[net]["sources"]})
        if pins == 0:
            result = "no reset pin"
        else:
            timings = [time_net(reset_dir, net, nets[net]) for net in driven]
            arrival = max(timing[0] for timing in timings)
            slack = min(timing[1] for timing in timings)
            if len(sources) != 1 or not sources[0].startswith(args.source + "/"):
                result = "FAIL"
                failures.append(f"{instance['path']}: reset pins reached from "
                                f"{' '.join(sources) or 'nothing'}")
            if slack < 0:
                result = "FAIL"
            if arrival > high:
                result = "FAIL"
                failures.append(f"{instance['path']}: arrival {arrival:.1f} ps over {high:.1f} ps")
            if latest is None or arrival > latest[0]:
                latest = (arrival, instance["path"])
        rows.append((instance["path"], instance["unit"], str(pins), str(tied), str(len(driven)),
                     "" if arrival is None else f"{arrival:.1f}",
                     "" if slack is None else f"{slack:.1f}",
                     " ".join(sources), result))
    if latest is None:
        failures.append("no laid-out unit instance has a reset pin")

    lines = [
        "Synchronized reset at the laid-out units",
        "",
        f"budget at each unit's rst_ni: {low:g} to {high:g} ps after the clock edge",
        "arrival: at the unit's own reset pins, which lie behind its rst_ni, by report_checks at the "
        "slow corner (ideal clock, wires by area, the reset net counted as buffered)",
        "minimum: shown only by the reset pins' single startpoint, a register of the synchronizer "
        "on the same clock; removal is timed in the unit layouts",
        "FLOW-040, estimate.txt, paths.txt and crossing/ leave the reset pins out; recovery at every "
        "reset pin of the block is timed here",
        "",
        f"worst recovery slack of the block: {block['slack']:.1f} ps at {block['endpoint']}, "
        f"arrival {block['arrival']:.1f} ps",
        "",
    ]
    header = ("instance", "module", "reset pins", "tied pins", "nets", "arrival ps",
              "recovery slack ps", "startpoint", "result")
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        lines.append("  ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip())
    lines.append("")
    if latest is not None:
        lines.append(f"{len(instances)} instances of laid-out units, latest arrival {latest[0]:.1f} ps "
                     f"({latest[1]}), budget {high:g} ps")
    for failure in failures:
        lines.append(f"FAIL {failure}")
    lines.append(f"reset budget {'FAIL' if failures else 'PASS'}")
    args.output.write_text("\n".join(lines) + "\n")

    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
