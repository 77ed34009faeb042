#!/usr/bin/env bash
# =============================================================================
# run.sh : synthesis and corner timing of one unit
# =============================================================================

set -euo pipefail

unit=${1:?usage: run.sh unit [build directory]}
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
build=$(realpath -m "${2:-$root/build/syn}")
flow_home=${FLOW_HOME:-/opt/orfs/flow}

if [[ ! -f $root/rtl/$unit.f ]]; then
  echo "run.sh: no file list rtl/$unit.f" >&2
  exit 1
fi

flow=(make --no-print-directory -C "$flow_home"
  DESIGN_CONFIG="$root/syn/config.mk"
  UNIT="$unit"
  WORK_HOME="$build"
  NUM_CORES="${NUM_CORES:-4}")

# Synthesis from scratch, then both corners on the netlist
"${flow[@]}" clean_synth
"${flow[@]}" synth
"${flow[@]}" run RUN_SCRIPT="$root/syn/sta.tcl" RUN_LOG_NAME_STEM=nfm_sta > /dev/null

reports=$build/reports/asap7/$unit/base

# Summary
cells=$(awk '$NF == "cells" { print $1; exit }' "$reports/synth_stat.txt")
area=$(awk '/Chip area for (top )?module/ { print $NF }' "$reports/synth_stat.txt" | tail -1)
macro_area=$(awk '$3 ~ /^fake/ { sum += $2 } END { printf "%.1f", sum }' "$reports/synth_stat.txt")

echo
echo "unit             $unit"
echo "cells            $cells"
echo "area_um2         $area"
echo "macro_area_um2   $macro_area"
cat "$reports/nfm_sta.txt"
