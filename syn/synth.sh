#!/bin/sh
# Block synthesis and timing at the slow ASAP7 corner

set -eu

if [ $# -ne 3 ]; then
  echo "usage: syn/synth.sh TOP FILELIST SDC" >&2
  exit 2
fi

top=$1
filelist=$2
sdc=$3
out=${SYN_OUT:-build/syn/$top}
platform=$FLOW_HOME/platforms/asap7
here=$(dirname "$0")
period=2353

# Keep the hierarchy of these units, so each is reported on its own
units="mar_rt_in mar_rt_route mar_rt_vca mar_rt_swa mar_rt_link_tx mar_rt_link_rx
  mar_ni_req mar_ni_req_decode mar_ni_req_split mar_ni_req_pack mar_ni_req_table mar_ni_req_group
  mar_ni_rob mar_ni_rob_order mar_ni_rob_unpack
  mar_ni_tgt mar_ni_tgt_wdata mar_ni_tgt_wtab mar_ni_tgt_rtab
  mar_ni_port mar_cdc mar_regs mar_qos"

mkdir -p "$out"
rm -f "$out/stat.json" "$out/timing.txt" "$out/$top.lib"

# Unpack the RVT slow-corner libraries
echo "synth: $top: preparing libraries"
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
macro_libs=""
macro_lefs=""
for macro in ${SYN_MACROS:-}; do
  cp "$platform/lib/NLDM/$macro.lib" "$out/$macro.lib"
  macro_libs="$macro_libs $out/$macro.lib"
  macro_lefs="$macro_lefs $platform/lef/$macro.lef"
done
abc_libs=""
for lib in $libs; do
  abc_libs="$abc_libs -liberty $lib"
done
keep=""
for unit in $units; do
  keep="$keep $unit $unit\$*"
done

# Map to cells with the units kept, aiming at the clock period
echo "synth: $top: yosys, log in $out/yosys.log"
cat >"$out/synth.ys" <<YOSYS
$(for lib in $macro_libs; do echo "read_liberty -lib $lib"; done)
read_slang -f $filelist --top $top --keep-hierarchy ${SYN_DEFINES:-}
hierarchy -top $top
setattr -mod -set keep_hierarchy 1 $keep
synth -top $top -flatten
dfflibmap -liberty $out/SEQ.lib
abc -D $period -script $here/abc.script $abc_libs
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
tee -q -o $out/stat.json stat -hierarchy -json $abc_libs
tee -q -o $out/stat.txt stat -hierarchy $abc_libs
write_verilog -noattr $out/$top.v
YOSYS
yosys -q -l "$out/yosys.log" -s "$out/synth.ys" >/dev/null

# Record the commit the netlist comes from
echo "$(git rev-parse --short HEAD 2>/dev/null || echo unknown)$(git diff --quiet HEAD -- rtl 2>/dev/null ||
  echo ' with uncommitted RTL changes')" >"$out/commit.txt"

# Sum cells and flop bits per block and per unit
python3 "$here/cells.py" "$top" "$out/stat.json" | tee "$out/cells.txt"

# Buffer high-fanout nets as the layout flow would, then time every path
echo "synth: $top: OpenROAD timing at $period ps, report in $out/timing.txt"
cat >"$out/timing.tcl" <<TCL
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef {$macro_lefs} { read_lef \$lef }
foreach lib {$libs $macro_libs} { read_liberty \$lib }
read_verilog $out/$top.v
link_design $top
read_sdc $sdc
source $here/timing.tcl
report_block $top $out/$top.lib
exit
TCL
# Name the unit for its constraints, as the layout flow does
DESIGN_NAME=$top openroad -no_init -no_splash -exit "$out/timing.tcl" >"$out/timing.txt" 2>&1 || {
  tail -n 20 "$out/timing.txt" >&2
  echo "synth: $top: timing run failed" >&2
  exit 1
}
grep "^timing:" "$out/timing.txt" | sed "s/^timing:/synth: $top:/"

# Fail on a missing report section
for section in "timing: clock clk setup" "timing: path groups done" "timing: model written"; do
  if ! grep -q "^$section" "$out/timing.txt"; then
    echo "synth: $top: report section '$section' missing" >&2
    exit 1
  fi
done
[ -s "$out/$top.lib" ] || {
  echo "synth: $top: no timing model" >&2
  exit 1
}
echo "synth: $top: done"
