#!/usr/bin/env python3
# ============================================================================
# run_gls.py
# Gate-level reset checks and top-level smoke test
# ============================================================================

import argparse
import os
import re
import resource
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELL_MODELS = sorted((FLOW_HOME / "platforms/asap7/verilog/stdcell").glob("asap7sc7p5t_*.v"))
MACRO_MODELS = sorted((ROOT / "rtl/common/macros").glob("*.v"))
LIB_DIR = FLOW_HOME / "platforms/asap7/lib/NLDM"
CELL_LIBS = [
    "asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib",
]
MACRO_LIBS = ["fakeram7_128x64.lib", "fakeregfile_128x64.lib"]

CLOCK_HALF_NS = 1.28
RESET_CYCLES = 16
# Long enough for the 4,096-cycle memory walk of ofg_ist after reset.
CHECK_CYCLES = 5000
SMOKE_TIMEOUT = 7200

# Verilation of 330,000 cells is the memory peak of the run, so the smoke model
# is built on fewer threads than the RTL builds.
VERILATE_JOBS = 1
BUILD_JOBS = 2

# ============================================================================
# Control outputs per unit
# ============================================================================
CONTROL_OUTPUTS = {
    "ofg_rx": [
        "rx_msg_valid", "rx_busy", "rx_csr_event",
    ],
    "ofg_msg": [
        "msg_rx_ready", "msg_mdl_start", "msg_fsb_alloc_valid", "msg_fsb_ann_open",
        "msg_fsb_ann_rx", "msg_fsb_land_valid", "msg_fsb_end_valid", "msg_fsb_eof_valid",
        "msg_ist_start_valid", "msg_ist_key_valid", "msg_ist_price_valid",
        "msg_ist_size_valid", "msg_ist_end_valid", "msg_pw_ready", "msg_csr_event",
    ],
    "ofg_ist": [
        "ist_msg_ready", "ist_fsb_ann_valid", "ist_fsb_land_valid", "ist_fsb_map_valid",
        "ist_fsb_done_valid", "ist_csr_cmd_ready", "ist_csr_sts_valid", "ist_pw_ready",
    ],
    "ofg_fsb": [
        "fsb_msg_alloc_ready", "fsb_msg_ann_ready", "fsb_msg_eof_ready", "fsb_ist_ann_ready",
        "fsb_mdl_cny_alloc_ready", "fsb_mdl_cny_ann_taken", "fsb_mdl_cny_done_valid",
        "fsb_cmp_push_valid", "fsb_ctx_alloc_valid", "fsb_acc_abort_valid", "fsb_trg_valid",
        "fsb_log_valid", "fsb_mdl_release_valid", "fsb_pw_ready",
    ],
    "ofg_cmp": [
        "cmp_fsb_ready", "cmp_fsb_busy", "cmp_acc_slot_valid", "cmp_acc_exit_valid",
        "cmp_pw_ready",
    ],
    "ofg_acc": [
        "acc_fsb_dec_valid", "acc_fsb_score_valid", "acc_fsb_busy", "acc_pw_ready",
    ],
    "ofg_trg": [
        "trg_csr_cmd_ready", "trg_csr_sts_valid", "trg_csr_event", "m_axis_tvalid",
    ],
    "ofg_mdl": [
        "mdl_csr_cmd_ready", "mdl_csr_sts_valid", "mdl_msg_bank_valid",
        "mdl_fsb_cny_alloc_valid", "mdl_fsb_cny_ann_valid", "mdl_fsb_cny_land_valid",
        "mdl_fsb_cny_end_valid", "mdl_pw_valid", "mdl_cfg_shape", "mdl_cfg_early",
        "m_axi_arvalid", "m_axi_rready",
    ],
    "ofg_csr": [
        "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready",
        "s_axil_rvalid", "irq", "cfg_vlan_untagged", "cfg_vlan_tagged", "cfg_vlan_match",
        "cfg_group_en", "csr_mdl_cmd_valid", "csr_ist_cmd_valid", "csr_trg_cmd_valid",
        "csr_mdl_sts_ready", "csr_ist_sts_ready", "csr_trg_sts_ready", "csr_trg_halt",
        "csr_log_enable", "csr_log_size_write",
    ],
    "ofg_log": [
        "log_csr_busy", "log_csr_full", "log_csr_event", "log_csr_written",
        "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready",
    ],
}

