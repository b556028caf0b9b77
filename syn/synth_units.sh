#!/usr/bin/env bash
# Usage: syn/synth_units.sh, then syn/summary.sh for the table.
set -uo pipefail

syn_dir=$(cd "$(dirname "$0")" && pwd)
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

# FABRIC WITHOUT ITS BOXES
run_unit UNIT=uk_fabric BLACKBOXES=uk_box

exit $status
