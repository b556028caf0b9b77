#!/usr/bin/env bash
# Usage: syn/synth.sh [VARIABLE=value ...], for example UNIT=uk_box STAGE=3.
# With LAYOUT=1 the whole flow runs, in build/pnr, and the routed design is timed.
# With GATES=1 the run stops at the Yosys netlist, in build/gates, for gate-level tests.
set -euo pipefail

repo_dir=$(cd "$(dirname "$0")/.." && pwd)
threads=${SYNTH_THREADS:-3}
memory_limit_gb=${SYNTH_MEMORY_GB:-10}

unit=uk_min
stage=
variant=
blackboxes=
layout=
gates=
num_ports=64
for setting in "$@"; do
  case $setting in
    UNIT=*) unit=${setting#UNIT=} ;;
    STAGE=*) stage=${setting#STAGE=} ;;
    NETLISTS=*) variant=_netlists ;;
    BLACKBOXES=*) blackboxes=${setting#BLACKBOXES=} ;;
    LAYOUT=*) layout=${setting#LAYOUT=} ;;
    GATES=*) gates=${setting#GATES=} ;;
    NUM_PORTS=*) num_ports=${setting#NUM_PORTS=} ;;
  esac
done

# The lockstep block has no port count.
size=_n$num_ports
if [[ $unit == uk_lockstep ]]; then
  size=
fi
if [[ -n $layout ]]; then
  work_dir=$repo_dir/build/pnr/$unit${stage:+_stage$stage}$size
elif [[ -n $gates ]]; then
  work_dir=$repo_dir/build/gates/$unit$size
else
  work_dir=$repo_dir/build/syn/$unit${stage:+_stage$stage}$variant
fi
mkdir -p "$work_dir"
cd "$work_dir"

# The lockstep block has a flow configuration of its own.
config=$repo_dir/syn/config.mk
if [[ $unit == uk_lockstep ]]; then
  config=$repo_dir/syn/lockstep/config.mk
fi

# Yosys's abc hangs on a long TMPDIR with a dumb terminal.
export TMPDIR=/tmp

# Every tool of the run shares one address-space limit, so a run that would
# need more than the limit stops with an allocation error instead.
ulimit -v $((memory_limit_gb * 1024 * 1024))

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config"
  WORK_HOME="$work_dir" NUM_CORES="$threads" "$@")

# Wall time and peak memory of each step, for the summary
timed=(command time --append -o "$work_dir/run_time.txt" -f '%e %M')
rm -f "$work_dir/run_time.txt"

# OpenROAD cannot load a black box, so such a run stops at the Yosys netlist.
if [[ -n $blackboxes || -n $gates ]]; then
  results_dir=$("${flow[@]}" -s print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
  "${timed[@]}" "${flow[@]}" "$results_dir/1_2_yosys.v"
  exit 0
fi

# The whole flow is one make call. A run from NETLISTS has no canonicalized netlist, so
# make takes its synthesis as out of date in every call, and a call per step would
# repeat every earlier step.
if [[ -n $layout ]]; then
  # The box block of a fabric run is hardened first, and its abstract is rewritten so that
  # the fabric can route over it (syn/box_abstract.tcl). The flow then keeps that abstract.
  if [[ $unit == uk_fabric ]]; then
    box_run=(DESIGN_CONFIG="$repo_dir/syn/block.mk" DESIGN_NAME=uk_box
      DESIGN_NICKNAME="${unit}_n${num_ports}_uk_box")
    "${timed[@]}" "${flow[@]}" build_macros
    "${timed[@]}" "${flow[@]}" "${box_run[@]}" run RUN_SCRIPT="$repo_dir/syn/box_abstract.tcl" \
      RUN_LOG_NAME_STEM=6_box_abstract
  fi
  "${timed[@]}" "${flow[@]}" finish
  "${timed[@]}" "${flow[@]}" run RUN_SCRIPT="$repo_dir/syn/timing.tcl" RUN_LOG_NAME_STEM=6_timing

  # The box block of a fabric run is timed the same way, as the flow builds it.
  if [[ $unit == uk_fabric ]]; then
    "${timed[@]}" "${flow[@]}" "${box_run[@]}" run RUN_SCRIPT="$repo_dir/syn/timing.tcl" \
      RUN_LOG_NAME_STEM=6_timing
  fi
  exit 0
fi

"${timed[@]}" "${flow[@]}" synth
"${timed[@]}" "${flow[@]}" run RUN_SCRIPT="$repo_dir/syn/timing.tcl" RUN_LOG_NAME_STEM=1_3_timing
