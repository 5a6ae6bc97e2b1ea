#!/usr/bin/env bash
set -eu -o pipefail

# usage: netlist.sh <synthesized netlist> <top> <output folder>
netlist=$1
top=$2
out=$3
root=$(cd "$(dirname "$0")/../.." && pwd)
export TMPDIR=/tmp

nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
cells="AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz"
tiles="fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64"

read_cells=""
read_functions=""
for lib in $cells; do
  read_cells="$read_cells read_liberty -lib $nldm/asap7sc7p5t_$lib;"
  read_functions="$read_functions read_liberty -ignore_miss_func $nldm/asap7sc7p5t_$lib;"
done
read_tiles=""
tile_models=""
for tile in $tiles; do
  read_tiles="$read_tiles read_liberty -lib $nldm/$tile.lib;"
  tile_models="$tile_models $root/dv/tech/$tile.v"
done

mkdir -p "$out"

# analysis view: the kept unit modules are flattened into the top, so every
# instance name starts with its unit instance
yosys -q -l "$out/netlist_sta.log" -p "
  $read_cells $read_tiles
  read_verilog $netlist;
  hierarchy -check -top $top;
  setattr -mod -unset keep_hierarchy;
  flatten;
  write_verilog -noattr $out/power_sta.v;
  write_json $out/power_sta.json;
"

# simulation view: the cells are flattened too, and their internal wires are
# hidden so that only the nets of the analysis view remain and are traced
yosys -q -l "$out/netlist_sim.log" -p "
  $read_functions
  read_verilog -overwrite $root/syn/power/pzl_power_cells.v;
  read_verilog $tile_models;
  read_verilog $out/power_sta.v;
  hierarchy -check -top $top;
  proc;
  setattr -set pzl_net 1 $top/w:*;
  setattr -set keep 1 $top/w:*;
  flatten;
  rename -hide $top/w:* $top/a:pzl_net %d;
  opt_clean;
  rename -enumerate -pattern pzl_cell_% $top/w:* $top/a:pzl_net %d;
  splitnets;
  write_verilog -noattr $out/power_sim_raw.v;
"

# the internal nodes of the cells are kept out of the trace
awk '
/^  (wire|reg) (\[[^]]*\] )?pzl_cell_/ { held[count++] = $0; next }
count > 0 && !/^  (wire|reg|input|output|inout) / {
  print "  /*verilator tracing_off*/"
  for (line = 0; line < count; line++) print held[line]
  print "  /*verilator tracing_on*/"
  count = 0
}
{ print }
' "$out/power_sim_raw.v" > "$out/power_sim.v"
rm -f "$out/power_sim_raw.v"
