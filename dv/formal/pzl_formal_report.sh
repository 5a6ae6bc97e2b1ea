#!/bin/sh
# one line per property of every run, failing on anything but a pass
dir=$1
sby=$2
shift 2
failed=0
for run in "$@"; do
  status=$(cut -d' ' -f1 "$dir/$run/status" 2>/dev/null)
  [ -n "$status" ] || status=MISSING
  config="$dir/$run/config.sby"
  mode=$(sed -n 's/^mode //p' "$config" 2>/dev/null)
  steps=$(sed -n 's/^depth //p' "$config" 2>/dev/null | tail -n 1)
  cycles=$steps
  grep -q '^multiclock on' "$config" 2>/dev/null && cycles=$((steps / 2))
  case $mode in
    prove) scope="unbounded, k-induction over $cycles cycles" ;;
    bmc) scope="bounded, $cycles cycles from reset" ;;
    cover) scope="reached within $cycles cycles" ;;
    *) scope="netlist cone" ;;
  esac
  if [ "$run" = cone ] || [ "$status" = MISSING ]; then
    echo "formal: $run $status, $scope"
    [ "$status" = PASS ] || failed=$((failed + 1))
    continue
  fi
  properties=$($sby --status "$dir/$run" 2>/dev/null | sed 's/^[^.]*\.//; s/\\//g')
  # a cover run does not check assertions, so only its cover properties count
  if [ "$mode" = cover ]; then
    properties=$(echo "$properties" | grep -E '(^|\.)pzl_formal_cover_')
  fi
  if [ -z "$properties" ]; then
    echo "formal: $run $status, no property result"
    failed=$((failed + 1))
    continue
  fi
  echo "$properties" | while read -r name result; do
    echo "formal: $run $name $result, $scope"
  done
  if [ "$status" != PASS ] || echo "$properties" | grep -qv ' PASS$'; then
    echo "formal: $run ended $status"
    failed=$((failed + 1))
  fi
done
if [ $failed -ne 0 ]; then
  echo "formal: $failed of $# runs did not pass"
  exit 1
fi
echo "formal: all $# runs passed"
