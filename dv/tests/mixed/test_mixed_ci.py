import cocotb

from mixed_bench import TRAIN_BOUND, run_mixed

QUIET_ACTIONS = (("temperature", 6), ("commit", 3), ("refused", 1), ("tset", 1), ("toggle", 2), ("not_ready", 1),
                 ("status", 2))
# Without ratio switches or training requests, at most the verify and retraining of one enable
# can delay an entry.
QUIET_ENTRY_BOUND = TRAIN_BOUND + 10_000
CODE_ACTIONS = (("temperature", 4), ("ratio", 3), ("train", 1), ("commit", 1), ("status", 1))


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def mixed_sleep_crossings(dut):
    """One device per channel with frequent sleep cycles of every kind, commits, CS toggles and sensor steps."""
    await run_mixed(dut, 301, 9_000, css=(0, 2), actions=QUIET_ACTIONS, power_gap=(500, 1_500),
                    action_gap=(200, 1_000), sleep_kinds=("withdrawn", "raised_again", "owed", "xip"),
                    entry_bound=QUIET_ENTRY_BOUND)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def mixed_ratio_training(dut):
    """Ratio switches, the first of which trains and the later ones load the stored set, trainings and sleep cycles."""
    await run_mixed(dut, 302, 6_000, css=(1, 2), actions=CODE_ACTIONS, power_gap=(2_000, 5_000),
                    action_gap=(300, 1_200))


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def mixed_reset(dut):
    """A reset under traffic and sleep cycles, then firmware brings both devices up again and traffic resumes."""
    await run_mixed(dut, 303, 6_000, css=(0, 3), actions=QUIET_ACTIONS, power_gap=(1_000, 3_000),
                    action_gap=(300, 1_200), reset_at=(2_500,), entry_bound=QUIET_ENTRY_BOUND)
