#!/usr/bin/env bash
# Gate-level checks of the synthesized router and interface
set -u
set -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build_root=$(mkdir -p "${BUILD:-$root/build}" && cd "${BUILD:-$root/build}" && pwd)
build=$build_root/gates
router=${GATE_ROUTER:-$build_root/syn/mar_router/mar_router.v}
ni=${GATE_NI:-$build/mar_ni/mar_ni.v}
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
cells=$platform/verilog/stdcell
sim=$build/sim
mkdir -p "$sim"
status=0

# Check the inputs
for file in "$router" "$ni" "$cells/asap7sc7p5t_SEQ_RVT_TT_220101.v" "$platform/verilog/fakeram7_256x32.v" \
  "$platform/verilog/fakeram7_256x256.v" "$platform/verilog/fakeregfile_32x46.v"; do
  if [ ! -s "$file" ]; then
    echo "FAIL gates: $file is missing"
    exit 1
  fi
done
for netlist in "$router" "$ni"; do
  echo "gates: $netlist from commit $(cat "$(dirname "$netlist")/commit.txt" 2> /dev/null || echo unknown)"
done

# Copy the PDK's fakeram models with three changes. Their write ORs the new word
# into the old one, which no RAM does, so the copy stores the word. Icarus
# rejects their specify block, which holds only zero delays, so it is dropped.
# No model of the 64x256 macro is shipped, so it is made from the 256x256 one.
fix_ram='s/mem\[addr_in\] <= (wd_in) | (mem\[addr_in\]);/mem[addr_in] <= wd_in;/'
sed -e "$fix_ram" -e '/^ *specify/,/^ *endspecify/d' \
  "$platform/verilog/fakeram7_256x32.v" > "$sim/fakeram7_256x32.v"
sed -e "$fix_ram" -e '/^ *specify/,/^ *endspecify/d' -e 's/fakeram7_256x256/fakeram7_64x256/g' \
  -e 's/WORD_DEPTH = 256;/WORD_DEPTH = 64;/' -e 's/ADDR_WIDTH = 8;/ADDR_WIDTH = 6;/' \
  "$platform/verilog/fakeram7_256x256.v" > "$sim/fakeram7_64x256.v"
if [ "$(cat "$sim"/fakeram7_*.v | grep -c 'mem\[addr_in\] <= wd_in;')" -ne 2 ]; then
  echo "FAIL gates: the fakeram models no longer match the expected text"
  exit 1
fi

# Copy the PDK's register file model with four changes. Icarus rejects it as
# shipped, because its port list ends in a comma and an end closes the read
# block before its else, so the comma is removed and the read branch gets its
# begin. Its write ORs the new word into the old one and ignores wmask_in, so
# the copy stores the masked bits of the word. The specify block is dropped as
# for the fakeram models. The read data still goes to X when ren_in is low.
sed -e 's/^\( *wclk\),$/\1/' -e 's/^\( *if (ren_in)\)$/\1 begin/' \
  -e 's/mem\[waddr_in\] <= (wdata_in) | (mem\[waddr_in\]);/mem[waddr_in] <= (wdata_in \& wmask_in) | (mem[waddr_in] \& ~wmask_in);/' \
  -e '/^ *specify/,/^ *endspecify/d' \
  "$platform/verilog/fakeregfile_32x46.v" > "$sim/fakeregfile_32x46.v"
if ! grep -q '^ *wclk$' "$sim/fakeregfile_32x46.v" || ! grep -q '^ *if (ren_in) begin$' "$sim/fakeregfile_32x46.v" ||
  ! grep -q 'mem\[waddr_in\] <= (wdata_in & wmask_in)' "$sim/fakeregfile_32x46.v" ||
  ! iverilog -g2012 -o /dev/null "$sim/fakeregfile_32x46.v"; then
  echo "FAIL gates: the fakeregfile_32x46 model no longer matches the expected text"
  exit 1
fi

