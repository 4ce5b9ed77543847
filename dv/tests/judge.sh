#!/usr/bin/env bash
# prints "name PASS|FAIL reason" for one finished run
name=$1
log=$2
rc=$(cat "$3" 2>/dev/null || echo missing)

if [[ ! -s $log ]]; then
  echo "$name FAIL no log"
elif [[ $rc != 0 ]]; then
  echo "$name FAIL exit $rc"
elif grep -Eqi '%Error|assertion .*failed|^Error|FAIL ' "$log"; then
  echo "$name FAIL error in log"
elif ! grep -q '^PASS tb_' "$log"; then
  echo "$name FAIL no pass line"
else
  echo "$name PASS"
fi
