#!/usr/bin/env python3
"""Applies one row's fault to a file: on the drawn line, or on the nearest line that still holds its text."""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
index = line - 1
if index >= len(lines) or lines[index].split("//")[0].strip() != old:
    found = [i for i, text in enumerate(lines) if text.split("//")[0].strip() == old]
    if not found:
        sys.exit(1)
    index = min(found, key=lambda i: abs(i - index))
code, sep, comment = lines[index].partition("//")
lines[index] = code.replace(old, new, 1) + sep + comment
open(path, "w").write("\n".join(lines))
