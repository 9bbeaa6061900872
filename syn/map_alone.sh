#!/bin/bash
# Map one module alone with Yosys and ABC on the slow-corner libraries and time it
# Usage: syn/map_alone.sh <module> <work folder> <source list or file>...
set -euo pipefail
module=$1
work=$2
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:-/opt/orfs/flow}
libdir=$flow/platforms/asap7/lib/NLDM
export TMPDIR=${TMPDIR:-/tmp}

for tool in yosys openroad; do
  command -v "$tool" >/dev/null || { echo "map: $tool not found"; exit 1; }
done
test -d "$libdir" || { echo "map: $libdir not found"; exit 1; }
mkdir -p "$work"

# Unpack the slow-corner RVT libraries
libs=()
for kind in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  source_lib=$(ls "$libdir"/asap7sc7p5t_"$kind".lib* | head -1)
  target=$work/asap7sc7p5t_$kind.lib
  if [ ! -s "$target" ]; then
    case "$source_lib" in
      *.gz) gunzip -c "$source_lib" >"$target" ;;
      *) cp "$source_lib" "$target" ;;
    esac
  fi
  libs+=("$target")
done
seq_lib=${libs[4]}
abc_libs=""
for lib in "${libs[@]}"; do
  abc_libs+=" -liberty $lib"
done

# Keep the memory macros of syn/config.mk as black boxes, as the flow does
macros=$(sed -n 's/^export NTV_MACROS ?= *//p' "$root/syn/config.mk")
macro_libs=""
blackboxes=""
for macro in $macros; do
  macro_libs+=" $flow/platforms/asap7/lib/NLDM/$macro.lib"
  blackboxes+=" --blackboxed-module $macro"
done

# Map the module flattened, with the flow's cell exclusions. The coarse steps are those of synth
# without its check passes, which take minutes on wide logic (see syn/synth_part.tcl).
sources=$("$root"/syn/flist.sh "$root" "$@" | tr '\n' ' ')
# MAP_TIMING_ONLY=1 times the netlist of an earlier run again
if [ "${MAP_TIMING_ONLY:-0}" = 1 ] && [ -s "$work/$module.v" ]; then
  echo "map: $module netlist of the earlier run"
else
echo "map: $module synthesis in $work"
read_macros=""
for lib in $macro_libs; do
  read_macros+="read_liberty -lib $lib; "
done
yosys -q -l "$work/$module.yosys.log" -p "\
  $read_macros \
  read_slang -D SYNTHESIS --compat=vcs --ignore-assertions --allow-toplevel-iface-ports \
    $blackboxes $sources --top $module; \
  hierarchy -check -top $module; \
  proc; flatten; opt_expr; opt_clean; opt -nodffe -nosdff; fsm; opt; wreduce; peepopt; opt_clean; \
  alumacc; share; opt; memory -nomap; opt_clean; \
  synth -top $module -noabc -run fine:check; \
  dfflibmap -liberty $seq_lib; \
  abc -D 3125 $abc_libs -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*; \
  opt_clean; \
  rename -wire -suffix _reg; \
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L; \
  tee -o $work/$module.stat.rpt stat $abc_libs; \
  write_verilog -noattr -noexpr $work/$module.v"
fi

# Buffer the high-fanout nets and time it, with ideal clocks, no wires and no port delays
echo "map: $module timing"
lefs="$flow/platforms/asap7/lef/asap7_tech_1x_201209.lef $flow/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef"
for macro in $macros; do
  lefs+=" $flow/platforms/asap7/lef/$macro.lef"
done
cat >"$work/$module.sta.tcl" <<TCL
foreach lef {$lefs} { read_lef \$lef }
foreach lib {${libs[*]}$macro_libs} { read_liberty \$lib }
read_verilog $work/$module.v
link_design $module
set clock_port [get_ports -quiet clk]
if { [llength \$clock_port] } {
  create_clock -name clk -period 3125 \$clock_port
  set_input_delay 0 -clock clk [delete_from_list [all_inputs] \$clock_port]
} else {
  create_clock -name clk -period 3125
  set_input_delay 0 -clock clk [all_inputs]
}
set_output_delay 0 -clock clk [all_outputs]
repair_design -pre_placement

# Name a path end by the net its register drives, or by its port
proc point_name { point } {
  if { [get_property \$point is_port] || [catch { set cell [get_cells -of_objects \$point] }] ||
       [llength \$cell] == 0 } {
    return [get_full_name \$point]
  }
  set outputs [get_pins -quiet -of_objects \$cell -filter "direction == output"]
  if { [llength \$outputs] == 0 } {
    return [get_full_name \$cell]
  }
  return [get_full_name [get_nets -of_objects [lindex \$outputs 0]]]
}
proc path_ends { label args } {
  foreach path [find_timing_paths -path_delay max {*}\$args] {
    puts "\$label [point_name [get_property \$path startpoint]] to [point_name [get_property \$path endpoint]]"
  }
}

puts "register paths"
if { [llength [all_registers]] } {
  report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] -path_delay max -format full -digits 0
  path_ends "register path" -from [all_registers -clock_pins] -to [all_registers -data_pins]
} else {
  puts "none"
}
puts "all paths"
report_checks -path_delay max -format full -digits 0
path_ends "worst path"
exit
TCL
openroad -no_init -exit "$work/$module.sta.tcl" >"$work/$module.sta.rpt" 2>&1 || {
  tail -20 "$work/$module.sta.rpt"
  echo "map: $module timing failed"
  exit 1
}

# Summary line
cells=$(awk '$NF == "cells" {print $1; exit}' "$work/$module.stat.rpt")
area=$(awk '/Chip area/ {printf "%.0f", $NF; exit}' "$work/$module.stat.rpt")
reg=$(awk '/^register paths/ {r=1} /^all paths/ {r=0} r && /data arrival time/ {print $1; exit}
  r && /^none$/ {print "none"; exit}' "$work/$module.sta.rpt")
all=$(awk '/^all paths/ {r=1} r && /data arrival time/ {print $1; exit}' "$work/$module.sta.rpt")
if [ -z "$cells" ] || [ -z "$reg" ] || [ -z "$all" ]; then
  echo "map: $module report incomplete, see $work"
  exit 1
fi
echo "map: $module cells $cells area $area um2 register logic $reg ps all paths $all ps"
grep -E "^(register|worst) path " "$work/$module.sta.rpt" | sed "s/^/map: $module /"
