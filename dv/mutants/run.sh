#!/usr/bin/env bash
# runs every row of the table, each on its own copy of the tree
set -u
out=${1:-build/mutants}
jobs=${MUTANT_JOBS:-4}
table=dv/mutants/mutants.tsv
mkdir -p "$out"

# rows of the slowest unit tests first, so that no long row starts last
first="merge scanner dma cluster prims"

tail -n +2 "$table" | awk -F'\t' 'NF >= 7' |
  awk -F'\t' -v first="$first" '
    BEGIN { n = split(first, names, " "); for (i = 1; i <= n; i++) rank[names[i]] = i }
    { print ($7 in rank ? rank[$7] : n + 1) "\t" NR "\t" $0 }' |
  sort -t$'\t' -k1,1n -k2,2n | cut -f3- |
  while IFS=$'\t' read -r id file line kind old new test state rest; do
    printf '%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "${state:-active}" "$out"
  done |
  xargs -0 -n 8 -P "$jobs" dv/mutants/run_one.sh | sort | tee "$out/report.txt"

rows=$(tail -n +2 "$table" | awk -F'\t' 'NF >= 7' | wc -l)
killed=$(grep -c " KILLED " "$out/report.txt")
survived=$(grep -c " SURVIVED " "$out/report.txt")
waived=$(grep -c " WAIVED" "$out/report.txt")
equivalent=$(grep -c " EQUIVALENT" "$out/report.txt")
pending=$(grep -c " NOT-RUN " "$out/report.txt")
unjudged=$((rows - killed - survived - waived - pending - equivalent))
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $unjudged not judged, $pending not run yet, $waived waived"
[[ $survived -eq 0 && $unjudged -eq 0 ]]
