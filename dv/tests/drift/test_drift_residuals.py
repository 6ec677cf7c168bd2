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
        errors = bench.env.device(cs).eye.centre_errors(strobe, deskew, 0, bench.cycle)
        bench.log.info("CS%d after the switch and its verify: strobe %d, %+.2f taps from the common-window "
                       "centre, DQ offsets %s", cs, strobe, strobe - bench.centre(cs, deskew),
                       " ".join(f"{error:+.1f}" for error in errors))


@cocotb.test()
async def drift_residual_skews(dut):
    """Codes loaded from stored sets leave DQ0 one tap late and DQ1 to DQ7 one tap early of the centre. The
    tracker follows the eye's movement from its references, so the strobe stays on the common-window centre
    rather than on the mean of the DQs (TR-3)."""
    bench, figures = await run_target(dut, (0, 2), random_steps, cycles=WINDOW // 2, start_by="sets",
                                      prepare=whole_tap_eyes, after_track=after_switch)
    for cs, mean in figures["mean"].items():
        assert abs(mean) < BIAS_LIMIT, f"CS{cs}: bursts {mean:+.2f} taps from the common-window centre on average"
