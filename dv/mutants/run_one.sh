#!/usr/bin/env bash
# one row: copy the tracked tree, plant the fault, run the row's unit test, print the verdict
id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 state=$7 out=$8

if [[ $state == waived* ]]; then
  echo "$id WAIVED"
  exit 0
elif [[ $state == equivalent* ]]; then
  proof=$out/$id.proof
  rm -rf "$proof"
  mkdir -p "$proof"
  cp "$file" "$proof/gold.sv"
  cp "$file" "$proof/gate.sv"
  if ! python3 dv/mutants/apply.py "$proof/gate.sv" "$line" "$old" "$new"; then
    echo "$id GONE line no longer found"
    exit 0
  fi
  sed -e "s#@ROOT@#$(pwd)#g" -e "s#@GOLD@#$(pwd)/$proof/gold.sv#" -e "s#@GATE@#$(pwd)/$proof/gate.sv#" \
    "dv/mutants/eqy/$id.eqy" > "$proof/$id.eqy"
  if (cd "$proof" && timeout 600 eqy -f "$id.eqy" > eqy.log 2>&1) && grep -q "DONE (PASS" "$proof/eqy.log"; then
    echo "$id EQUIVALENT"
  else
    echo "$id UNPROVED"
  fi
  exit 0
elif [[ $state != active ]]; then
  echo "$id NOT-RUN $state"
  exit 0
fi

copy=$out/$id
rm -rf "$copy"
mkdir -p "$copy"
git ls-files -z | xargs -0 cp --parents -t "$copy"

if ! python3 dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new"; then
  echo "$id GONE line no longer found"
  exit 0
fi

(cd "$copy" && timeout 900 make --no-print-directory BUILD=build "build/test/sim-unit-$test.result" \
  > mutant.log 2>&1)
log=$copy/build/test/sim-unit-$test.log
verdict=$(cat "$copy/build/test/sim-unit-$test.result" 2>/dev/null)

if grep -Eq '^[^ ]+\.(sv|v|svh):[0-9]+: error:' "$log" 2>/dev/null; then
  echo "$id BUILD-ERROR $test"
elif [[ -z $verdict ]]; then
  echo "$id NO-RESULT $test"
elif [[ $verdict == *PASS* ]]; then
  echo "$id SURVIVED $test"
else
  echo "$id KILLED $test"
  rm -rf "$copy"
fi
