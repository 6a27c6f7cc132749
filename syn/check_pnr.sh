#!/usr/bin/env bash
# ============================================================================
# check_pnr.sh : figures and pass of one unit's final layout
# ============================================================================
# usage: check_pnr.sh WORK_DIR DESIGN SIGNOFF_REPORT
set -euo pipefail

work=$1
design=$2
report=$3
logs=$work/logs/asap7/$design/base
finish_json=$logs/6_report.json
route_json=$logs/5_2_route.json

fail() {
  echo "check_pnr: $design: $*"
  exit 1
}

for file in "$finish_json" "$route_json" "$report"; do
  [[ -s $file ]] || fail "missing $file"
done

# Metric of a flow report, which must be present and numeric
metric() {
  python3 - "$1" "$2" <<'EOF'
import json, sys
path, key = sys.argv[1], sys.argv[2]
data = json.load(open(path))
if key not in data or not isinstance(data[key], (int, float)):
    sys.exit(1)
print(data[key])
EOF
}

cells=$(metric "$finish_json" finish__design__instance__count__stdcell) || fail "no cell count in $finish_json"
area=$(metric "$finish_json" finish__design__instance__area) || fail "no area in $finish_json"
macros=$(metric "$finish_json" finish__design__instance__count__macros) || fail "no macro count in $finish_json"
drc=$(metric "$route_json" detailedroute__route__drc_errors) || fail "no DRC count in $route_json"

# Corner report: every line must be known, and every figure present
declare -A slack
unrouted=""
ended=0
while read -r key first second rest; do
  [[ -z ${rest:-} ]] || fail "unparsed line in $report: $key $first $second $rest"
  case $key in
    setup_slack | hold_slack | recovery_slack | removal_slack)
      [[ $second =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "no ${key%_slack} slack at $first: $second"
      slack[${key%_slack},$first]=$second ;;
    unrouted_nets) [[ $first =~ ^[0-9]+$ && -z $second ]] || fail "unparsed unrouted count: $first"
      unrouted=$first ;;
    end) ended=1 ;;
    *) fail "unparsed line in $report: $key $first $second" ;;
  esac
done < "$report"
[[ $ended == 1 ]] || fail "report $report ends early"
[[ -n $unrouted ]] || fail "no unrouted net count in $report"

status=0
printf '%-16s %6s cells %6s macros  area %9s um2  DRC %s  unrouted %s\n' \
  "$design" "$cells" "$macros" "$area" "$drc" "$unrouted"
for corner in WC BC; do
  for check in setup hold recovery removal; do
    [[ -n ${slack[$check,$corner]:-} ]] || fail "no $check slack for corner $corner"
  done
  printf '%-16s %s setup %8s ps  hold %8s ps  recovery %8s ps  removal %8s ps\n' "$design" "$corner" \
    "${slack[setup,$corner]}" "${slack[hold,$corner]}" "${slack[recovery,$corner]}" "${slack[removal,$corner]}"
  for check in setup hold recovery removal; do
    [[ ${slack[$check,$corner]} != -* ]] || { echo "check_pnr: $design: negative $check slack at $corner"; status=1; }
  done
done
[[ $drc == 0 ]] || { echo "check_pnr: $design: $drc router DRC violations"; status=1; }
[[ $unrouted == 0 ]] || { echo "check_pnr: $design: $unrouted unrouted nets"; status=1; }
exit $status
