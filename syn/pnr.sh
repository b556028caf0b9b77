#!/usr/bin/env bash
# Usage: syn/pnr.sh, from make pnr. PNR_JOBS runs go side by side (3 by default), each
# with SYNTH_THREADS threads, and each logs to build/pnr/logs.
set -uo pipefail

repo_dir=$(cd "$(dirname "$0")/.." && pwd)
log_dir=$repo_dir/build/pnr/logs
python=${PYTHON:-python3}
jobs=${PNR_JOBS:-3}
mkdir -p "$log_dir"
cd "$repo_dir"

# FABRIC NETLIST
# The fabric is synthesized with the box as a black box first, because the box instances
# of a direct run keep parameters that the block's Liberty view lacks.
fabric_netlist=$repo_dir/build/syn/uk_fabric/results/ihp-sg13g2/uk_fabric_n16/base/1_2_yosys.v
status=0
bash syn/synth.sh UNIT=uk_fabric NUM_PORTS=16 BLACKBOXES=uk_box \
  > "$log_dir/synth_uk_fabric_n16.log" 2>&1 || status=1

# RUNS
# One line per run, the longest first: kind, log name, then the settings of syn/synth.sh.
# Units over 40,000 cells at 64 ports are laid out at 16. The gate-level checks simulate
# the block's netlist at 8 ports and the lockstep block's netlist.
runs="layout uk_fabric_n16 UNIT=uk_fabric NUM_PORTS=16 NETLISTS=$fabric_netlist
layout uk_csr_n64 UNIT=uk_csr
layout uk_lockstep UNIT=uk_lockstep
layout uk_fault_mgr_n16 UNIT=uk_fault_mgr NUM_PORTS=16
layout uk_ni_tx_n64 UNIT=uk_ni_tx
layout uk_part_ctl_n64 UNIT=uk_part_ctl
gates uk_min_n8 UNIT=uk_min NUM_PORTS=8
gates uk_lockstep UNIT=uk_lockstep
layout uk_box_n64 UNIT=uk_box
layout uk_ni_rx_n64 UNIT=uk_ni_rx"

run() {
  local kind=$1 name=$2
  shift 2
  # The final report of the fabric analyses the supply grid of its large die, which
  # needs more than the 10 GB that a run gets by default.
  if [[ $name == uk_fabric_* ]]; then
    export SYNTH_MEMORY_GB=16
  fi
  if [[ $kind == layout ]]; then
    bash syn/synth.sh LAYOUT=1 "$@"
  else
    bash syn/synth.sh GATES=1 "$@" && "$python" syn/gate_sim.py "${name%_n*}"
  fi > "$log_dir/${kind}_$name.log" 2>&1
  local result=$?
  echo "$kind $name: exit status $result"
  return $result
}
export -f run
export log_dir python

if ! echo "$runs" | xargs -P "$jobs" -L 1 bash -c 'run "$@"' run; then
  status=1
fi

# SIGN-OFF
# Every layout of the list must meet (syn/summary.sh), and each gate-level check ends
# with its count.
mapfile -t layouts < <(awk '$1 == "layout" { print $2 }' <<< "$runs")
mapfile -t gate_checks < <(awk '$1 == "gates" { print $2 }' <<< "$runs")
bash syn/summary.sh layout "${layouts[@]}" || status=1
for name in "${gate_checks[@]}"; do
  log=$log_dir/gates_$name.log
  echo "gate-level checks of $name:"
  grep -sE '^(PASS|FAIL)|^[0-9]+ passed, [0-9]+ failed' "$log" || echo "no result"
  grep -sqE '^[0-9]+ passed, 0 failed$' "$log" || status=1
done
exit $status
