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

# ----------------------------------------------------------------------------
# Per-unit floorplan, clock tree and repair
# ----------------------------------------------------------------------------
# ofg_fsb had 5,431 pins and 56 register files whose pins face 4 um channels
# at 40%, and global routing did not converge. At 22% the 56 macros with their
# halos take 47,400 um2 of an 82,800 um2 core, and those pins filled 45% of the
# edge slots instead of 60%. The unit now has 4,865 pins.
#
# ofg_ist has 156 register files of 43,800 um2 beside 7,700 um2 of cells. At
# 40% the macro placer spent 36 minutes, raised its utilization to 80% and left
# 4 um gaps between macros, where detailed placement could not legalize tie
# cells and buffers. At 30% the stacks of ofg_ist_macros.tcl leave channels of
# 23.3 um, 11.7 um for each of the two pin edges that face one.
#
# ofg_cmp needs 1.8 times the global-route wire of ofg_trg for the same cells.
# At 40% the first pass of detailed routing left 19,834 violations, 9,498 of
# them M2 end-of-line keepouts at cell pins, so its core gets a third more area.
declare -A core_utilization=(
  [ofg_fsb]=22
  [ofg_ist]=30
  [ofg_cmp]=30
)

# At the default density of 0.60 the cells of ofg_cmp left 17% of the core
# empty. At 0.40 they cover all of it with 8.7 instead of 11.6 pins per um2.
declare -A place_density=(
  [ofg_cmp]=0.40
)

# Each register file has about 210 pins on one 33.6 um edge. A 6 um halo leaves
# 12 um between columns with 8 um of cell rows beside the pins, so tie cells
# and drivers sit at the macro, and the 4 um halo gives 8 um row gaps for the
# horizontal routes that only M6 can carry over a macro.
declare -A macro_halo=(
  [ofg_fsb]="6 4"
)

# ofg_ist places every register file itself, in stacks that put each map
# tile column, the quantizer tables and every sixteen slot-state rows on one
# channel, with the pin edges of both stacks facing it. No macro is left to the
# macro placer, so it is skipped and MACRO_PLACE_HALO has no effect.
declare -A macro_placement=(
  [ofg_ist]="$root/syn/pnr/ofg_ist_macros.tcl"
)

# A macro clock pin loads 25 fF. The default clusters of four pins within
# 67 um gave leaf wires of up to 170 ps at the fast corner and macro clocks
# up to 180 ps after the flops that drive their address pins. One macro per
# cluster keeps each leaf wire to a few microns.
#
# ofg_msg has ten of the same register files, which the macro placer packs in
# rows 4 um apart, so it gets the same clusters.
#
# Nearly all flops of ofg_fsb lie in the lower 125 um of the die, and a few
# dozen stand at their pins on the other edges. Each split of the register
# tree gives a branch at most 60% of the sinks by default, so those few joined
# a branch point among the others and hung on leaf wires of up to 210 um, which
# clocked them up to 160 ps after the reference flop of the port delays. A ratio
# of 0.97 lets one branch of the tree run out to them.
#
# In the layout of ofg_rx on commit 34785f2, detailed placement after CTS
# found no legal site for one dummy load that CTS had added to balance the
# tree, and the flow stopped, so ofg_rx gets no dummy loads.
declare -A cts_args=(
  [ofg_fsb]="-sink_clustering_enable -repair_clock_nets -macro_clustering_size 2 -macro_clustering_max_diameter 10 -clustering_unbalance_ratio 0.97"
  [ofg_msg]="-sink_clustering_enable -repair_clock_nets -macro_clustering_size 2 -macro_clustering_max_diameter 10"
  [ofg_rx]="-sink_clustering_enable -repair_clock_nets -dont_use_dummy_load"
)

# The ofg_fsb ports from acc_fsb_dec_* to fsb_trg_* pass through logic and no
# register. Their wires to pins spread over the die took 334 ps of the
# 1,027 ps path that missed setup, so the pins share one place.
declare -A io_constraints=(
  [ofg_fsb]="$root/syn/pnr/ofg_fsb_io.tcl"
)

# In the layout of ofg_fsb on commit 34785f2 the registers of outputs with
# 200 and 240 ps budgets sat in the context logic 80 to 100 um from their
# pins. Routed wire to the pins took up to 168 ps, and fsb_mdl_release_valid
# and fsb_log_epoch missed setup by 131 and 52 ps. Repair sizes and buffers
# but never moves a cell, so these register chains are moved next to their
# pins before legalization. In the layout of ofg_ist on commit 034a953 the
# register of ist_fsb_map_enable stood in the middle of the die, 200 um from
# its pin, and missed by 109 ps, so ofg_ist takes the same step.
declare -A pre_detail_place=(
  [ofg_fsb]="$root/syn/pnr/output_chains.tcl"
  [ofg_ist]="$root/syn/pnr/output_chains.tcl"
)

# ofg_fsb wired 96 input bits straight to output ports, which ended each hold
# repair call early (see the script). The unit has no such wire now, and the
# repeated calls are kept until a layout shows one call is enough. They stop
# at the first call that adds no cell.
#
# ofg_msg wires mdl_msg_bank and mdl_msg_epoch, 17 bits, straight to its
# msg_fsb_alloc_* outputs, which ends its hold repair calls in the same way.
declare -A post_cts=(
  [ofg_fsb]="$root/syn/pnr/hold_passes.tcl"
  [ofg_msg]="$root/syn/pnr/hold_passes.tcl"
)

