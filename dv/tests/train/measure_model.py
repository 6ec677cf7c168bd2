import os
import sys

from cocotb.triggers import RisingEdge

from env import regmap as rm

# The window step's reference model lives beside the training unit test
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "unit", "train"))
from verify_model import WordLog, code_of  # noqa: E402
from window_model import DESKEW_RANGE, NO_WINDOW, TR_OK, expected_window  # noqa: E402

__all__ = ["DESKEW_RANGE", "NO_WINDOW", "TR_OK", "EyeSteps", "code_of", "expected_codes", "measured",
           "word_log"]

REASON_NAMES = {TR_OK: "none", NO_WINDOW: "NO_WINDOW", DESKEW_RANGE: "DESKEW_RANGE"}
ZONE_READS = 16  # two reads of eight codes


def word_log(env, ch):
    """Words the PHY model of channel ``ch`` returns, started once per channel."""
    logs = env.__dict__.setdefault("top_word_logs", {})
    if ch not in logs:
        logs[ch] = WordLog(env.dut, env.phy[ch], f"phy{ch}_rx_valid", f"phy{ch}_dq_in")
    return logs[ch]


def measured(env, cs, reads, strobe, deskew, early, late):
    """Step 5 by the model over the 32 reads of a window measurement of ``cs`` at ``strobe`` and ``deskew``,
    its zones placed from the edge estimates ``early`` and ``late``."""
    window = expected_window(word_log(env, cs >> 1), reads, strobe, deskew, None, zone_starts=(early - 4, late - 3))
    seen = [tuple(burst["codes"]) for burst in reads[:len(window.codes)]]
    assert window.complete and seen == window.codes, \
        f"CS{cs}: measurement reads at {seen}, the zones from {early - 4} and {late - 3} need {window.codes}"
    return window


def expected_codes(window):
    """TRK_CODES.EARLY and LATE once the tracker holds the measured centre and width."""
    centre = 256 * window.strobe + window.frac
    return code_of(centre - (window.width >> 1)), code_of(centre + (window.width >> 1))


class EyeSteps:
    """Moves the eye of ``cs`` while its next window measurement runs: centred on ``early_centre`` for the
    early zone's reads, on ``late_centre`` for the late zone's, and back to ``restore`` after the last read.
    Centres are strobe codes at the loaded deskew codes, which the skews have aligned."""

    def __init__(self, bench, cs, mark, home, early_centre, late_centre, restore):
        self.bench = bench
        self.cs = cs
        self.mark = mark
        self.home = home
        self.steps = (early_centre - home, late_centre - home)
        self.restore = restore
        self.eye = bench.eye(cs)
        self.eye.step_taps = self.steps[0]

    async def run(self):
        phy = self.bench.env.phy[self.cs >> 1]
        stepped = False
        while True:
            await RisingEdge(self.bench.dut.clk)
            count = len(phy.pattern_reads(self.cs, self.mark))
            if count >= ZONE_READS and not stepped:
                self.eye.step_taps = self.steps[1]
                stepped = True
            if count >= 2 * ZONE_READS:
                self.restore()
                return


def reason_name(reason):
    return REASON_NAMES.get(reason, rm.REASON_NAMES[reason])
