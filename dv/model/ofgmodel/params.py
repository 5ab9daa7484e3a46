# ============================================================================
# params.py
# Shared localparams read from rtl/include
# ============================================================================

import re
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
INCLUDE = REPO / "rtl" / "include"

_LOCALPARAM = re.compile(
    r"localparam\s+(?:integer\s+|\[\s*\d+\s*:\s*\d+\s*\]\s+)?(\w+)\s*=\s*([^;]+);"
)


def _literal(text):
    text = text.strip().replace("_", "")
    sized = re.fullmatch(r"(\d*)'([bdhBDH])([0-9a-fA-F]+)", text)
    if sized:
        base = {"b": 2, "d": 10, "h": 16}[sized.group(2).lower()]
        return int(sized.group(3), base)
    return int(text)


def _load():
    values = {}
    for name in ("ofg_params.vh", "ofg_image.vh", "ofg_regs.vh"):
        for match in _LOCALPARAM.finditer((INCLUDE / name).read_text()):
            values[match.group(1)] = _literal(match.group(2))
    return values


P = _load()


def __getattr__(name):
    try:
        return P[name]
    except KeyError as error:
        raise AttributeError(name) from error
