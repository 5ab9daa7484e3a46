#!/usr/bin/env bash
# ============================================================================
# synth.sh
# Hierarchical ASAP7 synthesis and slow-corner timing
# ============================================================================

set -euo pipefail

out_dir=$(mkdir -p "${1:-build/synth}" && cd "${1:-build/synth}" && pwd)
top=${2:-${SYNTH_TOP:-ofg_top}}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
platform=$flow_home/platforms/asap7
python=${PYTHON:-python3}
file_list=$root/rtl/$top.f

if [[ ! -f $file_list ]]; then
  echo "synth.sh: no file list $file_list" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Libraries (slow corner, RVT)
# ----------------------------------------------------------------------------
lib_dir=$platform/lib/NLDM
seq_lib=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
cell_libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$seq_lib"
)
macro_libs=()
for macro in fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 \
  fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64; do
  macro_libs+=("$lib_dir/$macro.lib")
done

# Cells the platform keeps out of synthesis
dont_use=""
for cell in '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'; do
  dont_use+=" -dont_use $cell"
done
liberty_args=""
for lib in "${cell_libs[@]}"; do
  liberty_args+=" -liberty $lib"
done
stat_args=$liberty_args
for lib in "${macro_libs[@]}"; do
  stat_args+=" -liberty $lib"
done

sources=$("$root/syn/file_list.sh" "$top" | tr '\n' ' ')
slang_args="-DSYNTHESIS -I $root/rtl/include --ignore-assertions --keep-hierarchy --top $top"

# Top parameters come in name and value pairs, as OFG_PARAMS in the layout
# config, so a unit can be synthesized at reduced size.
read -r -a top_params <<<"${OFG_PARAMS:-}"
for ((index = 0; index + 1 < ${#top_params[@]}; index += 2)); do
  slang_args+=" -G ${top_params[index]}=${top_params[index + 1]}"
done

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
# The design is elaborated twice. The simulation wrappers give every array
# with its exact size, and the macro wrappers give the netlist to map.
cat >"$out_dir/elab.ys" <<EOF
read_slang $slang_args $sources
hierarchy -top $top
select m:*
write_rtlil -selected $out_dir/arrays.il
select -clear
design -reset
read_liberty -lib ${macro_libs[*]}
read_slang -DOFG_SYN_MACROS $slang_args $sources
hierarchy -check -top $top
write_rtlil $out_dir/elab.il
EOF

TMPDIR=/tmp yosys -q -l "$out_dir/elab.log" -s "$out_dir/elab.ys"

# ----------------------------------------------------------------------------
# Shared modules
# ----------------------------------------------------------------------------
# Instances that elaborate to the same netlist are synthesized once. Large
# shared modules keep their hierarchy, and so do the units of the full design
# for the per-unit figures.
share_args=(--top "$top")
if [[ $top == ofg_top ]]; then
  share_args+=(--keep-units)
fi
"$python" "$root/syn/share_modules.py" "${share_args[@]}" \
  "$out_dir/elab.il" "$out_dir/shared.il" "$out_dir/plan.json"
keep=$("$python" -c 'import json, sys; print(" ".join(json.load(open(sys.argv[1]))["keep"]))' \
  "$out_dir/plan.json")
keep_cmd=""
if [[ -n $keep ]]; then
  keep_cmd="setattr -mod -set keep_hierarchy 1 $keep"
fi

# ----------------------------------------------------------------------------
# Yosys
# ----------------------------------------------------------------------------
cat >"$out_dir/abc.constr" <<EOF
set_driving_cell BUFx2_ASAP7_75t_R
set_load 3.898
EOF

cat >"$out_dir/synth.ys" <<EOF
read_liberty -lib ${cell_libs[*]}
read_rtlil $out_dir/shared.il
hierarchy -check -top $top
$keep_cmd
synth -top $top -flatten -noabc -extra-map $flow_home/platforms/common/lcu_kogge_stone.v
opt -purge
rename -wire
dfflibmap -liberty $seq_lib $dont_use
opt
abc -script $flow_home/scripts/abc_speed.script -D 2560 -constr $out_dir/abc.constr $liberty_args $dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
splitnets -ports $top
opt_clean -purge
tee -q -o $out_dir/stat.json stat -json $stat_args -top $top
tee -q -o $out_dir/stat.txt stat $stat_args -top $top
write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v
EOF

TMPDIR=/tmp yosys -q -l "$out_dir/yosys.log" -s "$out_dir/synth.ys"

# ----------------------------------------------------------------------------
# OpenSTA, slow corner
# ----------------------------------------------------------------------------
cat >"$out_dir/sta.tcl" <<EOF
foreach lib [list ${cell_libs[*]} ${macro_libs[*]}] {
  read_liberty \$lib
}
read_verilog $out_dir/$top.v
link_design $top
read_sdc $root/syn/pnr/constraints.sdc

# The reset fans out to every flop and is buffered only in layout, so recovery,
# removal and paths from the reset are left to make pnr. Its nets also get an
# ideal transition, because the unbuffered fanout gives them a slew of tens of
# nanoseconds that a gate taking the reset as data passes on to its output.
set sta_recovery_removal_checks_enabled 0
set reset_sources [concat [get_ports rst_n] [get_cells -quiet u_rst_sync/*]]
set_false_path -from \$reset_sources
set_input_transition 0 [get_ports rst_n]
set reset_drivers [get_pins -quiet -of_objects [get_cells -quiet u_rst_sync/*] -filter "direction == output"]
if {[llength \$reset_drivers] > 0} {
  set_assigned_transition 0 \$reset_drivers
}

report_checks -path_delay max -group_path_count 10 -fields {fanout slew cap} -digits 1
report_checks -path_delay min -group_path_count 3 -digits 1
report_tns -digits 1
report_wns -digits 1
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1

# Constraints as OpenSTA read them, then the per-unit slack. The inside
# figures need every path across a unit boundary made false, so they come last.
source $root/syn/synth_units.tcl
write_ports $out_dir/ports.tsv
write_sdc -no_timestamp $out_dir/constraints_used.sdc
write_unit_rows $out_dir/units.tsv $top
exit
EOF

sta -no_init -exit "$out_dir/sta.tcl" >"$out_dir/timing.rpt" 2>&1 || {
  tail -20 "$out_dir/timing.rpt" >&2
  exit 1
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
"$python" "$root/syn/synth_report.py" "$out_dir" "$top" | tee "$out_dir/report.txt"
