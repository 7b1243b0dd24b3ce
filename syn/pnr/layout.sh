#!/usr/bin/env bash
# One layout of syn/pnr/blocks.list
# Usage: layout.sh NAME WORK_DIR CORES TIME_LIMIT
set -u
name=$1
work=$2
cores=$3
limit=$4
here=$(cd "$(dirname "$0")" && pwd)

# Find the line of the layout
set -- $(awk -v name="$name" '$1 == name {$1 = ""; print}' "$here/blocks.list")
if [ $# -lt 2 ]; then
  echo "$name is not in syn/pnr/blocks.list"
  exit 1
fi
module=$1
build=$2
shift 2

# Take the lock of the large layouts, which need up to 12 GB in detailed routing, so that
# only one of them runs at a time
if [[ " $* " == *" MSL_LARGE=1 "* ]]; then
  exec 9>"$work/large.lock"
  echo "[$(date +%T)] layout of $name waits for the other large layouts"
  flock 9
fi

# Clear an earlier run
echo "[$(date +%T)] layout of $name ($module, $build build) started"
rm -rf "$work"/{logs,reports,results,objects}/asap7/"$module"/"$name"

# Write the shell netlist of a shell line, which the flow takes in place of synthesis
shell=0
shell_args=()
for word in "$@"; do
  case $word in
    MSL_SHELL=1) shell=1 ;;
    MSL_PARAMS=*)
      IFS=, read -ra params <<<"${word#MSL_PARAMS=}"
      for param in "${params[@]}"; do shell_args+=(-G "$param"); done
      ;;
  esac
done
if [ $shell = 1 ] && ! python3 "$here/shell.py" "$module" --build "$build" --out "$work/shells" \
  --name "$name" "${shell_args[@]}"; then
  echo "[$(date +%T)] shell netlist of $name failed"
  exit 1
fi

# Lay out the module, then take the signoff figures
flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work" FLOW_VARIANT="$name"
  NUM_CORES="$cores" MSL_MODULE="$module" MSL_BUILD="$build" "$@")
if MAKEFLAGS= timeout "$limit" "${flow[@]}" >"$work/$name.log" 2>&1 &&
  MAKEFLAGS= timeout "$limit" "${flow[@]}" run RUN_SCRIPT="$here/signoff.tcl" >>"$work/$name.log" 2>&1; then
  echo "[$(date +%T)] layout of $name finished"
else
  echo "[$(date +%T)] layout of $name failed, see $work/$name.log"
  exit 1
fi