# Make the model of the reorder buffer's 128x64 register file from the repaired 32x46
# copy, because the shipped 128x64 model has a single port and not the pins of its
# Liberty file.
sed -e 's/fakeregfile_32x46/fakeregfile_128x64/g' -e 's/BITS = 46;/BITS = 64;/' \
  -e 's/WORD_DEPTH = 32;/WORD_DEPTH = 128;/' -e 's/ADDR_WIDTH = 5;/ADDR_WIDTH = 7;/' \
  "$sim/fakeregfile_32x46.v" > "$sim/fakeregfile_128x64.v"
if ! grep -q 'BITS = 64;' "$sim/fakeregfile_128x64.v" || ! grep -q 'WORD_DEPTH = 128;' "$sim/fakeregfile_128x64.v" ||
  ! grep -q 'ADDR_WIDTH = 7;' "$sim/fakeregfile_128x64.v" || ! iverilog -g2012 -o /dev/null "$sim/fakeregfile_128x64.v"; then
  echo "FAIL gates: the fakeregfile_128x64 model could not be made"
  exit 1
fi

# Give the interface netlist the mesh size it was synthesized for, so that
# mar_node can pass its parameters to it
add_mesh_size() {
  sed '/^module mar_ni(/,/);$/{/);$/a\  parameter MESH_X = 2;\n  parameter MESH_Y = 2;
}' "$1" > "$2"
  grep -q "^  parameter MESH_X = 2;" "$2" || {
    echo "FAIL gates: no mar_ni module header in $1"
    exit 1
  }
}
add_mesh_size "$ni" "$sim/mar_ni.v"

# Collect the Icarus sources: the RTL top level and shared primitives of the mesh file
# list around the two netlists, as the mesh timing takes them
top_sources=$(grep -E '^rtl/(top|common)/' "$root/rtl/mesh.f" | sed "s|^|$root/|" | tr '\n' ' ')
if [[ " $top_sources " != *"/rtl/top/mar_mesh.v "* ]]; then
  echo "FAIL gates: no mesh top level in $root/rtl/mesh.f"
  exit 1
fi
macro_models="$sim/fakeram7_256x32.v $sim/fakeram7_64x256.v $sim/fakeregfile_32x46.v $sim/fakeregfile_128x64.v"
sources="$top_sources $router $sim/mar_ni.v $macro_models"
sources+=" $cells/asap7sc7p5t_AO_RVT_TT_201020.v $cells/asap7sc7p5t_INVBUF_RVT_TT_201020.v"
sources+=" $cells/asap7sc7p5t_OA_RVT_TT_201020.v $cells/asap7sc7p5t_SIMPLE_RVT_TT_201020.v"
sources+=" $cells/asap7sc7p5t_SEQ_RVT_TT_220101.v"

# Unpack the Liberty files of the cells the netlists use
liberty=$platform/lib/NLDM
read_libs=""
for group in SIMPLE INVBUF AO OA SEQ; do
  source_lib=$(ls "$liberty"/asap7sc7p5t_${group}_RVT_TT_nldm_*.lib* 2> /dev/null | head -n 1)
  if [ -z "$source_lib" ]; then
    echo "FAIL gates: no $group Liberty file in $liberty"
    exit 1
  fi
  case $source_lib in
    *.gz) gunzip -c "$source_lib" > "$sim/$group.lib" ;;
    *) cp "$source_lib" "$sim/$group.lib" ;;
  esac
  read_libs+="read_liberty -ignore_miss_func $sim/$group.lib; "
done
for macro in fakeregfile_32x46 fakeram7_64x256 fakeram7_256x32 fakeregfile_128x64; do
  read_libs+="read_liberty -lib $liberty/$macro.lib; "
done

# Run a large job only with GATE_MIN_GB free, and under BUILD_LOCK when one is given
need=${GATE_MIN_GB:-12}
run_big() {
  local free_gb
  free_gb=$(awk '/^MemAvailable:/ {print int($2 / 1048576)}' /proc/meminfo)
  if [ "$free_gb" -lt "$need" ]; then
    echo "gates: $free_gb GB free, $need GB needed"
    return 1
  fi
  if [ -n "${BUILD_LOCK:-}" ]; then
    flock "$BUILD_LOCK" "$@"
  else
    "$@"
  fi
}

