#!/usr/bin/env python3
"""Draws one-line RTL faults: lines picked by shuf, each fault from a fixed operator list.

Rows already in the table are kept; new draws only add rows.
"""
import argparse
import pathlib
import re
import subprocess

# fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<=!>])<(?![<=])", "<="),
    (r"(?<![<=!>])>(?![>=])", ">="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"\|(?!\|)", "&"),
    (r"&(?!&)", "|"),
]

# a line is control when it decides a handshake, a state or a flag; datapath when it computes a value
CONTROL_WORDS = re.compile(
    r"valid|ready|state|\bif\b|gnt|grant|stall|full|empty|done|stop|start|flush|err|last|busy|take|pop|push|"
    r"_en\b|enable|issued|active|alloc|fire|held")
DATA_WORDS = re.compile(r"data|addr|crd|coord|count|credit|exp|frac|mant|key|sum|prod|offset|base|size|ptr|len|beats|tail|head|word|value|\bacc")
SKIP = re.compile(r"^\s*(//|`|assert|assume|cover|import|module|input|output|localparam|parameter|typedef|logic\b|end\b|\)|\.|for\b)")


def candidate_lines(files):
    for path in files:
        in_assert = False
        in_checker = False
        for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
            # checker code compiles out of synthesis, so a fault there changes no design behavior
            if "`ifdef FB_ASSERTIONS_ON" in text:
                in_checker = True
            elif in_checker and text.strip().startswith("`endif"):
                in_checker = False
            if in_checker:
                continue
            if "FB_ASSERT" in text or "FB_COVER" in text or "property" in text:
                in_assert = text.rstrip().endswith(",") or text.rstrip().endswith("(")
                continue
            if in_assert:
                in_assert = not text.rstrip().endswith(");")
                continue
            if SKIP.match(text):
                continue
            code = text.split("//")[0]
            for pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    new = re.sub(pattern, replacement, code, count=1)
                    if CONTROL_WORDS.search(code):
                        kind = "control"
                    elif DATA_WORDS.search(code):
                        kind = "datapath"
                    else:
                        break
                    yield f"{path}\t{number}\t{kind}\t{code.strip()}\t{new.strip()}"
                    break


def added_lines(path, revision):
    """Line numbers of path added or changed since revision, from git's zero-context diff."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", path],
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start = int(match.group(1))
        count = int(match.group(2)) if match.group(2) is not None else 1
        lines.update(range(start, start + count))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", default="finback")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--kind", choices=["control", "datapath"],
                        help="draw only this kind, to replace a row of that kind")
    parser.add_argument("--test", action="append", required=True,
                        help="unit=test pairs, unit being the RTL file's stem")
    parser.add_argument("--since", help="draw only lines added or changed since this git revision")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    tests = dict(pair.split("=", 1) for pair in args.test)
    table = pathlib.Path(args.table)
    rows = table.read_text().splitlines() if table.exists() else []
    header = "id\tfile\tline\tkind\told\tnew\ttest\tstate"
    if not rows:
        rows = [header]
    taken = {(row.split("\t")[1], row.split("\t")[2]) for row in rows[1:]}

    candidates = [line for line in candidate_lines(args.files)
                  if tuple(line.split("\t")[:2]) not in taken]
    if args.since:
        fresh = {path: added_lines(path, args.since) for path in args.files}
        candidates = [line for line in candidates
                      if int(line.split("\t")[1]) in fresh[line.split("\t")[0]]]
    half = args.count // 2
    drawn = []
    kinds = ((args.kind, args.count),) if args.kind else (("control", args.count - half), ("datapath", half))
    for kind, count in kinds:
        pool = "\n".join(line for line in candidates if line.split("\t")[2] == kind) + "\n"
        result = subprocess.run(
            ["bash", "-c", f"shuf -n {count} --random-source=<(yes {args.seed}-{kind})"],
            input=pool, capture_output=True, text=True, check=True)
        drawn += [line for line in result.stdout.splitlines() if line]

    next_id = max([int(row.split("\t")[0][1:]) for row in rows[1:]] + [0]) + 1
    for line in drawn:
        path = line.split("\t")[0]
        stem = pathlib.Path(path).stem
        test = next((value for key, value in tests.items() if stem.startswith(key)), "none")
        rows.append(f"M{next_id:02d}\t{line}\t{test}\tactive")
        next_id += 1
    table.write_text("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
