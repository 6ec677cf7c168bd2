import random

import cocotb

from drift_bench import WINDOW, random_steps, run_target

RESIDUALS = [1, -1, -1, -1, -1, -1, -1, -1]
BIAS_LIMIT = 0.375  # half the -0.75 at which a thermometer over the DQs would settle
CENTRE_AT_DESKEW_16 = 108


def whole_tap_eyes(bench):
    """Eye centres on whole codes, so that the stored sets leave exactly the residuals asked for."""
    for phy in bench.env.phy:
        for device in phy.devices:
            eye = device.eye
            eye.insertion = eye.beat_taps(0) / 2 + 16 - CENTRE_AT_DESKEW_16
            eye.default_insertion = False
    bench.residuals = RESIDUALS


async def after_switch(bench):
    for cs in bench.css:
        strobe = await bench.strobe(cs)
        deskew = await bench.deskew(cs)
        bench.measurement(cs, bench.load_marks[cs >> 1], bench.fields["ck_div"], deskew)
        await bench.check_loaded(cs)
        errors = bench.env.device(cs).eye.centre_errors(strobe, deskew, 0, bench.cycle)
        offset, _ = await bench.estimate(cs)
        codes = await bench.env.read_reg("TRK_CODES", cs)
        bench.log.info("CS%d after the switch and its window measurement: strobe %d, estimate %+.2f taps from the "
                       "common-window centre, edges %d and %d, DQ offsets %s", cs, strobe,
                       strobe + offset - bench.centre(cs, deskew), codes & 0xFF, codes >> 8 & 0xFF,
                       " ".join(f"{error:+.1f}" for error in errors))


@cocotb.test()
async def drift_residual_skews(dut):
    """Codes loaded from stored sets without references leave DQ0 one tap late and DQ1 to DQ7 one tap early of
    the centre. The switch measures the window at the loaded codes before the CS takes traffic (TR-21), so
    every burst from the first is within 2 taps and the strobe stays on the common-window centre rather than on
    the mean of the DQs (TR-3)."""
    bench, figures = await run_target(dut, (0, 2), random_steps, cycles=WINDOW // 2, start_by="sets",
                                      prepare=whole_tap_eyes, after_track=after_switch)
    for cs, mean in figures["mean"].items():
        assert abs(mean) < BIAS_LIMIT, f"CS{cs}: bursts {mean:+.2f} taps from the common-window centre on average"


def fractional_skews(bench):
    """Skews with fractions of a tap, so that whole deskew codes leave every DQ a residual of up to half a tap."""
    rng = random.Random(f"residual-skews:{bench.seed}")
    for phy in bench.env.phy:
        for device in phy.devices:
            device.eye.skew = [rng.randint(-10, 10) + rng.uniform(-0.5, 0.5) for _ in range(8)]


@cocotb.test()
async def drift_residual_skews_trained(dut):
    """As the fixed-latency run over 50,000 cycles, from training on eyes whose DQ skews have fractions of a tap,
    so the references that training measures must keep the strobe on the common-window centre."""
    bench, figures = await run_target(dut, (0, 2), random_steps, cycles=WINDOW // 2, prepare=fractional_skews)
    for cs, mean in figures["mean"].items():
        assert abs(mean) < BIAS_LIMIT, f"CS{cs}: bursts {mean:+.2f} taps from the common-window centre on average"
