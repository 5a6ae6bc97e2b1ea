#!/bin/sh
# one line per property from the status and resolved configuration of each run
dir=$1
shift
failed=0
for run in "$@"; do
  status=$(cut -d' ' -f1 "$dir/$run/status" 2>/dev/null)
  config="$dir/$run/config.sby"
  mode=$(sed -n 's/^mode //p' "$config" 2>/dev/null)
  steps=$(sed -n 's/^depth //p' "$config" 2>/dev/null)
  case $mode in
    bmc) scope="bounded, $((steps / 2)) cycles from reset" ;;
    cover) scope="every cover reached within $((steps / 2)) cycles" ;;
    prove) scope="unbounded proof" ;;
    *) scope="structural cone check" ;;
  esac
  [ -n "$status" ] || status=MISSING
  echo "formal: $run $status, $scope"
  [ "$status" = PASS ] || failed=$((failed + 1))
done
if [ $failed -ne 0 ]; then
  echo "formal: $failed of $# runs did not pass"
  exit 1
fi
echo "formal: all $# runs passed"
