#!/usr/bin/env bash
# Usage: syn/synth_units.sh [block], then syn/summary.sh for the table.
set -uo pipefail

syn_dir=$(cd "$(dirname "$0")" && pwd)
repo_dir=$(dirname "$syn_dir")
status=0

run_unit() {
  "$syn_dir/synth.sh" "$@" || { echo "synth failed: $*" >&2; status=1; }
}
netlist_dir=$repo_dir/build/syn/netlists
netlist() { echo "$repo_dir/build/syn/$1/results/ihp-sg13g2/$1_n64/base/1_2_yosys.v"; }

# With the argument block, only the stitched block is timed again.
if [[ ${1:-} != block ]]; then
  # BOXES, ONE PER STAGE
  for stage in 0 1 2 3 4 5 6; do
    run_unit UNIT=uk_box STAGE=$stage
  done

  # NETWORK INTERFACES AND CONTROL
  for unit in uk_ni_tx uk_ni_rx uk_fault_mgr uk_part_ctl uk_csr; do
    run_unit UNIT=$unit
  done

  # TOP-LEVEL GLUE
  run_unit UNIT=uk_min "BLACKBOXES=uk_ni_tx uk_ni_rx uk_fabric uk_fault_mgr uk_part_ctl uk_csr"

  # FABRIC WITHOUT ITS BOXES
  run_unit UNIT=uk_fabric BLACKBOXES=uk_box

  # FABRIC WITH ITS BOXES
  # OpenROAD cannot time a black box, so the fabric is timed again with the box
  # netlists filled in. Each stage's flat box netlist is renamed for its stage. Its
  # stage_i port is not used inside, so the constant that the fabric ties to it is ignored.
  mkdir -p "$netlist_dir"

  sed -E 's/^  uk_box \\g_stage\[([0-9])\]/  uk_box_stage\1 \\g_stage[\1]/' \
    "$(netlist uk_fabric)" > "$netlist_dir/uk_fabric.v"
  fabric_netlists=$netlist_dir/uk_fabric.v
  for stage in 0 1 2 3 4 5 6; do
    sed "s/\buk_box_fixed_stage\b/uk_box_stage$stage/g" "$(netlist uk_box_stage$stage)" \
      > "$netlist_dir/uk_box_stage$stage.v"
    fabric_netlists+=" $netlist_dir/uk_box_stage$stage.v"
  done
  run_unit UNIT=uk_fabric NETLISTS="$fabric_netlists"
fi

# WHOLE BLOCK
# The glue netlist, every unit netlist and the fabric with its boxes are read as one
# hierarchical netlist of the block and timed at both corners in OpenSTA. The report
# lands where syn/summary.sh finds it.
block_dir=$repo_dir/build/syn/uk_min_stitched
reports_dir=$block_dir/reports/ihp-sg13g2/uk_min_n64/base
mkdir -p "$reports_dir"
rm -f "$reports_dir"/synth_* "$block_dir/run_time.txt"

block_netlists="$(netlist uk_min) $netlist_dir/uk_fabric.v"
for unit in uk_ni_tx uk_ni_rx uk_fault_mgr uk_part_ctl uk_csr; do
  block_netlists+=" $(netlist $unit)"
done
for stage in 0 1 2 3 4 5 6; do
  block_netlists+=" $netlist_dir/uk_box_stage$stage.v"
done

# Module names must not repeat across the netlists.
repeated=$(sed -n 's/^module \([^ (]*\).*/\1/p' $block_netlists | sort | uniq -d)
if [[ -n $repeated ]]; then
  echo "modules defined twice: $repeated" >&2
  exit 1
fi

flow_value() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$syn_dir/config.mk" "print-$1" |
    sed -n "s/^$1: //p"
}
(
  cd "$block_dir"
  ulimit -v $((${BLOCK_MEMORY_GB:-16} * 1024 * 1024))
  DESIGN_NAME=uk_min NUM_PORTS=64 THREADS=${SYNTH_THREADS:-3} \
    SLOW_LIBS=$(flow_value SLOW_LIB_FILES) FAST_LIBS=$(flow_value FAST_LIB_FILES) \
    SDC_FILE=$syn_dir/uk_min.sdc BLOCK_NETLISTS=$block_netlists REPORTS_DIR=$reports_dir \
    command time -o run_time.txt -f '%e %M' sta -no_init -exit "$syn_dir/block_timing.tcl" \
    > "$reports_dir/synth_block.log" 2>&1
) || { echo "timing of the stitched block failed, see $reports_dir/synth_block.log" >&2; status=1; }

exit $status
