#!/bin/sh
# Runs one task of a .sby file and prints its result line
# Usage: report.sh SBY NAME TASK BUILD_DIR

sby=$1
name=$2
task=$3
build=$4
dir=$build/${name}_$task
log=$dir/logfile.txt
config=$dir/config.sby

start=$(date +%s.%N)
$sby -f -d "$dir" "$name.sby" "$task" >"$dir.out" 2>&1
end=$(date +%s.%N)
seconds=$(echo "$start $end" | awk '{ printf "%.1f", $2 - $1 }')

# Anything but a clean PASS counts as a failure, a time-out included
status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$log" 2>/dev/null | tail -n 1)
[ -n "$status" ] || status=ERROR
[ "$status" = PASS ] || status="FAIL($status)"

# The task's own config, where a later line of an option wins
engine=$(sed -n 's/^\(smtbmc\|abc\|btor\|aiger\)\(.*\)$/\1\2/p' "$config" 2>/dev/null | tail -n 1)
mode=$(awk '$1 == "mode" { value = $2 } END { print value }' "$config" 2>/dev/null)
depth=$(awk '$1 == "depth" { value = $2 } END { print value }' "$config" 2>/dev/null)

case "$mode:$engine" in
  prove:abc*) kind="unbounded" ;;
  prove:*) kind="unbounded, k-induction k=${depth:-20}" ;;
  bmc:*) kind="bounded, depth ${depth:-20}" ;;
  cover:*) kind="cover, depth ${depth:-20}" ;;
  *) kind="mode ${mode:-unknown}" ;;
esac

printf '%-10s %-34s %-16s %-34s %8s s\n' "$status" "$name $task" "${engine:-none}" "$kind" "$seconds"
