# ============================================================================
# suites.py
# Test suites run by make test
# ============================================================================

from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# Each cocotb suite is built once with Verilator, and each of its tests runs in
# its own simulator. The filelists are rtl/*.f files, and the sources (checkers,
# testbench wrappers) are added after them.
COCOTB_SUITES = [
    dict(
        name="cmp",
        toplevel="ofg_cmp",
        filelists=["rtl/ofg_cmp_tb.f"],
        test_dir="dv/unit/cmp",
        modules=["test_cmp"],
        parameters={},
    ),
    dict(
        name="acc",
        toplevel="ofg_acc",
        filelists=["rtl/ofg_acc_tb.f"],
        test_dir="dv/unit/acc",
        modules=["test_acc"],
        parameters={},
    ),
    dict(
        name="trg",
        toplevel="ofg_trg",
        filelists=["rtl/ofg_trg_tb.f"],
        test_dir="dv/unit/trg",
        modules=["test_trg"],
        parameters={},
    ),
    dict(
        name="ist",
        toplevel="ofg_ist",
        filelists=["rtl/ofg_ist_tb.f"],
        test_dir="dv/unit/ist",
        modules=["test_ist"],
        parameters={},
    ),
    dict(
        name="rx",
        toplevel="ofg_rx",
        filelists=["rtl/ofg_rx_tb.f"],
        test_dir="dv/unit/rx",
        modules=["test_rx"],
        parameters={},
    ),
    dict(
        name="top",
        toplevel="ofg_top",
        filelists=["rtl/ofg_top_tb.f"],
        test_dir="dv/tests/top",
        modules=[],
        parameters={},
        ports_only=True,
        # bound into the design by coverage builds only
        cover_files=["dv/coverage/ofg_cover.sv"],
    ),
]

# Python test directories run with pytest.
PYTEST_SUITES = [
    dict(name="model", path="dv/tests/model"),
    dict(name="sw", path="dv/tests/sw"),
]