# ofg_trg writes fsb_trg_* from its input ports straight into its table
# register file, whose clock pin sits behind the delay buffers of the macro
# tree. Detailed routing of that clock net took about 22 ps from these paths
# after global-route repair had met the 20 ps margin, and the fast corner
# missed hold by 1.8 ps, so ofg_trg is repaired with a 40 ps margin.
declare -A hold_margin=(
  [ofg_trg]=40
)

# Routed paths to ist_fsb_map_enable (commit 8822073), msg_fsb_ann_feat
# (commit e50b64d) and the log outputs of ofg_fsb (commit e6c2082) missed
# setup by 2, 12 and 3 ps. Repair stops at zero slack, so
# these units get a 20 ps margin for the wires of detailed routing, as hold
# has everywhere.
declare -A setup_margin=(
  [ofg_fsb]=20
  [ofg_ist]=20
  [ofg_msg]=20
)

# Global routing fills each layer to about 45% of its derated capacity. M2 and
# M3 of ofg_cmp are derated to 50% and 40%, which cuts their demand per um2 by
# 27% and 15% and moves it to M4 and M5.
declare -A global_route_layers=(
  [ofg_cmp]="$root/syn/pnr/ofg_cmp_fastroute.tcl"
)

# With its output registers at the pins, global routing of ofg_fsb left one
# M6 edge at 7 tracks against 6 after 30 congestion iterations and stopped
# the flow. It gets more iterations and hands what overflow is left to
# detailed routing, whose DRC count still decides the result.
declare -A global_route_args=(
  [ofg_fsb]="-congestion_iterations 50 -congestion_report_iter_step 5 -verbose -allow_congestion"
)

flow() {
  local params=${reduced[$1]:-}
  local settings=()
  if [[ -n ${core_utilization[$1]:-} ]]; then
    settings+=("CORE_UTILIZATION=${core_utilization[$1]}")
  fi
  if [[ -n ${place_density[$1]:-} ]]; then
    settings+=("PLACE_DENSITY=${place_density[$1]}")
  fi
  if [[ -n ${macro_halo[$1]:-} ]]; then
    settings+=("MACRO_PLACE_HALO=${macro_halo[$1]}")
  fi
  if [[ -n ${macro_placement[$1]:-} ]]; then
    settings+=("MACRO_PLACEMENT_TCL=${macro_placement[$1]}")
  fi
  if [[ -n ${cts_args[$1]:-} ]]; then
    settings+=("CTS_ARGS=${cts_args[$1]}")
  fi
  if [[ -n ${io_constraints[$1]:-} ]]; then
    settings+=("IO_CONSTRAINTS=${io_constraints[$1]}")
  fi
  if [[ -n ${pre_detail_place[$1]:-} ]]; then
    settings+=("PRE_DETAIL_PLACE_TCL=${pre_detail_place[$1]}")
  fi
  if [[ -n ${post_cts[$1]:-} ]]; then
    settings+=("POST_CTS_TCL=${post_cts[$1]}")
  fi
  if [[ -n ${hold_margin[$1]:-} ]]; then
    settings+=("HOLD_SLACK_MARGIN=${hold_margin[$1]}")
  fi
  if [[ -n ${setup_margin[$1]:-} ]]; then
    settings+=("SETUP_SLACK_MARGIN=${setup_margin[$1]}")
  fi
  if [[ -n ${global_route_layers[$1]:-} ]]; then
    settings+=("FASTROUTE_TCL=${global_route_layers[$1]}")
  fi
  if [[ -n ${global_route_args[$1]:-} ]]; then
    settings+=("GLOBAL_ROUTE_ARGS=${global_route_args[$1]}")
  fi
  make -f "$flow_home/Makefile" \
    DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    OFG_TOP="$1" \
    OFG_PARAMS="${OFG_PARAMS-$params}" \
    WORK_HOME="$out_dir/$1" \
    NUM_CORES="$cores" \
    "${settings[@]}" \
    "${@:2}"
}

# ----------------------------------------------------------------------------
# Layout and checks
# ----------------------------------------------------------------------------
# PNR_RETIME=1 lays nothing out and times each finished layout in out_dir
# against the current SDC and port budgets.
retime=()
if [[ ${PNR_RETIME:-0} == 1 ]]; then
  retime=("OFG_RETIME_SDC=$root/syn/pnr/constraints.sdc")
fi

failed=0
for unit in "${units[@]}"; do
  log=$out_dir/$unit.log
  if [[ ${#retime[@]} -eq 0 ]] && ! flow "$unit" finish >"$log" 2>&1; then
    echo "$unit: flow failed, see $log" >&2
    failed=1
    continue
  fi
  if ! flow "$unit" run RUN_SCRIPT="$root/syn/pnr/report.tcl" "${retime[@]}" \
    >"$out_dir/$unit.report" 2>&1; then
    echo "$unit: report failed, see $out_dir/$unit.report" >&2
    failed=1
  fi
done

# every net routed, no router violation, no negative slack at either corner
"$python" "$root/syn/pnr/summary.py" "$out_dir" "${units[@]}" | tee "$out_dir/summary.txt" ||
  failed=1

exit "$failed"