# ofg_cmp at full size is 2.4 million cells, so its reset check runs on two
# groups of eight lanes.
REDUCED_PARAMS = {"ofg_cmp": "GROUPS 2 LANES 8"}

# Inputs that idle away from zero
IDLE_INPUTS = {
    "xgmii_rxd": "64'h0707070707070707",
    "xgmii_rxc": "8'hff",
}


# ============================================================================
# Netlist handling
# ============================================================================
def netlist_ports(text, top):
    """Ports of the netlist top in declaration order, as (direction, name, width, split)."""
    body = re.search(rf"^module {re.escape(top)}\s*\(.*?^endmodule", text, re.M | re.S)
    if body is None:
        raise RuntimeError(f"module {top} not in netlist")
    ports = {}
    pattern = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):0\]\s*)?\\?([A-Za-z_]\w*)"
                         r"(?:\[(\d+)\])?\s*;", re.M)
    for match in pattern.finditer(body.group(0)):
        direction, high, name, bit = match.groups()
        if bit is not None:
            width = max(int(bit) + 1, ports.get(name, (direction, 0, True))[1])
        else:
            width = int(high) + 1 if high is not None else 0
        ports[name] = (direction, width, bit is not None)
    return [(direction, name, width, split) for name, (direction, width, split) in ports.items()]


def rename_modules(text, top):
    """Netlist with its top renamed <top>_netlist and kept modules given the top as prefix."""
    names = re.findall(r"^module (\\\S+|\w+)\s*\(", text, re.M)
    for name in sorted(names, key=len, reverse=True):
        if name == top:
            new = f"{top}_netlist"
        elif name.startswith("\\"):
            new = f"\\{top}__{name[1:]}"
        else:
            new = f"{top}__{name}"
        text = re.sub(rf"^(module |  ){re.escape(name)}(?=[\s(])",
                      lambda match, new=new: match.group(1) + new, text, flags=re.M)
    return text


def declaration(direction, name, width, kind="wire"):
    vector = f"[{width - 1}:0] " if width else ""
    return f"{direction} {kind} {vector}{name}"


def write_wrapper(path, top, ports):
    """Module <top> with the RTL's vector ports around the bit-split netlist."""
    lines = [f"module {top} ("]
    lines.append(",\n".join(f"    {declaration(d, n, w)}" for d, n, w, _s in ports))
    lines.append(");\n")
    lines.append(f"  {top}_netlist u_netlist (")
    connections = []
    for _direction, name, width, split in ports:
        if split:
            connections += [f"      .\\{name}[{bit}] ({name}[{bit}])" for bit in range(width)]
        else:
            connections.append(f"      .{name}({name})")
    lines.append(",\n".join(connections))
    lines.append("  );\n\nendmodule")
    path.write_text("\n".join(lines) + "\n")


def write_reset_bench(path, top, ports, watched):
    """Bench that holds reset from time zero, releases it and reports X on watched outputs."""
    lines = ["`timescale 1ns / 1ps", "", "module ofg_gls_reset;", ""]
    for direction, name, width, _split in ports:
        if name == "clk":
            lines.append("  reg clk = 1'b0;")
        elif name == "rst_n":
            lines.append("  reg rst_n = 1'b0;")
        elif direction == "input":
            value = IDLE_INPUTS.get(name, "0")
            lines.append(f"  {declaration('', name, width, 'reg').strip()} = {value};")
        else:
            lines.append(f"  {declaration('', name, width).strip()};")
    lines += ["", f"  reg [{len(watched) - 1}:0] seen = 0;", "  integer cycle;", ""]
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"      .{name}({name})" for _d, name, _w, _s in ports))
    lines += ["  );", "", f"  always #{CLOCK_HALF_NS} clk = ~clk;", ""]
    lines += ["  initial begin", f"    repeat ({RESET_CYCLES}) @(posedge clk);",
              "    @(negedge clk) rst_n = 1'b1;",
              f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin",
              "      @(negedge clk);"]
    for index, name in enumerate(watched):
        lines.append(f"      if (!seen[{index}] && ((^{name}) === 1'bx)) begin")
        lines.append(f"        seen[{index}] = 1'b1;")
        lines.append(f"        $display(\"X %0d {name} %b\", cycle, {name});")
        lines.append("      end")
    lines += ["    end", "    $display(\"RESULT %s\", (|seen) ? \"FAIL\" : \"PASS\");",
              "    $finish;", "  end", "", "endmodule"]
    path.write_text("\n".join(lines) + "\n")


