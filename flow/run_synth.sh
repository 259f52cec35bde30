#!/usr/bin/env bash
# Synthesis and floorplan of one block with the stock OpenROAD flow, then the worst setup and
# hold slack of every clock at the WC and BC corners, timed on the floorplan database. Fails
# when a figure is missing or a setup slack is negative. The flow runs on a snapshot of rtl/
# and flow/ in the build folder.
set -euo pipefail

block=${1:?block: a folder of flow/ with a config.mk}
build=${2:?build folder outside the repository}
repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
[ -f "$repo/flow/$block/config.mk" ] || { echo "run_synth: no flow/$block/config.mk" >&2; exit 1; }
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"

mkdir -p "$build"
build=$(cd "$build" && pwd)
case "$build/" in
  "$repo"/*) echo "run_synth: the build folder must be outside the repository" >&2; exit 1 ;;
esac
src=$build/src
rm -rf "$src"
mkdir -p "$src"
cp -r "$repo/rtl" "$repo/flow" "$src/"

# Yosys's helpers hang on a long TMPDIR; four cores, as the machine is shared.
export TMPDIR=/tmp
cd "$build"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$src/flow/$block/config.mk" NUM_CORES=4)
"${flow[@]}" floorplan

# Worst path of each check, per corner and per capturing clock, on the floorplan (no wire
# parasitics yet: this is the synthesis figure, not sign-off).
cat >"$build/synth_slack.tcl" <<'TCL'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    foreach {check delay} {setup max hold min} {
      set ends [find_timing_paths -path_delay $delay -scenes $corner -to $clock -sort_by_slack]
      if { [llength $ends] == 0 } {
        puts "synth_slack $corner [get_name $clock] $check none"
        continue
      }
      set worst [lindex $ends 0]
      puts [format "synth_slack %s %s %s %s %s -> %s" $corner [get_name $clock] $check \
        [sta::format_time [$worst slack] 1] [get_full_name [[[$worst path] start_path] pin]] \
        [get_full_name [$worst pin]]]
    }
  }
}
TCL
log=$build/synth_slack.log
"${flow[@]}" run RUN_SCRIPT="$build/synth_slack.tcl" RUN_LOG_NAME_STEM=synth_slack >"$log" 2>&1 || true

design=$(sed -n 's/^export DESIGN_NICKNAME = //p' "$src/flow/$block/config.mk")
stat=$build/reports/asap7/$design/base/synth_stat.txt
status=0
cells=$(awk '/^ *[0-9]+ .*cells$/ {n=$1} /Number of cells:/ {n=$NF} END {print n}' "$stat" 2>/dev/null || true)
area=$(awk '/Chip area/ {a=$NF} END {print a}' "$stat" 2>/dev/null || true)
if [ -z "$cells" ] || [ -z "$area" ]; then
  echo "SYNTH FAILED: no cell count or area in $stat"
  status=1
else
  echo "synthesized cells: $cells, area: $area um2"
fi
for corner in WC BC; do
  for check in setup hold; do
    lines=$(grep "^synth_slack $corner [^ ]* $check " "$log" || true)
    if [ -z "$lines" ]; then
      echo "SYNTH FAILED: no $check slack at $corner in $log"
      status=1
      continue
    fi
    while read -r _ _ clock _ slack rest; do
      echo "worst $check slack at $corner, clock $clock: $slack ps ($rest)"
      if ! [[ $slack =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
        echo "SYNTH FAILED: unparsed $check slack '$slack' at $corner"
        status=1
      elif [ "$check" = setup ] && [[ $slack == -* ]]; then
        echo "SYNTH FAILED: negative setup slack at $corner"
        status=1
      fi
    done <<<"$lines"
  done
done
exit $status
