#!/bin/bash
# Synthesis timing report
#
# Usage: scripts/synth_report.sh WORK_DIR [FLOW_VARIABLE=VALUE ...]
# Flow variables given here must match the synthesis run, for example DESIGN_NAME=bsp_wr.

set -euo pipefail

work_dir=$(realpath "${1:?usage: synth_report.sh WORK_DIR [FLOW_VARIABLE=VALUE ...]}")
shift
path_count=${REPORT_PATHS:-20}
bsp_root=${BSP_ROOT:-$(realpath "$(dirname "$0")/..")}
config=${DESIGN_CONFIG:-$bsp_root/syn/config.mk}
export TMPDIR=/tmp

# Ask the flow for its library list and result folder
flow_args=("$@")
flow_var() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work_dir" \
    BSP_ROOT="$bsp_root" "${flow_args[@]}" "print-$1" | sed -n "s/^$1: //p"
}
lib_files=$(flow_var LIB_FILES)
results_dir=$(flow_var RESULTS_DIR)
reports_dir=$(flow_var REPORTS_DIR)
design=$(flow_var DESIGN_NAME)
netlist=$results_dir/1_2_yosys.v
sdc=$results_dir/1_2_yosys.sdc
report=$work_dir/report.txt
[ -f "$netlist" ] || { echo "synth_report: no netlist at $netlist" >&2; exit 1; }

# Write the OpenSTA script
echo "synth_report: timing $netlist at the slow corner"
sta_script=$work_dir/synth_report.tcl
cat > "$sta_script" <<EOF
foreach lib {$lib_files} {
  read_liberty \$lib
}
read_verilog $netlist
link_design $design
read_sdc $sdc
source $bsp_root/syn/report.tcl
write_synth_report $report $path_count
EOF

# Run it
sta -no_splash -exit "$sta_script" > "$work_dir/synth_report.log" 2>&1 ||
  { tail -20 "$work_dir/synth_report.log"; exit 1; }

# Append the Yosys area summary
if [ -f "$reports_dir/synth_stat.txt" ]; then
  { echo; echo "Yosys cell statistics (top level)"; echo; grep -E "cells|Chip area" "$reports_dir/synth_stat.txt" | tail -4; } >> "$report"
fi
echo "synth_report: wrote $report"
sed -n '1,12p' "$report"
