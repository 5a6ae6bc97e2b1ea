#!/usr/bin/env bash
set -u -o pipefail

# the body is one function so that bash has read all of it before a long run starts
main() {
  top=$1
  carriers=$2
  cores=$3
  root=$(cd "$(dirname "$0")/.." && pwd)
  variant=${top}_n${carriers}
  work=$root/build/pnr
  out=$work/$variant
  export TMPDIR=/tmp

  cd "$root"
  mkdir -p "$out"
  rm -f "$out"/result.txt "$out"/corners.txt

  orfs=(env -u MAKEFLAGS -u MFLAGS make --no-print-directory -f "$FLOW_HOME/Makefile"
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
    SYN_TOP="$top" SYN_CARRIERS="$carriers" NUM_CORES="$cores")

  "${orfs[@]}" finish > "$out/flow.log" 2>&1
  echo "flow $?" > "$out/steps.txt"

  # slack at each corner on the extracted parasitics
  "${orfs[@]}" run RUN_SCRIPT="$root/syn/pnr_corners.tcl" PZL_CORNER_REPORT="$out/corners.txt" \
    > "$out/corners.log" 2>&1
  echo "corners $?" >> "$out/steps.txt"

  python3 "$root/syn/pnr_check.py" --out "$out" \
    --reports "$work/reports/asap7/pzl_demod/$variant" \
    --logs "$work/logs/asap7/pzl_demod/$variant" \
    --results "$work/results/asap7/pzl_demod/$variant"
}

main "$@"
