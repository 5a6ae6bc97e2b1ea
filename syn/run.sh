#!/usr/bin/env bash
set -u -o pipefail

# the body is one function so that bash has read all of it before a long run starts
main() {
  top=$1
  carriers=$2
  cores=$3
  root=$(cd "$(dirname "$0")/.." && pwd)
  variant=${top}_n${carriers}
  out=$root/build/syn/$variant
  export TMPDIR=/tmp

  cd "$root"

  mkdir -p "$out"
  rm -f "$out"/*.rpt "$out"/*.txt "$out"/result.json

  # the flow rule for 1_2_yosys.v and 1_2_yosys.sdc runs synthesis once per
  # target under a parallel make, so the jobserver of make synth is not passed on
  orfs=(env -u MAKEFLAGS -u MFLAGS make --no-print-directory -f "$FLOW_HOME/Makefile"
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$root/build/syn"
    SYN_TOP="$top" SYN_CARRIERS="$carriers" NUM_CORES="$cores")

  # rtl checks the flow does not make: initial values are dropped silently,
  # and latches and loops only warn
  yosys -l "$out/precheck.log" -p "
    read_slang -D SYNTHESIS --keep-hierarchy -f rtl/pzl_demod.f -GNUM_CARRIERS=$carriers syn/pzl_macros_bb.v --top $top;
    tee -o $out/initial_values.txt select -list a:init;
    proc;
    tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u;
    tee -o $out/rtl_check.txt check;
    tee -o $out/rtl_stat.txt stat -width;
  " -q > /dev/null 2>&1
  echo "precheck $?" > "$out/steps.txt"

  # synthesis, which SYN_REUSE=1 skips to time an existing netlist again
  if [ "${SYN_REUSE:-0}" = 1 ]; then
    echo "synth $(grep '^synth' "$out/steps.saved" | cut -d' ' -f2)" >> "$out/steps.txt"
  else
    "${orfs[@]}" clean_synth > /dev/null 2>&1
    "${orfs[@]}" synth > "$out/flow.log" 2>&1
    echo "synth $?" >> "$out/steps.txt"
  fi
  cp "$out/steps.txt" "$out/steps.saved"

  results=$root/build/syn/results/asap7/pzl_demod/$variant
  reports=$root/build/syn/reports/asap7/pzl_demod/$variant
  logs=$root/build/syn/logs/asap7/pzl_demod/$variant

  # timing at the slow corner
  if [ -f "$results/1_2_yosys.v" ]; then
    libs=$("${orfs[@]}" -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')
    SYN_LIBS="$libs" SYN_NETLIST=$results/1_2_yosys.v SYN_TOP=$top \
      SYN_SDC=$root/syn/constraints.sdc SYN_REPORT_DIR=$out \
      sta -no_init -no_splash -exit "$root/syn/timing.tcl" > "$out/sta.log" 2>&1
    echo "sta $?" >> "$out/steps.txt"
  fi

  python3 "$root/syn/check.py" --top "$top" --out "$out" --results "$results" \
    --reports "$reports" --logs "$logs"
}

main "$@"
