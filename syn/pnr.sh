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
python=${PYTHON:-python3}

if [[ $# -gt 0 ]]; then
  units=("$@")
else
  read -r -a units <<<"${PNR_UNITS:-ofg_rx ofg_msg ofg_ist ofg_fsb ofg_cmp ofg_acc ofg_trg ofg_log ofg_mdl ofg_csr}"
fi

# Units past 40,000 cells are laid out at reduced sizes. OFG_PARAMS, when set,
# even to nothing, applies to every unit named instead.
declare -A reduced=(
  [ofg_msg]="LANDINGS 1 TYPES 2"
  [ofg_cmp]="GROUPS 1 LANES 4"
)

flow() {
  local params=${reduced[$1]:-}
  make -f "$flow_home/Makefile" \
    DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    OFG_TOP="$1" \
    OFG_PARAMS="${OFG_PARAMS-$params}" \
    WORK_HOME="$out_dir/$1" \
    NUM_CORES="$cores" \
    "${@:2}"
}

# ----------------------------------------------------------------------------
# Layout and checks
# ----------------------------------------------------------------------------
failed=0
for unit in "${units[@]}"; do
  log=$out_dir/$unit.log
  if ! flow "$unit" finish >"$log" 2>&1; then
    echo "$unit: flow failed, see $log" >&2
    failed=1
    continue
  fi
  if ! flow "$unit" run RUN_SCRIPT="$root/syn/pnr/report.tcl" >"$out_dir/$unit.report" 2>&1; then
    echo "$unit: report failed, see $out_dir/$unit.report" >&2
    failed=1
  fi
done

# every net routed, no router violation, no negative slack at either corner
"$python" "$root/syn/pnr/summary.py" "$out_dir" "${units[@]}" | tee "$out_dir/summary.txt" ||
  failed=1

exit "$failed"
