"""Maintenance-slot priority between the power manager and a tracker probe that is fully eligible.

Interface specification, Training, sleep, commits and maintenance: power-manager ops, training,
MNT ops and tracker probes share one maintenance slot per channel, granted in that order of
priority. A probe that has its allowance (Probe allowance) and waits while the slot is busy
therefore still goes after a power-manager op that asks in the same wait.
"""
import cocotb
from cocotb.triggers import FallingEdge, Timer

from model import psram_phy as pm
from test_train import PROBE_PERIODS, full_training, granted, start_tracking, wake_op

# Largest share, so that the allowance pays for a probe while the MNT op below holds the slot
SHARE_MAX = 255
# CS 1's MNT wake pulse, far longer than the allowance takes to pay for one probe at SHARE_MAX
MNT_PULSE = 3000


@cocotb.test()
async def pm_op_over_eligible_probe(dut):
    env, _ = await full_training(dut, 57, 40)
    arb = dut.u_mnt_arb
    dut.cfg_allow_share.value = SHARE_MAX
    start_tracking(dut)
    await env.wait_cycles(400)

    # a long MNT wake pulse of CS 1 holds the slot while a probe of CS 0 comes due and its
    # allowance fills
    dut.cfg_wake_pulse.value = 80 | (MNT_PULSE << 16)
    await wake_op(env, "mt", 1)
    assert await granted(env, "mt", 300) is not None, "MNT op not granted"
    for _ in range(MNT_PULSE):
        await FallingEdge(dut.clk)
        if int(arb.dt_op_valid.value) and int(arb.al_ok.value):
            break
    else:
        raise AssertionError("no probe with its allowance waited during the MNT op")
    assert int(arb.ma_busy.value), "the MNT op ended before the probe could wait for it"

    # the power manager asks for CS 1 too; CS 0 of the probe stays unblocked
    dut.pm_block.value = 2
    await wake_op(env, "pm_op", 1)
    waiting = None
    for _ in range(2 * MNT_PULSE):
        await Timer(1, unit="ns")
        taken = int(dut.pm_op_ready.value)
        probe = int(arb.dt_op_valid.value) and int(arb.al_ok.value)
        await FallingEdge(dut.clk)
        if taken:
            dut.pm_op_valid.value = 0
            waiting = probe
            break
    assert waiting is not None, "power manager op not granted"
    assert waiting, "no probe with its allowance waited when the power manager op was granted"
    # the power manager's pulse is as long as the MNT one
    await env.wait_cycles(MNT_PULSE + 1000)
    dut.pm_block.value = 0
    await env.wait_cycles(400)

    # PHY order: MNT pulse, power manager pulse, then the probe
    pulses = [b for b in env.phy.bursts if b["cs"] == 1]
    assert len(pulses) == 2, f"{len(pulses)} wake pulses on CS 1"
    probes = [b for b in env.phy.bursts if b["cmd"] == pm.CMD_PAT_RD and b["data_periods"] == PROBE_PERIODS
              and b["start"] > pulses[0]["end"]]
    assert probes, "the waiting probe never ran"
    assert probes[0]["start"] > pulses[1]["end"], "the probe ran ahead of the power manager op"
    dut.cfg_trk_en.value = 0
    env.check_phy()