def prepare_netlist(unit, out_dir, reuse):
    """Synthesize the unit (unless reused), then write the renamed netlist and its wrapper."""
    netlist = out_dir / f"{unit}.v"
    if not (reuse and netlist.exists()):
        # The netlist is written before the timing and array reports, so a
        # report that fails its own checks does not stop the simulation.
        netlist.unlink(missing_ok=True)
        env = dict(os.environ, OFG_PARAMS=REDUCED_PARAMS.get(unit, ""))
        log_path = out_dir.parent / f"syn-{unit}.log"
        with open(log_path, "w") as log:
            subprocess.run(["bash", str(ROOT / "syn/synth.sh"), str(out_dir), unit], env=env,
                           stdout=log, stderr=subprocess.STDOUT)
        if not netlist.exists():
            raise RuntimeError(f"synthesis wrote no netlist, see {log_path}")
    text = netlist.read_text()
    ports = netlist_ports(text, unit)
    renamed = out_dir / f"{unit}_netlist.v"
    renamed.write_text(rename_modules(text, unit))
    wrapper = out_dir / f"{unit}_wrap.v"
    write_wrapper(wrapper, unit, ports)
    return ports, [wrapper, renamed]


# ============================================================================
# Reset check per unit
# ============================================================================
def reset_check(unit, build, reuse):
    out_dir = build / f"syn-{unit}"
    out_dir.mkdir(parents=True, exist_ok=True)
    try:
        ports, sources = prepare_netlist(unit, out_dir, reuse)
    except (RuntimeError, OSError) as error:
        return False, f"no netlist: {error}"

    names = {name for direction, name, _w, _s in ports if direction == "output"}
    missing = [name for name in CONTROL_OUTPUTS[unit] if name not in names]
    if missing:
        return False, "not an output of the netlist: " + " ".join(missing)

    bench = out_dir / "reset_bench.v"
    write_reset_bench(bench, unit, ports, CONTROL_OUTPUTS[unit])
    image = out_dir / "reset.vvp"
    compile_log = out_dir / "reset_compile.log"
    with open(compile_log, "w") as log:
        built = subprocess.run(["iverilog", "-g2005", "-o", str(image), "-s", "ofg_gls_reset",
                                str(bench)] + [str(s) for s in sources]
                               + [str(m) for m in CELL_MODELS + MACRO_MODELS],
                               stdout=log, stderr=subprocess.STDOUT)
    if built.returncode != 0:
        return False, f"iverilog failed, see {compile_log}"
    run = subprocess.run(["vvp", "-n", str(image)], stdout=subprocess.PIPE,
                         stderr=subprocess.STDOUT, text=True)
    (out_dir / "reset.log").write_text(run.stdout)
    unknown = [line[2:] for line in run.stdout.splitlines() if line.startswith("X ")]
    if "RESULT PASS" in run.stdout:
        return True, ""
    if unknown:
        return False, "X after reset (cycle, output, value): " + "; ".join(unknown)
    return False, "bench did not finish"


