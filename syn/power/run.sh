#!/usr/bin/env bash
set -u -o pipefail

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

  cd "$root"
  mkdir -p "$out"
  rm -f "$out"/steps.txt "$out"/times.txt "$out"/sizes.txt "$out"/summary.md "$out"/summary.json
  commit=$(git rev-parse --short HEAD 2>/dev/null || echo unknown)
  git diff --quiet HEAD -- rtl 2>/dev/null || commit="$commit with local rtl changes"
  echo "$commit" > "$out/commit.txt"

  # synthesis with the project flow, the units kept as modules so that every
  # cell name carries its unit
  netlist=${POWER_NETLIST:-}
  if [ -z "$netlist" ]; then
    begin=$(date +%s)
    env -u MAKEFLAGS -u MFLAGS make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
      WORK_HOME="$out/orfs" SYN_TOP=$top SYN_CARRIERS=$carriers NUM_CORES="$cores" \
      SYNTH_HIERARCHICAL=1 clean_synth synth > "$out/synth.log" 2>&1
    echo "synth $?" >> "$out/steps.txt"
    echo "synth $(($(date +%s) - begin))" >> "$out/times.txt"
    netlist=$out/orfs/results/asap7/pzl_demod/${top}_n$carriers/1_2_yosys.v
  fi
  [ -f "$netlist" ] || { echo "power: no netlist at $netlist"; return 1; }

  # the views are made again only when the netlist or the script is newer
  begin=$(date +%s)
  view=$out/netlist/power_sim.v
  if [ "$view" -nt "$netlist" ] && [ "$view" -nt syn/power/netlist.sh ]; then
    echo "netlist 0" >> "$out/steps.txt"
  else
    rm -f "$view"
    syn/power/netlist.sh "$netlist" $top "$out/netlist" state > "$out/netlist.log" 2>&1
    echo "netlist $?" >> "$out/steps.txt"
  fi
  echo "netlist $(($(date +%s) - begin))" >> "$out/times.txt"

  libs=""
  nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
  for lib in AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz \
    OA_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib SIMPLE_RVT_TT_nldm_211120.lib.gz; do
    libs="$libs $nldm/asap7sc7p5t_$lib"
  done
  for tile in fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64; do
    libs="$libs $nldm/$tile.lib"
  done

  # cell functions and evaluation order for the activity of the logic nets,
  # made once because both runs use them
  begin=$(date +%s)
  prepared=$out/netlist/activity.pickle
  if [ "$prepared" -nt "$out/netlist/power_sta.json" ] && [ "$prepared" -nt syn/power/activity.py ]; then
    echo "prepare 0" >> "$out/steps.txt"
  else
    rm -f "$prepared"
    python3 syn/power/activity.py --netlist "$out/netlist/power_sta.json" --top $top \
      --liberty $libs --prepared "$prepared" --units "$out/netlist/units.txt" > "$out/prepare.log" 2>&1
    echo "prepare $?" >> "$out/steps.txt"
  fi
  echo "prepare $(($(date +%s) - begin))" >> "$out/times.txt"

  # Only the state nets are traced, so Verilator can fold the logic between
  # flops. Functions and files are split small and never grouped, because gcc
  # time grows much faster than the size of a compile unit.
  begin=$(date +%s)
  rm -rf "$out/sim"
  verilator --cc --exe --build -j "$cores" -Wno-fatal -Wno-lint -Wno-style \
    --trace --trace-underscore --x-assign fast --x-initial fast \
    --output-split 20000 --output-split-cfuncs 2000 --output-split-ctrace 2000 --output-groups 100000 \
    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
    "$out/netlist/power_sim.v" syn/power/pzl_power_main.cpp \
    --top-module $top -Mdir "$out/sim" -o pzl_power_sim > "$out/sim_build.log" 2>&1
  echo "harness $?" >> "$out/steps.txt"
  echo "harness $(($(date +%s) - begin))" >> "$out/times.txt"

  for case in all four; do
    python3 dv/gen/pzl_gen.py --case syn/power/cases/$case.json --carriers $carriers \
      --out "$out/stim/$case-n$carriers" > /dev/null
    (
      begin=$(date +%s)
      "$out/sim/pzl_power_sim" --regs "$out/stim/$case-n$carriers.regs" \
        --stream "$out/stim/$case-n$carriers.bin" --vcd "$out/$case.raw.vcd" \
        --start "$start" --window "$window" > "$out/$case.sim.log" 2>&1 &&
        python3 syn/power/vcd_pins.py "$out/$case.raw.vcd" "$out/$case.vcd" \
          --netlist "$out/netlist/power_sta.json" --top $top >> "$out/$case.sim.log" 2>&1 &&
        rm -f "$out/$case.raw.vcd"
      status=$?
      echo "${case}_sim $status" >> "$out/steps.txt"
      echo "${case}_sim $(($(date +%s) - begin))" >> "$out/times.txt"
      [ $status = 0 ] || exit 1
      echo "${case}_vcd_bytes $(stat -c %s "$out/$case.vcd")" >> "$out/sizes.txt"

      # the logic nets of the netlist, evaluated from the traced nets
      begin=$(date +%s)
      python3 syn/power/activity.py --prepared "$out/netlist/activity.pickle" --top $top \
        --vcd "$out/$case.vcd" --window "$window" --saif "$out/$case.saif" > "$out/$case.activity.log" 2>&1
      echo "${case}_activity $?" >> "$out/steps.txt"
      echo "${case}_activity $(($(date +%s) - begin))" >> "$out/times.txt"
      echo "${case}_saif_bytes $(stat -c %s "$out/$case.saif" 2>/dev/null || echo 0)" >> "$out/sizes.txt"

      # state nets only, the logic propagated by OpenSTA
      begin=$(date +%s)
      PWR_LIBS="$libs" PWR_NETLIST="$out/netlist/power_sta.v" PWR_TOP=$top \
        PWR_SDC="$root/syn/constraints.sdc" PWR_VCD="$out/$case.vcd" PWR_OUT="$out/${case}_state" \
        sta -no_init -no_splash -exit syn/power/power.tcl > "$out/${case}_state.sta.log" 2>&1
      echo "${case}_state_sta $?" >> "$out/steps.txt"
      echo "${case}_state_sta $(($(date +%s) - begin))" >> "$out/times.txt"

      # every net annotated
      begin=$(date +%s)
      PWR_LIBS="$libs" PWR_NETLIST="$out/netlist/power_sta.v" PWR_TOP=$top \
        PWR_SDC="$root/syn/constraints.sdc" PWR_VCD="$out/$case.vcd" PWR_SAIF="$out/$case.saif" \
        PWR_OUT="$out/$case" sta -no_init -no_splash -exit syn/power/power.tcl > "$out/$case.sta.log" 2>&1
      echo "${case}_sta $?" >> "$out/steps.txt"
      echo "${case}_sta $(($(date +%s) - begin))" >> "$out/times.txt"
    ) &
  done
  wait

  python3 syn/power/summary.py --dir "$out" --start "$start" --window "$window" --carriers "$carriers"
}

main "$@"
