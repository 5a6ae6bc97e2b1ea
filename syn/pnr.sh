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
  results=$work/results/asap7/pzl_demod
  export TMPDIR=/tmp

  cd "$root"
  mkdir -p "$out"
  rm -f "$out"/result.json "$out"/corners.txt "$out"/steps.txt

  # role in the layout plans: a sub-block of a unit is laid out as a macro,
  # and a unit with sub-blocks as its rest around their abstracts
  roles=$(python3 - "$top" <<'PY'
import sys
sys.path.insert(0, "syn")
from check import LAYOUT_PLANS
top = sys.argv[1]
macro = any(top in plan for unit, plan in LAYOUT_PLANS.items() if unit != "pzl_demod")
subblocks = sorted(LAYOUT_PLANS.get(top, {})) if top != "pzl_demod" else []
print(1 if macro else 0, *subblocks)
PY
)
  if [ -z "$roles" ]; then
    echo "pnr: no layout plan read from syn/check.py" >&2
    return 1
  fi
  read -r macro subblocks <<< "$roles"

  orfs=(env -u MAKEFLAGS -u MFLAGS make --no-print-directory -f "$FLOW_HOME/Makefile"
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
    SYN_TOP="$top" SYN_CARRIERS="$carriers" NUM_CORES="$cores"
    PZL_MACRO="$macro" PZL_SUBBLOCKS="$subblocks" PZL_MACRO_HOME="$results")

  missing=0
  for block in $subblocks; do
    for view in "$block.lef" "${block}_WC.lib" "${block}_BC.lib"; do
      if [ ! -f "$results/${block}_n$carriers/$view" ]; then
        echo "pnr: no $view, run make pnr-$block first" >&2
        missing=1
      fi
    done
  done
  echo "abstracts $missing" > "$out/steps.txt"
  [ "$missing" = 0 ] || return 1

  # a rerun starts from synthesis, because the flow does not track the
  # constraints or the configuration
  "${orfs[@]}" clean_all > /dev/null 2>&1

  start=$SECONDS
  "${orfs[@]}" finish > "$out/flow.log" 2>&1
  echo "flow $?" >> "$out/steps.txt"
  echo "seconds $((SECONDS - start))" >> "$out/steps.txt"

  # slack at each corner on the extracted parasitics
  "${orfs[@]}" run RUN_SCRIPT="$root/syn/pnr_corners.tcl" PZL_CORNER_REPORT="$out/corners.txt" \
    > "$out/corners.log" 2>&1
  echo "corners $?" >> "$out/steps.txt"

  # the parent reads a macro through its abstract, a LEF and one timing model per corner
  if [ "$macro" = 1 ]; then
    "${orfs[@]}" do-generate_abstract > "$out/abstract.log" 2>&1
    echo "generate_abstract $?" >> "$out/steps.txt"
  fi

  python3 "$root/syn/pnr_check.py" --out "$out" \
    --reports "$work/reports/asap7/pzl_demod/$variant" \
    --logs "$work/logs/asap7/pzl_demod/$variant" \
    --results "$results/$variant"
}

main "$@"
