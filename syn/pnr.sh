#!/usr/bin/env bash
# usage: syn/pnr.sh NETLIST OUT_DIR [FLOW_TARGETS..]
# The place-and-route program comes from OPENROAD_EXE, and the flow from FLOW_HOME.
set -euo pipefail

: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"
: "${OPENROAD_EXE:?OPENROAD_EXE must name the place-and-route program}"

netlist=$(realpath "$1")
out=$(realpath -m "$2")
shift 2
targets=("${@:-finish}")
syn_dir=$(dirname "$(realpath "$0")")

mkdir -p "$out"
flow=(make -C "$out" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$syn_dir/config.mk" WORK_HOME="$out"
      SYNTH_NETLIST_FILES="$netlist" OPENROAD_EXE="$OPENROAD_EXE")

"${flow[@]}" "${targets[@]}"
"${flow[@]}" run RUN_SCRIPT="$syn_dir/signoff.tcl" RUN_LOG_NAME_STEM=signoff

# every net routed, no router violation, no negative slack at either corner, every port delayed
summary=$(find "$out/reports" -name signoff.txt)
awk '
  $1 == "unrouted_nets" && $2 != 0 { print "unrouted nets: " $2; failed = 1 }
  $1 == "route_drc" && $2 != 0 { print "router violations: " $2; failed = 1 }
  $1 ~ /_slack_/ && $2 + 0 < 0 { print "negative slack: " $1 " " $2; failed = 1 }
  $1 == "ports_without_min_max" && $2 != 0 { print "ports without min and max delay: " $2; failed = 1 }
  END { exit failed }
' "$summary"
