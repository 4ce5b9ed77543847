#!/usr/bin/env bash
# applies each planted fault of the table to its own copy of the tree and runs the test named for it
set -u
out=${1:-build/mutants}
jobs=${MUTANT_JOBS:-4}
table=dv/mutants/mutants.tsv
mkdir -p "$out"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 state=$7
  local copy=$out/$id

  if [[ $state == waived* ]]; then
    echo "$id WAIVED"
    return
  elif [[ $state != active ]]; then
    echo "$id NOT-RUN $state"
    return
  fi

  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"

  # the drawn line, or the one line of the file that still holds its text
  if ! OLD="$old" NEW="$new" LINE="$line" python3 - "$copy/$file" <<'PY'; then
import os, sys
path = sys.argv[1]
old, new = os.environ["OLD"], os.environ["NEW"]
lines = open(path).read().split("\n")
index = int(os.environ["LINE"]) - 1
if index >= len(lines) or lines[index].split("//")[0].strip() != old:
    found = [i for i, text in enumerate(lines) if text.split("//")[0].strip() == old]
    if len(found) != 1:
        sys.exit(1)
    index = found[0]
code, sep, comment = lines[index].partition("//")
lines[index] = code.replace(old, new, 1) + sep + comment
open(path, "w").write("\n".join(lines))
PY
    echo "$id GONE line no longer found"
    return
  fi

  (cd "$copy" && timeout 900 make --no-print-directory BUILD=build "build/test/sim-unit-$test.result" \
    > mutant.log 2>&1)
  local log=$copy/build/test/sim-unit-$test.log
  local verdict
  verdict=$(cat "$copy/build/test/sim-unit-$test.result" 2>/dev/null)
  if grep -Eq '^[^ ]+\.(sv|v|svh):[0-9]+: error:' "$log" 2>/dev/null; then
    echo "$id BUILD-ERROR $test"
  elif [[ $verdict == *PASS* ]]; then
    echo "$id SURVIVED $test"
  elif [[ -z $verdict ]]; then
    echo "$id NO-RESULT $test"
  else
    echo "$id KILLED $test"
    rm -rf "$copy"
  fi
}
export -f run_one
export out

tail -n +2 "$table" | awk -F'\t' 'NF >= 7' |
  while IFS=$'\t' read -r id file line kind old new test state rest; do
    printf '%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "${state:-active}"
  done |
  xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _ | sort | tee "$out/report.txt"

killed=$(grep -c " KILLED " "$out/report.txt")
survived=$(grep -c " SURVIVED " "$out/report.txt")
waived=$(awk -F'\t' '$8 ~ /^waived/' "$table" | wc -l)
unjudged=$(grep -Ec " (BUILD-ERROR|NO-RESULT|GONE) " "$out/report.txt")
pending=$(grep -c " NOT-RUN " "$out/report.txt")
echo "mutants: $killed killed, $survived survived, $unjudged not judged, $pending not run yet, $waived waived"
[[ $survived -eq 0 && $unjudged -eq 0 ]]
