#!/usr/bin/env bash
# applies each planted fault of the table to a copy of the tree and runs the test named for it
set -u
out=${1:-build/mutants}
table=dv/mutants/mutants.tsv
mkdir -p "$out"
root=$(pwd)
killed=0
survived=0
failed=0
report=$out/report.txt
: > "$report"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"

  if ! sed -n "${line}p" "$copy/$file" | grep -qF -- "$old"; then
    echo "$id ERROR line no longer holds the old text"
    return 2
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["LINE"]) - 1
lines[index] = lines[index].replace(os.environ["OLD"], os.environ["NEW"], 1)
open(path, "w").write("\n".join(lines))
PY
  (cd "$copy" && make --no-print-directory BUILD=build "build/test/sim-unit-$test.result" > mutant.log 2>&1)
  local verdict
  verdict=$(cat "$copy/build/test/sim-unit-$test.result" 2>/dev/null)
  if grep -Eq 'syntax error|Error-|%Error:.*\.sv:[0-9]+:[0-9]+: (syntax|Unsupported)|elaboration failed' \
       "$copy/build/test/sim-unit-$test.log" && ! grep -q '^START tb_\|^PASS tb_' "$copy/build/test/sim-unit-$test.log"; then
    echo "$id BUILD-ERROR ($test)"
    return 2
  elif [[ $verdict == *PASS* ]]; then
    echo "$id SURVIVED ($test)"
    return 1
  else
    echo "$id KILLED ($test: ${verdict#* })"
    rm -rf "$copy"
    return 0
  fi
}

while IFS=$'\t' read -r id file line kind old new test state; do
  [[ $id == id || -z $id ]] && continue
  if [[ ${state:-active} != active ]]; then
    echo "$id NOT RUN ($state)" | tee -a "$report"
    continue
  fi
  result=$(run_one "$id" "$file" "$line" "$old" "$new" "$test")
  status=$?
  echo "$result" | tee -a "$report"
  case $status in
    0) killed=$((killed + 1)) ;;
    1) survived=$((survived + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done < "$table"

echo "mutants: $killed killed, $survived survived, $failed not judged" | tee -a "$report"
[[ $survived -eq 0 && $failed -eq 0 ]]
