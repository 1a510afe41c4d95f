#!/bin/sh
# =============================================================================
# layout_report.sh : routing, DRC, slack and electrical checks of the layout
# =============================================================================
set -eu

work=$1
reports=$work/reports/asap7/chv_top/base
logs=$work/logs/asap7/chv_top/base
results=$work/results/asap7/chv_top/base
final=$reports/6_finish.rpt
drc=$reports/5_route_drc.rpt
route_log=$logs/5_2_route.log

fail() {
  echo "layout report: $*" >&2
  exit 1
}

for file in "$final" "$drc" "$route_log" "$results/6_final.v" "$results/6_final.gds" \
            "$results/6_final.sdc" "$results/6_final.spef"; do
  [ -f "$file" ] || fail "missing $file"
done

# =============================================================================
# Sections of the final report
# =============================================================================

# Prints the body of one section, between its dashed rule and the next ruled
# title, and fails if the section is missing or empty
section() {
  awk -v title="finish $1" '
    /^==========/ { inside = 0; next }
    $0 == title   { found = 1; getline; inside = 1; next }
    inside && NF  { print; lines++ }
    END           { if (!found || !lines) exit 1 }' "$final" || fail "section '$1' missing or empty in $final"
}

# One value from a one-line section, which must match the pattern exactly
value() {
  body=$(section "$1")
  [ "$(echo "$body" | wc -l)" -eq 1 ] || fail "section '$1' has more than one line"
  echo "$body" | sed -n "s/^$2\$/\\1/p" | grep . || fail "unparsed line in '$1': $body"
}

# Slack and corner of the worst path of a report_checks section
path() {
  body=$(section "report_checks -path_delay $1")
  corner=$(echo "$body" | sed -n 's/^Corner: \([A-Z]*\)$/\1/p')
  slack=$(echo "$body" | sed -n 's/^ *\(-\{0,1\}[0-9.]*\) *slack (\(MET\|VIOLATED\))$/\1/p')
  [ -n "$corner" ] || fail "no corner in the $1 path"
  [ "$(echo "$slack" | wc -l)" -eq 1 ] && [ -n "$slack" ] || fail "unparsed slack in the $1 path"
  echo "$slack $corner"
}

setup_ws=$(value report_worst_slack 'worst slack max \(-\{0,1\}[0-9.]*\)')
setup_tns=$(value report_tns 'tns max \(-\{0,1\}[0-9.]*\)')
setup_count=$(value setup_violation_count 'setup violation count \([0-9]*\)')
hold_count=$(value hold_violation_count 'hold violation count \([0-9]*\)')
slew_count=$(value max_slew_violation_count 'max slew violation count \([0-9]*\)')
cap_count=$(value max_cap_violation_count 'max cap violation count \([0-9]*\)')
setup_path=$(path max)
hold_path=$(path min)
set -- $setup_path
setup_path_slack=$1
setup_corner=$2
set -- $hold_path
hold_ws=$1
hold_corner=$2

# =============================================================================
# Routing
# =============================================================================

# The router lists each violation with its type, and its log ends each pass
# with a count. A clean layout has an empty list and a last count of zero.
drc_count=$(grep -c 'violation type' "$drc" || true)
if [ "$drc_count" -eq 0 ] && grep -q . "$drc"; then
  fail "unparsed line in $drc: $(grep . "$drc" | head -n 1)"
fi
route_count=$(sed -n 's/.*\[INFO DRT-0199\] *Number of violations = \([0-9]*\)\.$/\1/p' "$route_log" | tail -n 1)
[ -n "$route_count" ] || fail "no violation count in $route_log"

# The flow stops on unrouted nets before it reports the area
grep -q 'Design has unrouted nets' "$route_log" && fail "unrouted nets in $route_log"
grep -q '^Design area [0-9.]* um^2' "$route_log" || fail "route log $route_log ends before the routing check"

# =============================================================================
# Slack per corner
# =============================================================================

# The flow reports the worst of both corners. The final netlist and its
# extracted parasitics are timed again by OpenSTA, one corner at a time.
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs() {
  for name in AO_RVT_$1_nldm_211120.lib.gz INVBUF_RVT_$1_nldm_220122.lib.gz OA_RVT_$1_nldm_211120.lib.gz \
              SEQ_RVT_$1_nldm_220123.lib SIMPLE_RVT_$1_nldm_211120.lib.gz; do
    [ -f "$lib_dir/asap7sc7p5t_$name" ] || fail "missing library asap7sc7p5t_$name"
    echo "read_liberty -corner $2 $lib_dir/asap7sc7p5t_$name"
  done
}
timing=$work/corners.log
{
  echo "define_corners WC BC"
  libs SS WC
  libs FF BC
  echo "read_verilog $results/6_final.v"
  echo "link_design chv_top"
  echo "read_sdc $results/6_final.sdc"
  echo "read_spef $results/6_final.spef"
  for corner in WC BC; do
    for delay in max min; do
      echo "puts \"corner $corner $delay\""
      echo "report_checks -scenes $corner -path_delay $delay -format slack_only"
    done
  done
} > "$work/corners.tcl"
sta -exit "$work/corners.tcl" > "$timing" 2>&1 || fail "OpenSTA failed, see $timing"
corner_slacks=$(awk '
  /^corner (WC|BC) (max|min)$/ { key = $2 "_" $3; next }
  key != "" && $1 == "clk"     { print key, $2; count++; key = "" }
  END                          { if (count != 4) exit 1 }' "$timing") || fail "unparsed slack per corner in $timing"

# =============================================================================
# Verdict
# =============================================================================

printf '%-22s %s\n' setup_ws_ps "$setup_ws ($setup_corner)"
printf '%-22s %s\n' setup_path_slack_ps "$setup_path_slack"
printf '%-22s %s\n' setup_tns_ps "$setup_tns"
printf '%-22s %s\n' hold_ws_ps "$hold_ws ($hold_corner)"
printf '%-22s %s\n' setup_violations "$setup_count"
printf '%-22s %s\n' hold_violations "$hold_count"
printf '%-22s %s\n' slew_violations "$slew_count"
printf '%-22s %s\n' cap_violations "$cap_count"
printf '%-22s %s\n' drc_violations "$drc_count"
printf '%-22s %s\n' route_violations "$route_count"

echo "$corner_slacks" | while read -r key slack; do
  printf '%-22s %s\n' "${key}_slack_ps" "$slack"
done

status=0
echo "$corner_slacks" | awk '$2 + 0 < 0 { exit 1 }' || { echo "negative slack at a corner"; status=1; }
[ "$drc_count" -eq 0 ] || { echo "router DRC violations: $drc_count"; status=1; }
[ "$route_count" -eq 0 ] || { echo "router violations at the last pass: $route_count"; status=1; }
awk -v s="$setup_ws" 'BEGIN { exit !(s + 0 < 0) }' && { echo "negative setup slack"; status=1; }
awk -v s="$hold_ws" 'BEGIN { exit !(s + 0 < 0) }' && { echo "negative hold slack"; status=1; }
[ "$setup_count" -eq 0 ] || { echo "setup violations: $setup_count"; status=1; }
[ "$hold_count" -eq 0 ] || { echo "hold violations: $hold_count"; status=1; }
[ "$slew_count" -eq 0 ] || { echo "max slew violations: $slew_count"; status=1; }
[ "$cap_count" -eq 0 ] || { echo "max capacitance violations: $cap_count"; status=1; }
exit $status
