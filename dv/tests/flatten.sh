#!/usr/bin/env bash
# writes a file list with nested lists expanded, paths made absolute and repeated files dropped
root=$(pwd)

expand() {
  local line
  while read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    case $line in
      "") ;;
      "-f "* | "-F "*) expand < "${line#-? }" ;;
      +incdir+/*) echo "$line" ;;
      +incdir+*) echo "+incdir+$root/${line#+incdir+}" ;;
      -* | +*) echo "$line" ;;
      /*) echo "$line" ;;
      *) echo "$root/$line" ;;
    esac
  done
}

expand < "$1" | awk '!seen[$0]++'
