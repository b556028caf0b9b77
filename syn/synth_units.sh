#!/usr/bin/env bash
# Usage: syn/synth_units.sh, then syn/summary.sh for the table.
set -uo pipefail

syn_dir=$(cd "$(dirname "$0")" && pwd)
repo_dir=$(dirname "$syn_dir")
status=0

run_unit() {
  "$syn_dir/synth.sh" "$@" || { echo "synth failed: $*" >&2; status=1; }
}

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
netlist_dir=$repo_dir/build/syn/netlists
netlist() { echo "$repo_dir/build/syn/$1/results/ihp-sg13g2/$1_n64/base/1_2_yosys.v"; }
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

exit $status
