#!/usr/bin/env bash
# Lay out one top on ASAP7
set -euo pipefail

top=${1:?usage: run.sh <top module>}
filelist=${PNR_FILELIST:-rtl/sbp.f}
limit=${PNR_TIME_LIMIT:-7200}
root=$(pwd)
work=$root/${PNR_WORK:-build/pnr}/$top
pnr_dir=$root/syn/pnr
cores=${PNR_CORES:-4}
((cores > 4)) && cores=4

if [[ -z ${FLOW_HOME:-} || ! -f $FLOW_HOME/Makefile ]]; then
  echo "pnr: FLOW_HOME does not point at the OpenROAD flow" >&2
  exit 1
fi

# Stop the caller's make variables from reaching the flow
unset MAKEFLAGS MFLAGS MAKELEVEL

export SBP_TOP=$top
export SBP_PNR_DIR=$pnr_dir
export SBP_ORFS_DIR=$root/syn/orfs
export TMPDIR=/tmp
[[ -z ${TERM:-} || $TERM == dumb ]] && export TERM=xterm

# Set the top's parameters for a layout at reduced size
if [[ -n ${PNR_PARAMS:-} ]]; then
  export VERILOG_TOP_PARAMS=$PNR_PARAMS
fi

rm -rf "$work"
mkdir -p "$work"
git -C "$root" describe --always --dirty >"$work/commit.txt"
echo "${PNR_PARAMS:-}" >"$work/params.txt"

# Lay out a copy of the sources
# The flow runs one make per step, and each make checks the sources again, so
# an edit during a run would restart it from synthesis on other sources.
copy_source() {
  local relative=${1#"$root"/}
  mkdir -p "$(dirname "$work/src/${relative#/}")"
  cp -r "$1" "$work/src/${relative#/}"
  echo "$work/src/${relative#/}"
}
files=$(python3 "$SBP_ORFS_DIR/filelist.py" --files "$filelist")
incdirs=$(python3 "$SBP_ORFS_DIR/filelist.py" --incdirs "$filelist")
SBP_VERILOG_FILES=$(for file in $files; do copy_source "$file"; done)
SBP_INCLUDE_DIRS=$(for dir in $incdirs; do copy_source "$dir"; done)
SBP_VERILOG_FILES=${SBP_VERILOG_FILES//$'\n'/ }
SBP_INCLUDE_DIRS=${SBP_INCLUDE_DIRS//$'\n'/ }
export SBP_VERILOG_FILES SBP_INCLUDE_DIRS
echo "pnr: $top from $filelist on $cores cores, at most ${limit}s a step${PNR_PARAMS:+, parameters $PNR_PARAMS}"

orfs() {
  timeout "$limit" make -C "$FLOW_HOME" --no-print-directory \
    DESIGN_CONFIG="$pnr_dir/config.mk" WORK_HOME="$work" NUM_CORES="$cores" "$@"
}

# Run one step, log it, and stop on failure or time-out
step() {
  local name=$1
  shift
  local started=$SECONDS
  echo "pnr: $top: $name"
  local status=0
  orfs "$@" >"$work/$name.log" 2>&1 || status=$?
  if ((status == 124)); then
    echo "pnr: $top: $name timed out after ${limit}s, see $work/$name.log" >&2
  elif ((status != 0)); then
    tail -n 30 "$work/$name.log" >&2
    echo "pnr: $top: $name failed, see $work/$name.log" >&2
  else
    echo "pnr: $top: $name done in $((SECONDS - started)) s"
  fi
  return $status
}

# Run the flow, then report whatever it reached
status=0
for name in synth floorplan place cts route finish; do
  step $name $name || { status=$?; break; }
done
if ((status == 0)); then
  step report run RUN_SCRIPT="$pnr_dir/report.tcl" RUN_LOG_NAME_STEM=sbp_layout || status=$?
fi
python3 "$pnr_dir/summary.py" "$work" || status=1
exit $status