# ============================================================================
# Top-level smoke test
# ============================================================================
def functional_netlist(unit, out_dir):
    """Unit netlist with every cell replaced by its Liberty function, flattened.

    Verilator's inlining of 350,000 cell instances grows with about the square
    of the cell count (over 55 minutes and 9 GB with the cell models), so the
    smoke model is built from the cells' Liberty functions instead. Flops keep
    their clock edge and asynchronous clear or preset. The Icarus reset check
    keeps the cell models and their unknown values.
    """
    script = out_dir / "functional.ys"
    netlist = out_dir / f"{unit}_functional.v"
    lines = [f"read_liberty -ignore_miss_func {LIB_DIR / lib}" for lib in CELL_LIBS]
    lines += [f"read_liberty -lib {' '.join(str(LIB_DIR / lib) for lib in MACRO_LIBS)}",
              f"read_verilog {out_dir / f'{unit}_netlist.v'}",
              f"hierarchy -top {unit}_netlist",
              "flatten",
              "opt_clean -purge",
              f"write_verilog -noattr {netlist}"]
    script.write_text("\n".join(lines) + "\n")
    subprocess.run(["yosys", "-q", "-l", str(out_dir / "functional.log"), "-s", str(script)],
                   check=True, stdout=subprocess.DEVNULL, env=dict(os.environ, TMPDIR="/tmp"))
    return netlist


def smoke(build, gate_units):
    """test_smoke on ofg_top with the units of gate_units as netlists and the rest as RTL.

    Verilator runs it because Icarus cannot elaborate the comparator RTL
    (a constant function in a generate scope index).
    """
    sources = [str(ROOT / "rtl/top/ofg_top.v")] + run_tests.read_filelist("rtl/ofg_common.f")
    for unit in CONTROL_OUTPUTS:
        if unit in gate_units:
            out_dir = build / f"syn-{unit}"
            sources += [str(out_dir / f"{unit}_wrap.v"), str(functional_netlist(unit, out_dir))]
        else:
            sources += run_tests.read_filelist(f"rtl/{unit}.f")

    # RTL units take the macro path of the RAM wrappers, as in make test
    sources += run_tests.read_filelist("rtl/ofg_macros_tb.f")

    suite = dict(name="gls_top", toplevel="ofg_top", parameters={}, ports_only=True)
    run_tests.VERILATE_JOBS = VERILATE_JOBS
    run_tests.BUILD_JOBS = BUILD_JOBS
    try:
        run_tests.build(suite, sources, build / "smoke", build / "smoke.log")
    except subprocess.CalledProcessError:
        return False, f"Verilator build failed, see {build / 'smoke.log'} ({peak_gb()})"
    print(f"smoke build done ({peak_gb()})", flush=True)
    outcome = run_tests.run_module(suite, "test_smoke", build / "smoke", build,
                                   ROOT / "dv/tests/top", SMOKE_TIMEOUT, "test_smoke")
    failed = [note or name for name, ok, note in outcome if not ok]
    return not failed, "; ".join(failed)


def peak_gb():
    """Largest resident size of any process the run has waited for."""
    return f"peak {resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1048576:.1f} GB"


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "gls"))
    parser.add_argument("--reuse", action="store_true",
                        help="keep netlists already in the build folder")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    results = []
    for unit in CONTROL_OUTPUTS:
        ok, note = reset_check(unit, build, args.reuse)
        results.append((f"gls::{unit}", ok, note))
        print(f"{'PASS' if ok else 'FAIL':6} gls::{unit} {note}".rstrip(), flush=True)

    # ofg_cmp stays RTL in the smoke run, because its reduced netlist does not
    # hold the profiles of the test.
    gate_units = [unit for unit in CONTROL_OUTPUTS
                  if unit not in REDUCED_PARAMS
                  and (build / f"syn-{unit}" / f"{unit}_netlist.v").exists()]
    try:
        ok, note = smoke(build, gate_units)
    except Exception as error:  # a run that cannot start fails
        ok, note = False, f"did not run: {error}"
    note = (note + " " if note else "") + "(netlists: " + " ".join(gate_units) + ")"
    results.append(("gls::top_smoke", ok, note))
    print(f"{'PASS' if ok else 'FAIL':6} gls::top_smoke {note}", flush=True)

    passed = sum(1 for _t, ok, _n in results if ok)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
