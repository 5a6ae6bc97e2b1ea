#!/usr/bin/env bash
set -u -o pipefail

step() {
  local name=$1
  shift
  local begin
  begin=$(date +%s)
  "$@"
  local status=$?
  echo "$name $status" >> "$out/steps.txt"
  echo "$name $(($(date +%s) - begin))" >> "$out/times.txt"
  return $status
}

synthesize() {
  env -u MAKEFLAGS -u MFLAGS make --no-print-directory -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out/orfs" SYN_TOP=$top \
    SYN_CARRIERS=$carriers NUM_CORES="$cores" SYNTH_HIERARCHICAL=1 clean_synth synth \
    > "$out/synth.log" 2>&1
}

build_rtl() {
  local binary=$out/rtl/pzl_power_rtl
  if [ -x "$binary" ] && [ -z "$(find rtl dv/tech syn/power/pzl_power_main.cpp -newer "$binary" -type f)" ]; then
    return 0
  fi
  rm -rf "$out/rtl"
  verilator --cc --exe --build -j "$cores" --trace -O3 --x-assign fast --x-initial fast \
    -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 \
    -f rtl/pzl_demod.f dv/tech/fakeregfile_*.v -GNUM_CARRIERS=$carriers --top-module $top \
    syn/power/pzl_power_main.cpp -Mdir "$out/rtl" -o pzl_power_rtl > "$out/rtl_build.log" 2>&1
}

simulate() {
  local case=$1
  python3 dv/gen/pzl_gen.py --case syn/power/cases/$case.json --carriers $carriers \
    --out "$out/stim/$case-n$carriers" > /dev/null &&
    "$out/rtl/pzl_power_rtl" --regs "$out/stim/$case-n$carriers.regs" \
      --stream "$out/stim/$case-n$carriers.bin" --vcd "$out/$case.rtl.vcd" \
      --start "$start" --window "$window" > "$out/$case.sim.log" 2>&1
}

rename() {
  local case=$1
  python3 syn/power/vcd_names.py "$out/$case.rtl.vcd" "$out/$case.vcd" --cells "$out/cells.txt" \
    > "$out/$case.names.log" 2>&1 && rm -f "$out/$case.rtl.vcd"
}

analyze() {
  local case=$1
  PWR_LIBS="$libs" PWR_NETLIST="$netlist" PWR_TOP=$top PWR_SDC="$root/syn/constraints.sdc" \
    PWR_VCD="$out/$case.vcd" PWR_OUT="$out/$case" \
    sta -no_init -no_splash -exit "$out/power.tcl" > "$out/$case.sta.log" 2>&1
}

measure() {
  local case=$1
  step ${case}_sim simulate "$case" &&
    step ${case}_names rename "$case" &&
    step ${case}_sta analyze "$case"
}

# the body is one function so that bash has read all of it before a long run starts
main() {
  cores=$1
  root=$(cd "$(dirname "$0")/../.." && pwd)
  out=${POWER_DIR:-$root/build/power}
  carriers=${POWER_CARRIERS:-32}
  top=pzl_demod
  start=${POWER_START:-40000}
  window=${POWER_WINDOW:-4096}
  export TMPDIR=/tmp

  cd "$root" || return 1
  mkdir -p "$out"
  rm -f "$out"/steps.txt "$out"/times.txt "$out"/summary.md "$out"/summary.json
  commit=$(git rev-parse --short HEAD 2>/dev/null || echo unknown)
  git diff --quiet HEAD -- rtl 2>/dev/null || commit="$commit with local rtl changes"
  echo "$commit" > "$out/commit.txt"

  # OpenSTA reads its script line by line while it runs, so it runs copies
  # that an edit during the measurement cannot change
  cp syn/power/cells.tcl syn/power/power.tcl "$out/"

  # the units are kept as modules, so that the power splits by unit
  netlist=${POWER_NETLIST:-}
  if [ -z "$netlist" ]; then
    step synth synthesize || return 1
    netlist=$out/orfs/results/asap7/pzl_demod/${top}_n$carriers/1_2_yosys.v
  fi
  [ -f "$netlist" ] || { echo "power: no netlist at $netlist"; return 1; }

  libs=""
  nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
  for lib in AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz \
    OA_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib SIMPLE_RVT_TT_nldm_211120.lib.gz; do
    libs="$libs $nldm/asap7sc7p5t_$lib"
  done
  for tile in fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64; do
    libs="$libs $nldm/$tile.lib"
  done

  step rtl_build build_rtl || return 1
  PWR_LIBS="$libs" PWR_NETLIST="$netlist" PWR_TOP=$top PWR_CELLS="$out/cells.txt" \
    step cells sta -no_init -no_splash -exit "$out/cells.tcl" > "$out/cells.log" 2>&1 || return 1

  measure all &
  measure four &
  wait

  python3 syn/power/summary.py --dir "$out" --start "$start" --window "$window" \
    --carriers "$carriers"
}

main "$@"
