#!/usr/bin/env bash
# Layout of one block with the stock OpenROAD flow, then the sign-off check of its reports.
# The flow and the gate-level runs use a snapshot of rtl/, flow/ and tb/ in the build folder.
set -euo pipefail

block=${1:?block: element or fabric16}
build=${2:?build folder}
repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
[ -f "$repo/flow/$block/config.mk" ] || { echo "run_pnr: no flow/$block/config.mk" >&2; exit 1; }
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"

mkdir -p "$build"
build=$(cd "$build" && pwd)
src=$build/src
rm -rf "$src"
mkdir -p "$src"
cp -r "$repo/rtl" "$repo/flow" "$repo/tb" "$src/"

# Yosys's helpers hang on a long TMPDIR; the flow uses every core of the machine.
export TMPDIR=/tmp
cd "$build"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$src/flow/$block/config.mk" NUM_CORES="$(nproc)"
design=$(sed -n 's/^export DESIGN_NICKNAME = //p' "$src/flow/$block/config.mk")
status=0
python3 "$src/flow/check_reports.py" "$build" "$design" || status=1
[ "$block" = element ] || exit $status

# Gate level, on the element's routed netlist. First in Icarus with the ASAP7 cell models,
# started from X: it must leave reset with every output known, and take the reset values at
# once under asynchronous reset pulses inside a cycle.
netlist=$build/results/asap7/$design/base/6_final.v
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
gate=$build/gate
mkdir -p "$gate"
run() { # log, then the command; passes when the run prints its TEST PASSED line
  local log=$1
  shift
  "$@" >"$log" 2>&1 || true
  grep '^TEST ' "$log" || echo "TEST FAILED: no result line in $log"
  grep -q '^TEST PASSED ' "$log" || status=1
}
iverilog -g2012 -o "$gate/x_tb.vvp" -s ucs_element_gate_tb "$src/tb/gate/ucs_element_gate_tb.v" \
  "$netlist" "$cells"/*RVT*.v "$cells/empty.v" || status=1
run "$gate/x_tb.log" vvp -n "$gate/x_tb.vvp" +test=gate_reset_known +seed=1

# Then the top-level bench against the reference model, in Verilator, which has no UDPs: Yosys
# rebuilds each cell from its Liberty function, and the netlist takes the element's parameters
# (unused: it is the front variant) so that the unchanged bench instantiates it.
libs=$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)
yosys -q -l "$gate/yosys.log" -p "$(printf 'read_liberty -ignore_miss_func %s; ' $libs) \
  read_verilog $netlist; hierarchy -top ucs_element; flatten; opt_clean; \
  write_verilog -noattr $gate/netlist_generic.v" || status=1
front="FS_DELAY=5 NIBBLE_SEL=0 STRIP_ROUTE=0 ROUTE_SWAP_EN=1"
header="module ucs_element #(parameter ${front// /, }) ("
sed -i "s/^module ucs_element(/$header/" "$gate/netlist_generic.v"
grep -qF "$header" "$gate/netlist_generic.v" || status=1
(cd "$src" && verilator --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-lint -Wno-style -j "$(nproc)" $(printf -- '-G%s ' $front) --top-module ucs_element_tb \
  --Mdir "$gate/obj" -o "$gate/sim" -f tb/element_tb.f "$gate/netlist_generic.v") \
  >"$gate/verilator.log" 2>&1 || status=1
for test in "first_edge 1" "random 21" "arst 21"; do
  set -- $test
  run "$gate/$1.log" "$gate/sim" +test="$1" +seed="$2"
done
exit $status