# Flatten each netlist into plain gates and flops from the Liberty functions of
# its cells for Verilator, because the PDK cell models are built from
# primitive tables with timing checks. The macros stay instances of the models
# above.
flatten_netlist() {
  local top=$1 netlist=$2 flat=$3
  if [ -s "$flat" ] && [ "$flat" -nt "$netlist" ]; then
    echo "gates: using the flat $top netlist in $flat"
    return
  fi
  echo "gates: flattening $top for verilator"
  if ! run_big yosys -q -l "$flat.log" -p "$read_libs read_verilog $netlist; hierarchy -check -top $top; flatten; \
      opt_clean -purge; stat; write_verilog -noattr $flat" > /dev/null; then
    echo "FAIL gates: yosys could not flatten $netlist, see $flat.log"
    exit 1
  fi
  grep -E '^ +[0-9]+ +(cells|\$_DFF_P_)$' "$flat.log" | awk -v top="$top" '{print "gates: " top " flat: " $1 " " $2}'
}
flatten_netlist mar_router "$router" "$sim/mar_router_flat.v"
flatten_netlist mar_ni "$ni" "$sim/mar_ni_flat.v"

# Rename each flat netlist to TOP_gates and give it a wrapper of the old name,
# so that the checkers bound to mar_router stay in the testbench build, where
# the testbench package they import lives
wrap_netlist() {
  local top=$1 flat=$2 parameters=$3
  if [ ! "$sim/${top}_gates.v" -nt "$flat" ]; then
    sed "s/^module $top(/module ${top}_gates(/" "$flat" > "$sim/${top}_gates.v"
  fi
  awk -v top="$top" -v parameters="$parameters" '
    /^module / { reading = 1; sub(/^module [^(]*\(/, "") }
    reading {
      header = header $0
      if (/\);$/) {
        reading = 0
        sub(/\);$/, "", header)
      }
      next
    }
    /^  (input|output) / { declarations = declarations $0 "\n" }
    END {
      gsub(/[ \t]/, "", header)
      count = split(header, ports, ",")
      printf "module %s(\n", top
      for (i = 1; i <= count; i++) printf "  %s%s\n", ports[i], i < count ? "," : ""
      printf ");\n"
      values = split(parameters, parameter, " ")
      for (i = 1; i <= values; i++) printf "  parameter %s;\n", parameter[i]
      printf "%s\n  %s_gate_lib u_gates (\n", declarations, top
      for (i = 1; i <= count; i++) printf "      .%s(%s)%s\n", ports[i], ports[i], i < count ? "," : ""
      printf "  );\n\nendmodule\n"
    }' "$flat" > "$sim/${top}_wrap.v"
  if ! grep -q "^module ${top}_gates(" "$sim/${top}_gates.v" || ! grep -q "^  ${top}_gate_lib u_gates ($" "$sim/${top}_wrap.v"; then
    echo "FAIL gates: could not wrap the flat $top netlist"
    exit 1
  fi
}
wrap_netlist mar_router "$sim/mar_router_flat.v" ""
wrap_netlist mar_ni "$sim/mar_ni_flat.v" "MESH_X=2 MESH_Y=2"

