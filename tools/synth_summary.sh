#!/bin/sh
# =============================================================================
# synth_summary.sh : slack, cells and worst paths per unit from synthesis
# =============================================================================
set -eu
dir=$1
log=$dir/synth.log
estimate=$dir/estimate.rpt

line=$(grep '\[FLOW-040\]' "$log" | tail -n 1)
if [ -z "$line" ]; then
  echo "synthesis summary line missing from $log"
  exit 1
fi

cells=$(echo "$line" | sed -n 's/.*\] \([0-9]*\) cells, \([0-9]*\) of them registers, area \([0-9.]*\);.*/\1 \2 \3/p')
if [ -z "$cells" ]; then
  echo "unparsed synthesis summary: $line"
  exit 1
fi
set -- $cells
case "$line" in
  *"is met with"*)    slack=$(echo "$line" | sed -n 's/.*is met with \([0-9.]*\) ps.*/\1/p') ;;
  *"is missed by"*)   slack=-$(echo "$line" | sed -n 's/.*is missed by \([0-9.]*\) ps.*/\1/p') ;;
  *)                  echo "unparsed synthesis timing: $line"; exit 1 ;;
esac

echo "cells $1 registers $2 area_um2 $3 slack_ps $slack" > "$dir/summary.txt"
echo "Worst path per unit (estimate before layout, ps)" >> "$dir/summary.txt"
grep '^Path from' "$estimate" | awk '
  {
    from = $3; to = $5; sub(/:$/, "", to);
    unit = from; if (unit !~ /^u_/) unit = to;
    sub(/\..*/, "", unit); if (unit !~ /^u_/) unit = "ports";
    slack = $NF;
    if (!(unit in worst) || slack + 0 < worst[unit] + 0) { worst[unit] = slack; path[unit] = from " -> " to }
  }
  END { for (u in worst) printf "%-12s %9s  %s\n", u, worst[u], path[u] }' | sort >> "$dir/summary.txt"
cat "$dir/summary.txt"
awk -v s="$slack" 'BEGIN { exit !(s + 0 >= 0) }'
