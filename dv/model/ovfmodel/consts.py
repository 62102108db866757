# ----------------------------------------------------------------------------
# consts.py: constants read from the RTL include files
# ----------------------------------------------------------------------------
"""Constants of the block, read from rtl/include/ovf_params.vh and ovf_regs.vh.

Only localparams with a literal value are taken from the files. The widths
that depend on the build size are computed by Sizes.
"""
import math
import re
from dataclasses import dataclass
from pathlib import Path

INCLUDE_DIR = Path(__file__).resolve().parents[3] / "rtl" / "include"

_LOCALPARAM = re.compile(r"^\s*localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
_SIZED = re.compile(r"^\d*'([hdb])([0-9a-fA-F_]+)$")


def _literal(text):
    text = text.strip()
    match = _SIZED.match(text)
    if match:
        base = {"h": 16, "d": 10, "b": 2}[match.group(1)]
        return int(match.group(2).replace("_", ""), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def read_include(name):
    """Return the literal localparams of one include file as a dict."""
    values = {}
    for line in (INCLUDE_DIR / name).read_text().splitlines():
        match = _LOCALPARAM.match(line)
        if match:
            value = _literal(match.group(2))
            if value is not None:
                values[match.group(1)] = value
    return values


P = read_include("ovf_params.vh")
R = read_include("ovf_regs.vh")


def clog2(value):
    return max(0, math.ceil(math.log2(value))) if value > 1 else 0


@dataclass(frozen=True)
class Sizes:
    """Build size of the block and the widths that follow from it."""

    n_beam: int = 4
    n_chan: int = 64
    n_dm: int = 128
    stream_words: int = 6144

    @property
    def beam_w(self):
        return clog2(self.n_beam) if self.n_beam > 1 else 1

    @property
    def chan_w(self):
        return clog2(self.n_chan)

    @property
    def dm_w(self):
        return clog2(self.n_dm)

    @property
    def levels(self):
        return self.chan_w + 1

    @property
    def state_w(self):
        return P["Q_W"] + self.chan_w

    @property
    def gap_w(self):
        return self.dm_w + 1

    @property
    def plan_depth(self):
        return 16 * self.n_dm

    @property
    def fifo_depth(self):
        return 2 * self.n_beam * self.n_dm

    @property
    def round_cycles(self):
        return -(-36621 * self.n_beam * self.n_chan // 4096)


TEST_SIZE = Sizes()
CHIP_SIZE = Sizes(n_beam=4, n_chan=1024, n_dm=1024, stream_words=331776)

N_RES = P["N_RES"]
BOX_MAX = P["BOX_MAX"]
N_BOX = P["N_BOX"]
HIST_DEPTH = P["HIST_DEPTH"] if "HIST_DEPTH" in P else BOX_MAX - 1
BOX_WIDTHS = (1, 2, 3, 4, 6, 8, 12, 16, 24, 32)
