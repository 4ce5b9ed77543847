#!/usr/bin/env python3
"""Line and branch coverage of each RTL file and the cover points, gated, from merged Verilator coverage data."""

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict


def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                raise ValueError(f"{path}:{number}: not a coverage record")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def read_waivers(path):
    """Cover point exclusions (a glob on the bin or property name) and branch exclusions
    (branch:FILE:LINE:ARM), each with its reason."""
    waivers = []
    branches = {}
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            pattern, _, reason = line.partition(" ")
            if not reason.strip():
                raise ValueError(f"{path}:{number}: exclusion without a reason")
            if pattern.startswith("branch:"):
                parts = pattern.split(":")
                if len(parts) != 4 or not parts[2].isdigit():
                    raise ValueError(f"{path}:{number}: a branch exclusion is branch:FILE:LINE:ARM")
                branches[(parts[1], int(parts[2]), parts[3])] = reason.strip()
            else:
                waivers.append((pattern, reason.strip()))
    return waivers, branches


def source_lines(spans):
    lines = set()
    for span in filter(None, spans.split(",")):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}" if total else "     -"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--root", default=os.getcwd(), help="repository root")
    parser.add_argument("--under", default="rtl/", help="files measured for line and branch coverage")
    parser.add_argument("--min", type=float, default=0.0, help="percent of lines and of branches required")
    parser.add_argument("--waivers", help="cover point bins excluded, each with its reason")
    parser.add_argument("--known-misses", help="cover points not hit yet, each a known issue with its reason")
    args = parser.parse_args()

    try:
        points = read_points(args.data)
        waivers, branch_waivers = read_waivers(args.waivers) if args.waivers else ([], {})
    except (OSError, ValueError) as error:
        print(f"coverage report: {error}", file=sys.stderr)
        return 1

    # a source point is hit when any instance in any run hit it
    code_hits = defaultdict(int)
    code_lines = {}
    user_hits = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t", "")
        path = os.path.relpath(fields.get("f", ""), args.root)
        where = (path, int(fields.get("l", 0)))
        if kind in ("line", "branch"):
            if not path.startswith(args.under):
                continue
            key = (kind,) + where + (fields.get("n"), fields.get("o"))
            code_hits[key] += count
            code_lines[key] = source_lines(fields.get("S", ""))
        elif kind == "user":
            user_hits[("cover property", fields.get("o", "?")) + where] += count
        elif kind == "covergroup":
            user_hits[("covergroup bin", fields.get("h", "?")) + where] += count

    files = sorted({key[1] for key in code_hits})
    if not files:
        print(f"coverage report: no line or branch points under {args.under} in {args.data}", file=sys.stderr)
        return 1

    # a branch missed in every run may be excluded with its reason; a hit one stays counted
    excluded_branches = []
    used_branches = set()
    for key, count in code_hits.items():
        where = (key[1], key[2], key[4])
        if key[0] == "branch" and where in branch_waivers:
            used_branches.add(where)
            if not count:
                excluded_branches.append(key)

    print(f"line and branch coverage under {args.under}")
    print(f"{'file':52} {'lines':^13} {'%':>6} {'branches':^13} {'%':>6}")
    totals = [0, 0, 0, 0]
    folders = defaultdict(lambda: [0, 0, 0, 0])
    low_files = []
    for path in files:
        covered = set()
        measured = set()
        branches = [0, 0]
        for key, count in code_hits.items():
            if key[1] != path:
                continue
            measured |= code_lines[key]
            if count:
                covered |= code_lines[key]
            if key[0] == "branch" and key not in excluded_branches:
                branches[0] += count > 0
                branches[1] += 1
        row = [len(covered), len(measured), branches[0], branches[1]]
        for name, hit, total in (("lines", row[0], row[1]), ("branches", row[2], row[3])):
            if total and 100.0 * hit / total < args.min:
                low_files.append((path, name, hit, total))
        totals = [a + b for a, b in zip(totals, row)]
        folders[os.path.dirname(path)] = [a + b for a, b in zip(folders[os.path.dirname(path)], row)]
        print(f"{path:52} {row[0]:6}/{row[1]:<6} {percent(row[0], row[1])} "
              f"{row[2]:6}/{row[3]:<6} {percent(row[2], row[3])}")
    print(f"{'all':52} {totals[0]:6}/{totals[1]:<6} {percent(totals[0], totals[1])} "
          f"{totals[2]:6}/{totals[3]:<6} {percent(totals[2], totals[3])}")

    print()
    print(f"{'folder':52} {'lines':^13} {'%':>6} {'branches':^13} {'%':>6}")
    for folder in sorted(folders):
        row = folders[folder]
        print(f"{folder:52} {row[0]:6}/{row[1]:<6} {percent(row[0], row[1])} "
              f"{row[2]:6}/{row[3]:<6} {percent(row[2], row[3])}")

    print()
    for key in sorted(excluded_branches):
        print(f"  excluded branch: {key[1]}:{key[2]} {key[4]}: {branch_waivers[(key[1], key[2], key[4])]}")
    # a row that names no point of the data is stale, from a renamed, moved or removed point
    stale = []
    for where in sorted(set(branch_waivers) - used_branches):
        stale.append((args.waivers, f"branch:{where[0]}:{where[1]}:{where[2]}"))

    # cover points: every one not excluded must be hit
    print()
    used = set()
    missed_points = 0
    counted_points = 0
    missed_keys = []
    known_count = 0
    for kind in ("cover property", "covergroup bin"):
        names = sorted(key for key in user_hits if key[0] == kind)
        missed = []
        excluded = []
        for key in names:
            if user_hits[key]:
                continue
            reason = next((w for w in waivers if fnmatch.fnmatchcase(key[1], w[0])), None)
            if reason:
                used.add(reason[0])
                excluded.append((key, reason[1]))
            else:
                missed.append(key)
        counted = len(names) - len(excluded)
        missed_points += len(missed)
        missed_keys += missed
        counted_points += counted
        print(f"{kind}: {counted - len(missed)} of {counted} hit, {len(excluded)} excluded")
        for _, name, path, line in missed:
            print(f"  not hit: {name} ({path}:{line})")
        for (_, name, path, line), reason in excluded:
            print(f"  excluded: {name} ({path}:{line}): {reason}")
    point_names = {key[1] for key in user_hits}
    for pattern, _ in waivers:
        if not any(fnmatch.fnmatchcase(name, pattern) for name in point_names):
            stale.append((args.waivers, pattern))
        elif pattern not in used:
            print(f"note: exclusion {pattern} matches no bin that was not hit")
    if args.known_misses:
        try:
            known, known_branches = read_waivers(args.known_misses)
        except (OSError, ValueError) as error:
            print(f"coverage report: {error}", file=sys.stderr)
            return 1
        if known_branches:
            print(f"coverage report: {args.known_misses} lists branches, which go into the exclusions",
                  file=sys.stderr)
            return 1
        still_missed = []
        for kind, name, path, line in missed_keys:
            reason = next((k for k in known if fnmatch.fnmatchcase(name, k[0])), None)
            if reason:
                print(f"  known miss: {name} ({path}:{line}): {reason[1]}")
            else:
                still_missed.append(name)
        for pattern, _ in known:
            if not any(fnmatch.fnmatchcase(name, pattern) for name in point_names):
                stale.append((args.known_misses, pattern))
            elif not any(fnmatch.fnmatchcase(key[1], pattern) for key in missed_keys):
                print(f"note: known miss {pattern} is hit, and leaves the list")
        known_count = missed_points - len(still_missed)
        missed_points = len(still_missed)

    status = 0
    print()
    for name, hit, total in (("lines", totals[0], totals[1]), ("branches", totals[2], totals[3])):
        if total == 0 or 100.0 * hit / total < args.min:
            print(f"FAIL {name} under {args.under}: {percent(hit, total).strip()}% against {args.min:g}%")
            status = 1
        else:
            print(f"PASS {name} under {args.under}: {percent(hit, total).strip()}% against {args.min:g}%")
    for path, name, hit, total in low_files:
        print(f"FAIL {name} of {path}: {percent(hit, total).strip()}% against {args.min:g}%")
        status = 1
    if not low_files:
        print(f"PASS lines and branches of every file under {args.under} against {args.min:g}%")
    if counted_points == 0:
        print("FAIL cover points: the data holds no cover property or covergroup bin")
        status = 1
    elif missed_points:
        print(f"FAIL cover points: {missed_points} of {counted_points} not hit")
        status = 1
    elif known_count:
        print(f"PASS cover points: {counted_points - known_count} of {counted_points} hit, "
              f"the other {known_count} listed as known misses")
    else:
        print(f"PASS cover points: all {counted_points} hit")
    if stale:
        print(f"FAIL exclusions and known misses: {len(stale)} rows match no cover point or branch")
        for path, pattern in stale:
            print(f"  no match: {pattern} ({path})")
        status = 1
    else:
        print("PASS exclusions and known misses: every row matches a cover point or branch")
    return status


if __name__ == "__main__":
    sys.exit(main())
