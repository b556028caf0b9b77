#!/usr/bin/env bash
# Usage: syn/summary.sh, after syn/synth.sh or syn/synth_units.sh.
set -euo pipefail

repo_dir=$(cd "$(dirname "$0")/.." && pwd)

printf '%-24s %8s %10s %6s %8s %8s %8s %8s %8s %8s %8s %8s %8s %9s\n' design cells area_um2 macros \
  slow_su slow_ho fast_su fast_ho slow_hoc fast_hoc in_reg reg_out minutes peak_gb

for summary in "$repo_dir"/build/syn/*/reports/ihp-sg13g2/*/base/synth_summary.txt; do
  value() { awk -v key="$1" '$1 == key { print $2 }' "$summary"; }

  # Wall time and peak memory over the run's steps
  run_time=${summary%%/reports/*}/run_time.txt
  seconds=0
  peak_kb=0
  if [[ -f $run_time ]]; then
    read -r seconds peak_kb < <(awk '{ total += $1; if ($2 > peak) peak = $2 }
      END { printf "%d %d\n", total, peak }' "$run_time")
  fi

  work_dir=${summary%%/reports/*}
  printf '%-24s %8s %10s %6s %8s %8s %8s %8s %8s %8s %8s %8s %8.1f %9.2f\n' "${work_dir##*/}" \
    "$(value cells)" "$(value area_um2)" "$(value macros)" \
    "$(value slow_setup_wns_ns)" "$(value slow_hold_wns_ns)" \
    "$(value fast_setup_wns_ns)" "$(value fast_hold_wns_ns)" \
    "$(value slow_hold_wns_cells_ns)" "$(value fast_hold_wns_cells_ns)" \
    "$(value slow_setup_in_to_reg_ns)" "$(value slow_setup_reg_to_out_ns)" \
    "$(echo "$seconds / 60" | bc -l)" "$(echo "$peak_kb / 1048576" | bc -l)"
done
