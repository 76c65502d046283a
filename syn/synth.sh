#!/bin/sh
# Synthesis and timing at the slow ASAP7 corner

set -eu

# Run from the repository root, results go to SYN_OUT or build/syn/TOP
if [ $# -lt 2 ]; then
  echo "usage: syn/synth.sh TOP FILELIST [PERIOD_PS]" >&2
  exit 2
fi

top=$1
filelist=$2
period=${3:-2353}
out=${SYN_OUT:-build/syn/$top}
platform=$FLOW_HOME/platforms/asap7
here=$(dirname "$0")

mkdir -p "$out"

# Unpack the RVT slow-corner libraries
echo "synth: preparing libraries"
libs=""
for group in SIMPLE INVBUF AO OA SEQ; do
  src=$(ls "$platform"/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -n 1)
  dst=$out/$group.lib
  case $src in
    *.gz) gunzip -c "$src" >"$dst" ;;
    *) cp "$src" "$dst" ;;
  esac
  libs="$libs $dst"
done
# Add the RAM macros, timed from their own Liberty files
macro_libs=""
for macro in ${SYN_MACROS:-}; do
  cp "$platform/lib/NLDM/$macro.lib" "$out/$macro.lib"
  macro_libs="$macro_libs $out/$macro.lib"
done
abc_libs=""
for lib in $libs; do
  abc_libs="$abc_libs -liberty $lib"
done

# Map to cells, aiming at the clock period
echo "synth: yosys on $top, log in $out/yosys.log"
cat >"$out/synth.ys" <<YOSYS
$(for lib in $macro_libs; do echo "read_liberty -lib $lib"; done)
read_slang -f $filelist --top $top ${SYN_DEFINES:-}
synth -top $top -flatten
dfflibmap -liberty $out/SEQ.lib
abc -D $period -script $here/abc.script $abc_libs
opt_clean
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
tee -o $out/stat.txt stat $abc_libs
write_verilog -noattr $out/$top.v
YOSYS
yosys -q -l "$out/yosys.log" -s "$out/synth.ys"
grep -E "cells$|Chip area" "$out/stat.txt" | head -n 2

# Buffer high-fanout nets as the layout flow would, then time every path.
# ABC treats flop outputs as ideal drivers, so the netlist alone overstates their delay.
echo "synth: OpenROAD timing at $period ps, report in $out/timing.txt"
cat >"$out/timing.tcl" <<TCL
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
$(for macro in ${SYN_MACROS:-}; do echo "read_lef $platform/lef/$macro.lef"; done)
foreach lib {$libs $macro_libs} { read_liberty \$lib }
read_verilog $out/$top.v
link_design $top
create_clock -name clk -period $period [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay 0 -clock clk [all_outputs]
repair_design -pre_placement -buffer_gain 4
report_checks -path_delay max -fields {fanout} -digits 1 -group_path_count 3
report_worst_slack -max -digits 1
report_design_area
exit
TCL
openroad -no_init -exit "$out/timing.tcl" >"$out/timing.txt" 2>&1
grep -E "^worst slack|^Design area|Inserted" "$out/timing.txt"
echo "synth: done"
