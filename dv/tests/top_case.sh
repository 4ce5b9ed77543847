#!/usr/bin/env bash
# prepares one top-level test of tests.txt: writes its generated case, prints "seed plusargs"
set -euo pipefail
name=$1
out=$2
line=$(awk -v name="$name" '!/^#/ && $1 == name' dv/tests/tests.txt)
[[ -n $line ]] || { echo "no test $name" >&2; exit 1; }
seed=$(echo "$line" | awk '{print $NF}')
plusargs=$(echo "$line" | awk '{$1 = ""; $NF = ""; print}')
mkdir -p "$out"
case_name=$(echo "$plusargs" | tr ' ' '\n' | sed -n 's/^+case=//p')
if [[ -n $case_name ]]; then
  ${PYTHON:-python3} dv/gen/gen.py --out "$out/case" --seed "$seed" --case "$case_name" >&2
  plusargs="$plusargs +case_dir=$(cd "$out/case" && pwd)"
fi
echo "$seed $plusargs +seed=$seed"
