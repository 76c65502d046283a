#!/bin/sh
# Mesh timing from the block models

set -eu

if [ $# -ne 3 ]; then
  echo "usage: syn/mesh.sh FILELIST ROUTER_DIR NI_DIR" >&2
  exit 2
fi

filelist=$1
router=$2
ni=$3
out=${SYN_OUT:-build/syn/mar_mesh}
here=$(dirname "$0")
period=2353

mkdir -p "$out"
rm -f "$out/timing.txt"
for model in "$router/mar_router.lib" "$ni/mar_ni.lib"; do
  [ -s "$model" ] || {
    echo "mesh: missing block model $model" >&2
    exit 1
  }
done

# Keep only the top level and shared primitives, the blocks come in as models
sources=$(grep -E '^rtl/(top|common)/' "$filelist" | tr '\n' ' ')
includes=$(sed -n 's/^+incdir+/-I/p' "$filelist" | tr '\n' ' ')

# Build the mesh netlist around the two models
echo "mesh: yosys on mar_mesh with the block models, log in $out/yosys.log"
cat >"$out/mesh.ys" <<YOSYS
read_liberty -lib $router/mar_router.lib
read_liberty -lib $ni/mar_ni.lib
read_verilog $includes $sources
hierarchy -top mar_mesh
setparam -unset MESH_X -unset MESH_Y t:mar_ni
synth -top mar_mesh -flatten
dfflibmap -liberty $router/SEQ.lib
abc -D $period -liberty $router/SIMPLE.lib -liberty $router/INVBUF.lib
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
tee -q -o $out/stat.txt stat
write_verilog -noattr $out/mar_mesh.v
YOSYS
yosys -q -l "$out/yosys.log" -s "$out/mesh.ys" >/dev/null
blocks=$(grep -cE '^ *mar_(router|ni) ' "$out/mar_mesh.v" || true)
echo "mesh: $blocks block instances"

# Time every path between blocks
echo "mesh: OpenSTA at $period ps, report in $out/timing.txt"
cat >"$out/timing.tcl" <<TCL
foreach lib {$router/SIMPLE.lib $router/INVBUF.lib $router/AO.lib $router/OA.lib $router/SEQ.lib} {
  read_liberty \$lib
}
read_liberty $router/mar_router.lib
read_liberty $ni/mar_ni.lib
read_verilog $out/mar_mesh.v
link_design mar_mesh
read_sdc $here/mar_mesh.sdc
source $here/mesh.tcl
exit
TCL
sta -no_init -no_splash -exit "$out/timing.tcl" >"$out/timing.txt" 2>&1 || {
  tail -n 20 "$out/timing.txt" >&2
  echo "mesh: timing run failed" >&2
  exit 1
}
grep "^timing:" "$out/timing.txt" | sed "s/^timing:/mesh:/"

# Fail on a missing report section
for section in "timing: clock mesh_clk setup" "timing: forward link words" "timing: reverse link words" \
  "timing: local link to the interface" "timing: local link to the router" "timing: link events" \
  "timing: link configuration" "timing: mesh reset ahead to the interfaces" "timing: tile clocks setup" "timing: hold" "timing: unconstrained" "timing: report done"; do
  if ! grep -q "^$section" "$out/timing.txt"; then
    echo "mesh: report section '$section' missing" >&2
    exit 1
  fi
done
echo "mesh: done"
