#!/usr/bin/env bash
# ============================================================================
# pnr.sh
# OpenROAD flow layout of each unit
# ============================================================================

set -euo pipefail

out_dir=$(mkdir -p "${1:-build/pnr}" && cd "${1:-build/pnr}" && pwd)
shift || true
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
cores=${NUM_CORES:-$(nproc)}

if [[ $# -gt 0 ]]; then
  units=("$@")
else
  read -r -a units <<<"${PNR_UNITS:-ofg_rx ofg_msg ofg_acc ofg_trg ofg_mdl ofg_csr}"
fi

flow() {
  make -f "$flow_home/Makefile" \
    DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    OFG_TOP="$1" \
    OFG_PARAMS="${OFG_PARAMS:-}" \
    WORK_HOME="$out_dir/$1" \
    NUM_CORES="$cores" \
    "${@:2}"
}

# ----------------------------------------------------------------------------
# Layout and checks
# ----------------------------------------------------------------------------
failed=0
summary=$out_dir/summary.txt
printf '%-10s %8s %9s %5s %9s %9s %9s %9s\n' unit cells unrouted drc \
  wc_setup wc_hold bc_setup bc_hold >"$summary"

for unit in "${units[@]}"; do
  log=$out_dir/$unit.log
  if ! flow "$unit" finish >"$log" 2>&1; then
    echo "$unit: flow failed, see $log" >&2
    failed=1
    continue
  fi
  flow "$unit" run RUN_SCRIPT="$root/syn/pnr/report.tcl" >"$out_dir/$unit.report" 2>&1

  logs=$out_dir/$unit/logs/asap7/$unit/base
  reports=$out_dir/$unit/reports/asap7/$unit/base
  drc=$(grep -ho 'Number of violations = [0-9]*' "$logs/5_2_route.log" | tail -1 | awk '{ print $NF }')
  cells=$(awk '/ cells$/ { count = $1 } END { print count }' "$reports/synth_stat.txt")
  unrouted=$(awk '/^result unrouted/ { print $3 }' "$out_dir/$unit.report")
  slacks=$(awk '/^result corner WC/ { wc = $5 " " $7 } /^result corner BC/ { bc = $5 " " $7 }
    END { print wc, bc }' "$out_dir/$unit.report")

  read -r wc_setup wc_hold bc_setup bc_hold <<<"$slacks"
  printf '%-10s %8s %9s %5s %9s %9s %9s %9s\n' "$unit" "$cells" "$unrouted" "$drc" \
    "$wc_setup" "$wc_hold" "$bc_setup" "$bc_hold" >>"$summary"

  # every net routed, no router violation, no negative slack at either corner
  if [[ $unrouted != 0 || $drc != 0 || -z $bc_hold ]] ||
    awk -v s="$slacks" 'BEGIN { n = split(s, v, " "); for (i = 1; i <= n; i++) if (v[i] < 0) exit 0; exit 1 }'; then
    failed=1
  fi
done

cat "$summary"
exit "$failed"
