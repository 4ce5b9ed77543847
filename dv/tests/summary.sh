#!/usr/bin/env bash
# sums up result files; a failure listed in the known-failures file does not fail the run
known=$1
shift
passed=0
failed=0
known_failed=0
status=0

for result in "$@"; do
  if [[ ! -s $result ]]; then
    echo "FAIL $(basename "$result" .result) (no result)"
    failed=$((failed + 1))
    status=1
    continue
  fi
  read -r name verdict reason < "$result"
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    if grep -qx "$name" <(awk '!/^#/ && NF {print $1}' "$known" 2>/dev/null); then
      echo "NOTE $name passes but is listed as a known failure"
    fi
  elif grep -qx "$name" <(awk '!/^#/ && NF {print $1}' "$known" 2>/dev/null); then
    echo "KNOWN $name: $reason"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL $name: $reason"
    failed=$((failed + 1))
    status=1
  fi
done

echo "measured:"
for result in "$@"; do
  log=${result%.result}.log
  [[ -f $log ]] && grep -ho 'MEASURE [a-z0-9_]*=[0-9.]*' "$log" | sed "s#^MEASURE #  $(basename "${result%.result}") #"
done
echo "known failures, not counted below: $known_failed"
echo "$passed passed, $failed failed"
exit $status
