import random

import cocotb
from cocotb.triggers import Timer

DQ_BITS = 8
DESKEW_MAX = 31
PROBE_BYTES = 8
RUNG_HALF = 4
READ_W = 13


def ladder(deskew):
    """Probe deskew codes and rungs in use, as the Probes rule of the specification gives them."""
    codes, use = [], []
    for dq, code in enumerate(deskew):
        rung = code + RUNG_HALF - dq
        if 0 <= rung <= DESKEW_MAX:
            codes.append(rung)
            use.append(1)
        else:
            codes.append(code)
            use.append(0)
    return codes, use


def reading(late, code, counts, use):
    """Reading X in eighths of a tap and the saturation flag."""
    used = [n for n, u in zip(counts, use) if u]
    left_lo = sum(1 for dq, u in enumerate(use) if not u and dq < RUNG_HALF)
    left_hi = sum(1 for dq, u in enumerate(use) if not u and dq >= RUNG_HALF)
    if late:
        x = 8 * code - 36 + sum(used) + 8 * left_lo
    else:
        x = 8 * code + 28 - sum(used) - 8 * left_hi
    saturated = all(n == PROBE_BYTES for n in used) or all(n == 0 for n in used)
    return x, saturated


def pack(values, width):
    return sum(v << (width * i) for i, v in enumerate(values))


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


async def settle(dut):
    await Timer(1, "ns")


@cocotb.test()
async def reading_against_rule(dut):
    """Random probe codes, match counts and rungs left out, DQ4 included, against the reading rule."""
    rng = random.Random(11)
    for trial in range(3000):
        late = rng.randrange(2)
        code = rng.randrange(256)
        counts = [rng.randrange(PROBE_BYTES + 1) for _ in range(DQ_BITS)]
        if trial % 5 == 0:
            full = rng.choice((0, PROBE_BYTES))
            counts = [full] * DQ_BITS
        use = [rng.randrange(2) for _ in range(DQ_BITS)]
        dut.rd_late.value = late
        dut.rd_code.value = code
        dut.rd_pass.value = pack(counts, 4)
        dut.rd_use.value = pack(use, 1)
        await settle(dut)
        x, saturated = reading(late, code, counts, use)
        seen = signed(int(dut.rd_reading.value), READ_W)
        assert seen == x, f"trial {trial}: late {late} code {code} counts {counts} use {use}: X {seen}, expected {x}"
        assert int(dut.rd_saturated.value) == saturated, \
            f"trial {trial}: counts {counts} use {use}: saturated {int(dut.rd_saturated.value)}, expected {saturated}"


@cocotb.test()
async def ladder_against_rule(dut):
    """Live deskew codes over the whole range, ends included, against the ladder rule."""
    rng = random.Random(12)
    for trial in range(2000):
        if trial % 4 == 0:
            deskew = [rng.choice((0, 1, 2, 3, 28, 29, 30, 31)) for _ in range(DQ_BITS)]
        else:
            deskew = [rng.randrange(DESKEW_MAX + 1) for _ in range(DQ_BITS)]
        dut.lad_deskew.value = pack(deskew, 5)
        await settle(dut)
        codes, use = ladder(deskew)
        seen_codes = [(int(dut.lad_probe_deskew.value) >> (5 * dq)) & 0x1F for dq in range(DQ_BITS)]
        seen_use = [(int(dut.lad_use.value) >> dq) & 1 for dq in range(DQ_BITS)]
        assert seen_codes == codes, f"deskew {deskew}: probe codes {seen_codes}, expected {codes}"
        assert seen_use == use, f"deskew {deskew}: rungs in use {seen_use}, expected {use}"
