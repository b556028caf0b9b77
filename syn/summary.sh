#!/usr/bin/env bash
# Usage: syn/summary.sh after make synth, or syn/summary.sh layout [run ...] after make pnr.
# The layout table covers the named runs of build/pnr, every run if none is named.
set -euo pipefail

repo_dir=$(cd "$(dirname "$0")/.." && pwd)

# Wall time and peak memory over a run's steps
run_time() {
  local seconds=0 peak_kb=0
  if [[ -f $1/run_time.txt ]]; then
    read -r seconds peak_kb < <(awk '{ total += $1; if ($2 > peak) peak = $2 }
      END { printf "%d %d\n", total, peak }' "$1/run_time.txt")
  fi
  echo "$(echo "$seconds / 60" | bc -l) $(echo "$peak_kb / 1048576" | bc -l)"
}

# LAYOUT
# A run signs off at the 12.5 ns clock with every net routed, no router DRC violation
# and no negative slack at either corner, recovery and removal included. A missing run
# or report fails it.
if [[ ${1:-} == layout ]]; then
  shift
  status=0
  runs=("$@")
  if [[ ${#runs[@]} == 0 ]]; then
    for work_dir in "$repo_dir"/build/pnr/*/; do
      [[ -d $work_dir/reports ]] && runs+=("$(basename "$work_dir")")
    done
  fi
  printf '%-20s %7s %9s %5s %7s %7s %7s %7s %7s %7s %7s %7s %5s %5s %6s %6s %7s %s\n' \
    design cells area_um2 util slow_su slow_ho fast_su fast_ho slow_rec slow_rem \
    fast_rec fast_rem drc open rst_bf rst_fo minutes result
  # A fabric run also holds the run of its box block.
  for run in "${runs[@]}"; do
    work_dir=$repo_dir/build/pnr/$run
    designs=$run
    for block_dir in "$work_dir"/reports/ihp-sg13g2/"${work_dir##*/}"_*/; do
      [[ -d $block_dir ]] && designs+=" $(basename "$block_dir")"
    done
    for name in $designs; do
      summary=$work_dir/reports/ihp-sg13g2/$name/base/layout_summary.txt
      route_log=$work_dir/logs/ihp-sg13g2/$name/base/5_2_route.json
      if [[ ! -f $summary || ! -f $route_log ]]; then
        printf '%-20s no layout summary or routing log\n' "$name"
        status=1
        continue
      fi
      value() { awk -v key="$1" '$1 == key { print $2 }' "$summary"; }
      # Antenna repair routes again, so the last count is the final one.
      drc=$(sed -nE 's/.*"detailedroute__route__drc_errors": *([0-9]+).*/\1/p' "$route_log" |
        tail -n 1)
      read -r minutes _ < <(run_time "$work_dir")

      result=met
      if [[ $(value clock_period_ns) != 12.500 ]]; then
        result=missed
      fi
      for key in slow_setup_wns_ns slow_hold_wns_ns fast_setup_wns_ns fast_hold_wns_ns \
        slow_recovery_wns_ns slow_removal_wns_ns fast_recovery_wns_ns fast_removal_wns_ns; do
        slack=$(value $key)
        if [[ -z $slack ]] || awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
          result=missed
        fi
      done
      if [[ -z $drc || $drc != 0 || $(value unrouted_nets) != 0 ]]; then
        result=missed
      fi
      [[ $result == met ]] || status=1

      printf '%-20s %7s %9s %5s %7s %7s %7s %7s %7s %7s %7s %7s %5s %5s %6s %6s %7.1f %s\n' \
        "$name" "$(value cells)" "$(value area_um2)" "$(value utilization_pct)" \
        "$(value slow_setup_wns_ns)" "$(value slow_hold_wns_ns)" \
        "$(value fast_setup_wns_ns)" "$(value fast_hold_wns_ns)" \
        "$(value slow_recovery_wns_ns)" "$(value slow_removal_wns_ns)" \
        "$(value fast_recovery_wns_ns)" "$(value fast_removal_wns_ns)" \
        "${drc:-none}" "$(value unrouted_nets)" "$(value reset_tree_cells)" \
        "$(value reset_max_fanout)" "$minutes" "$result"
    done
  done
  exit $status
fi

# SYNTHESIS
printf '%-24s %8s %10s %6s %8s %8s %8s %8s %8s %8s %8s %8s %8s %9s\n' design cells area_um2 macros \
  slow_su slow_ho fast_su fast_ho slow_hoc fast_hoc in_reg reg_out minutes peak_gb

for summary in "$repo_dir"/build/syn/*/reports/ihp-sg13g2/*/base/synth_summary.txt; do
  value() { awk -v key="$1" '$1 == key { print $2 }' "$summary"; }
  work_dir=${summary%%/reports/*}
  read -r minutes peak_gb < <(run_time "$work_dir")
  printf '%-24s %8s %10s %6s %8s %8s %8s %8s %8s %8s %8s %8s %8.1f %9.2f\n' "${work_dir##*/}" \
    "$(value cells)" "$(value area_um2)" "$(value macros)" \
    "$(value slow_setup_wns_ns)" "$(value slow_hold_wns_ns)" \
    "$(value fast_setup_wns_ns)" "$(value fast_hold_wns_ns)" \
    "$(value slow_hold_wns_cells_ns)" "$(value fast_hold_wns_cells_ns)" \
    "$(value slow_setup_in_to_reg_ns)" "$(value slow_setup_reg_to_out_ns)" \
    "$minutes" "$peak_gb"
done

# PATHS BETWEEN UNITS IN THE STITCHED BLOCK
# Slack, entry pins, startpoint and endpoint of the worst path into each unit
stitched=$repo_dir/build/syn/uk_min_stitched/reports/ihp-sg13g2/uk_min_n64/base/synth_summary.txt
if [[ -f $stitched ]]; then
  echo
  sed -n 's/^between_units_//p' "$stitched"
fi