# Compile each flat netlist once into a library of its own, with its macro
# models. Verilator otherwise expands the netlist once per node of the mesh,
# which reached 11.9 GB for the 2x2 mesh before it was stopped.
build_gate_lib() {
  local top=$1
  shift
  local dir=$build/lib/$top
  local started
  if [ -s "$dir/lib${top}_gate_lib.a" ] && [ "$dir/lib${top}_gate_lib.a" -nt "$sim/${top}_gates.v" ]; then
    echo "gates: using the $top gate library in $dir"
    return 0
  fi
  echo "gates: compiling the $top gate library, log in $build/lib/$top.log"
  started=$(date +%s)
  mkdir -p "$build/lib"
  rm -rf "$dir"
  if ! run_big /usr/bin/time -f "gates: $top library peak %M KB" timeout "${BUILD_TIMEOUT:-14400}" \
    verilator --cc --build --lib-create "${top}_gate_lib" -j "${JOBS:-2}" \
    --output-groups 0 --output-split 8000 --output-split-cfuncs 1000 \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0${OBJCACHE:+ OBJCACHE=$OBJCACHE}" \
    --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
    --top-module "${top}_gates" -Mdir "$dir" "$sim/${top}_gates.v" "$@" > "$build/lib/$top.log" 2>&1; then
    tail -n 5 "$build/lib/$top.log"
    echo "FAIL gates: the $top gate library did not build"
    return 1
  fi
  grep "library peak" "$build/lib/$top.log"
  echo "gates: compiled the $top gate library in $(($(date +%s) - started)) s"
}

# Build the 2x2 mesh testbench in Verilator around the two libraries
lib_sources="$build/lib/mar_router/mar_router_gate_lib.sv $build/lib/mar_router/libmar_router_gate_lib.a"
lib_sources+=" $build/lib/mar_ni/mar_ni_gate_lib.sv $build/lib/mar_ni/libmar_ni_gate_lib.a"
export TB_TAG=gates TB_SOURCES="$top_sources $sim/mar_router_wrap.v $sim/mar_ni_wrap.v $lib_sources" BUILD="$build_root"
export BUILD_TIMEOUT=${BUILD_TIMEOUT:-14400} TEST_TIMEOUT=${TEST_TIMEOUT:-14400}
if build_gate_lib mar_router "$sim/fakeregfile_32x46.v" &&
  build_gate_lib mar_ni "$sim/fakeram7_256x32.v" "$sim/fakeram7_64x256.v" "$sim/fakeregfile_128x64.v" "$sim/fakeregfile_32x46.v"; then
  echo "gates: building the 2x2 gate-level mesh testbench"
  BUILD_ONLY=1 bash "$root/dv/tb/run.sh" gates_burst_kinds
  build_status=$?
else
  build_status=1
fi

# Run the top-level test on it
if [ $build_status -eq 0 ]; then
  echo "gates: running burst_kinds on the 2x2 gate-level mesh"
  SKIP_BUILD=1 bash "$root/dv/tb/run.sh" gates_burst_kinds | tee "$build/mesh.log"
  mesh_status=$?
else
  echo "FAIL gates_burst_kinds: the gate-level mesh did not build"
  mesh_status=1
fi
[ $mesh_status -eq 0 ] || status=1

# Start one gate-level node from X in Icarus
echo "gates: building the power-on test of one gate-level node in icarus"
started=$(date +%s)
# shellcheck disable=SC2086
if iverilog -g2012 -I"$root/rtl/include" -I"$root/dv/include" -s mar_node_x_tb -o "$build/mar_node_x_tb.vvp" $sources \
  "$root/dv/gates/mar_node_x_tb.v" > "$build/mar_node_x_tb.build.log" 2>&1; then
  echo "gates: running mar_node_x_tb"
  timeout "${X_TIMEOUT:-7200}" vvp -n "$build/mar_node_x_tb.vvp" | tee "$build/mar_node_x_tb.log"
  echo "gates: power-on test took $(($(date +%s) - started)) s"
  grep -q "^PASS node_x.power_on_from_x$" "$build/mar_node_x_tb.log" || {
    grep -q "^FAIL " "$build/mar_node_x_tb.log" || echo "FAIL node_x.power_on_from_x: no verdict"
    status=1
  }
else
  grep -i error "$build/mar_node_x_tb.build.log" | head -10
  echo "FAIL node_x.build: icarus build failed, see $build/mar_node_x_tb.build.log"
  status=1
fi

if [ $status -eq 0 ]; then
  echo "gates: both checks passed"
else
  echo "gates: FAILED"
fi
exit $status
