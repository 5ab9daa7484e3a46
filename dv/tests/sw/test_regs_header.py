# ============================================================================
# test_regs_header.py
# Register header against the RTL register table
# ============================================================================

import re
import shutil
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "ofg_regs.h"
TABLE = ROOT / "rtl" / "include" / "ofg_regs.vh"

PARAM = re.compile(r"localparam\s+(?:\[[^\]]+\]\s*|integer\s+)?(OFG_\w+)\s*=\s*([^;]+);")
DEFINE = re.compile(r"#define\s+(OFG_\w+)\s+\(?\s*([0-9xXa-fA-FuU]+)\s*\)?")


def verilog_value(text):
    text = text.strip().replace("_", "")
    sized = re.fullmatch(r"(\d+)?'([hdbHDB])([0-9a-fA-F]+)", text)
    if sized:
        base = {"h": 16, "d": 10, "b": 2}[sized.group(2).lower()]
        return int(sized.group(3), base)
    return int(text, 0)


def c_value(text):
    return int(text.rstrip("uU"), 0)


def table():
    return {name: verilog_value(value) for name, value in PARAM.findall(TABLE.read_text())}


def header():
    return {name: c_value(value) for name, value in DEFINE.findall(HEADER.read_text())}


def test_every_register_constant_matches():
    rtl = table()
    sw = header()
    assert rtl, "no constants read from the RTL table"
    missing = sorted(set(rtl) - set(sw))
    assert not missing, f"header lacks {missing}"
    wrong = {name: (rtl[name], sw[name]) for name in rtl if rtl[name] != sw[name]}
    assert not wrong, f"values differ (rtl, header): {wrong}"


def test_header_compiles(tmp_path):
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler"
    source = tmp_path / "use.c"
    source.write_text('#include "ofg_regs.h"\nint main(void) { return OFG_REG_STATUS == 0x128 ? 0 : 1; }\n')
    subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-I", str(HEADER.parent),
                    "-o", str(tmp_path / "use"), str(source)], check=True)
    subprocess.run([str(tmp_path / "use")], check=True)
