import json
import os
import sys
from types import SimpleNamespace

from cocotb.triggers import ClockCycles

# Run on its own, the script finds the models two folders up
if __name__ == "__main__":
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
from model import psram_phy as pm  # noqa: E402

PROBE_BYTES = 8
RUNGS = 8
LADDER_MIDDLE = 4
DESKEW_MAX = 31
KREF_W = 12
EST_OFFSET_W = 16
RATE_ONE = 1 << 20  # V in 2^-20 tap per cycle
RESULT_SETTLE = 40  # cycles from a probe's last word to a poll that shows its update
REF_EVERY = 16  # sweeps between reads of TRK_REF
SHOWN_PROBES = 6
CLUSTER = 2_000  # cycles within which misses of a CS are reported once


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unpack_deskew(bus):
    return [bus >> (5 * bit) & 0x1F for bit in range(RUNGS)]


# CAPTURE IN THE SIMULATION
class DriftTrace:
    """Polls the tracker registers back to back while the bench watches a window, keeps the sampled words
    of every pattern read with the eye model's pass rates, and the sensor's code changes."""

    def __init__(self, bench):
        self.bench = bench
        self.env = bench.env
        self.words = {}  # (cs, CS# fall cycle) -> [(cycle, dq, positions, pass rates)]
        self.polls = {}
        self.refs = {}
        self.sensor = []
        for phy in self.env.phy:
            self._capture(phy)

    def _capture(self, phy):
        sample = phy._sample

        def traced(word, strobe, deskew_bus, cycle):
            result = sample(word, strobe, deskew_bus, cycle)
            burst = word.burst
            if burst is not None and burst.kind == "pattern" and word.driven:
                eye = phy.device(word.device).eye
                deskew = unpack_deskew(deskew_bus)
                positions = [eye.position(bit, strobe, deskew[bit], word.ck_div, cycle) for bit in range(RUNGS)]
                rates = [eye.pass_rate(position, word.ck_div, bit) for bit, position in enumerate(positions)]
                self.words.setdefault((word.device, burst.start), []).append((cycle, result[1], positions, rates))
            return result

        phy._sample = traced

    def note_sensor(self, cycle, code):
        self.sensor.append((cycle, code, {cs: self.env.device(cs).eye.sensor_taps for cs in self.bench.css}))

    async def poll(self):
        env = self.env
        self.polls = {cs: [] for cs in self.bench.css}
        sweep = 0
        while self.bench.watching:
            for cs in self.bench.css:
                if sweep % REF_EVERY == 0:
                    self.refs.setdefault(cs, []).append((self.bench.cycle, await env.read_reg("TRK_REF", cs)))
                # A strobe move between the reads of TRK_CODES and TRK_EST would put C a tap off, so LIVE
                # is read on both sides and a poll that saw it change is dropped
                codes = await env.read_reg("TRK_CODES", cs)
                cycle = self.bench.cycle
                est = await env.read_reg("TRK_EST", cs)
                again = await env.read_reg("TRK_CODES", cs)
                loop = await env.read_reg("TRK_LOOP", cs)
                offset = await env.read_reg("TRK_OFFSET", cs)
                if (codes ^ again) >> 16 & 0xFF == 0:
                    self.polls[cs].append((cycle, est, codes, loop, offset))
            sweep += 1
            await ClockCycles(self.bench.dut.clk, 1)

    def _reading(self, cs, record):
        words = self.words.get((cs, record["start"]), [])[:PROBE_BYTES // 2]
        seen = [0] * RUNGS
        expected = [0.0] * RUNGS
        for index, (_, dq, positions, rates) in enumerate(words):
            for beat in range(2):
                byte = 2 * index + beat
                value = dq >> (8 * beat) & 0xFF
                for bit in range(RUNGS):
                    if not (value ^ pm.PATTERN[byte]) >> bit & 1:
                        seen[bit] += 1
                    # The neighbour beat outside the pattern is random, so it matches half the time
                    outside = (byte == 0 and positions[bit] < 0) or (byte == PROBE_BYTES - 1 and positions[bit] > 0)
                    expected[bit] += rates[bit] + (1 - rates[bit]) * (0.5 if outside else 0.0)
        return dict(start=record["start"], end=record["end"], last_return=record["last_return"],
                    probe=record["codes"][0], ladder=unpack_deskew(record["codes"][1]), seen=seen,
                    expected=expected, sampled=sum(w[0] for w in words) / len(words) if words else record["start"])

    def data(self, figures):
        """Everything the split needs, as plain values."""
        env = self.env
        per_cs = {}
        for cs in self.bench.css:
            phy = env.phy[cs >> 1]
            eye = env.device(cs).eye
            _, deskew, ck_div = phy.live_codes(cs)
            bursts = [b for b in phy.bursts if b["cs"] == cs and b["codes"]]
            per_cs[cs] = dict(
                deskew=deskew, ck_div=ck_div,
                centre_base=eye.centre_strobe(deskew, ck_div, 0) - eye.offset(0),
                drift=dict(drift_period=eye.drift_period, drift_start=eye.drift_start, drift_sign=eye.drift_sign,
                           drift_plan=eye.drift_plan),
                polls=self.polls.get(cs, []), refs=self.refs.get(cs, []),
                probes=[self._reading(cs, b) for b in bursts
                        if b["kind"] == "pattern" and (cs >> 1, b["start"]) not in self.bench.measured],
                bursts=[(b["start"], b["kind"], b["codes"][0], b["end"]) for b in bursts
                        if b["kind"] in ("read", "write")])
        return dict(start=figures["start"], end=figures["end"], misses=figures["misses"],
                    sensor=[(c, code, {str(k): v for k, v in taps.items()}) for c, code, taps in self.sensor],
                    cs={str(cs): value for cs, value in per_cs.items()})

    def report(self, figures):
        data = self.data(figures)
        results = os.environ.get("COCOTB_RESULTS_FILE")
        path = os.path.join(os.path.dirname(results) if results else ".", "drift_trace.json")
        with open(path, "w") as handle:
            json.dump(data, handle)
        for line in split_misses(data):
            self.bench.log.info("TRACE %s", line)
        self.bench.log.info("TRACE written to %s", path)


# SPLIT OF THE MISSES
class Channel:
    """One CS of a written trace, with the eye's true centre and the tracker's polled state."""

    def __init__(self, data, cs):
        self.cs = cs
        record = data["cs"][str(cs)]
        self.record = record
        self.deskew = record["deskew"]
        self.eye = SimpleNamespace(**record["drift"])
        self.sensor = [(c, taps[str(cs)]) for c, _, taps in data["sensor"]]
        self.polls = [self._poll(*p) for p in record["polls"]]
        self.refs = record["refs"]
        self.bursts = record["bursts"]
        self.probes = [self._probe(p) for p in record["probes"]]

    @staticmethod
    def _poll(cycle, est, codes, loop, offset):
        return dict(cycle=cycle, offset=signed(est, EST_OFFSET_W) / 256, acq=est >> 16 & 1, live=codes >> 16 & 0xFF,
                    early=codes & 0xFF, late=codes >> 8 & 0xFF, rate=signed(loop >> 16, 16),
                    pending=signed(offset, 16), drift=signed(offset >> 16, 9))

    def drift_taps(self, cycle):
        return pm.Eye.drift_taps(self.eye, cycle)

    def sensor_taps(self, cycle):
        return next((taps for c, taps in reversed(self.sensor) if c <= cycle), 0.0)

    def centre(self, cycle):
        return self.record["centre_base"] + self.drift_taps(cycle) + self.sensor_taps(cycle)

    def poll_at(self, cycle, after=False):
        if after:
            return next((p for p in self.polls if p["cycle"] >= cycle), None)
        return next((p for p in reversed(self.polls) if p["cycle"] <= cycle), None)

    def estimate(self, cycle):
        poll = self.poll_at(cycle)
        if poll is None:
            return None
        return poll["live"] + poll["offset"] + poll["rate"] * (cycle - poll["cycle"]) / RATE_ONE

    def live(self, cycle):
        poll = self.poll_at(cycle)
        if poll is not None:
            return poll["live"]
        return next((strobe for start, _, strobe, _ in reversed(self.bursts) if start <= cycle), None)

    def kref(self, cycle):
        value = next((v for c, v in reversed(self.refs) if c <= cycle), self.refs[0][1] if self.refs else 0)
        return signed(value, KREF_W) / 256, signed(value >> 16, KREF_W) / 256

    def last_step(self, cycle):
        taps = self.drift_taps(cycle)
        for back in range(cycle, max(0, cycle - 40_000), -1):
            if self.drift_taps(back - 1) != taps:
                return back, taps - self.drift_taps(back - 1)
        return None, 0

    def _probe(self, raw):
        used = [0 <= self.deskew[bit] + LADDER_MIDDLE - bit <= DESKEW_MAX for bit in range(RUNGS)]
        live = self.live(raw["start"])
        early = raw["probe"] < (live if live is not None else raw["probe"] + 1)
        high_out = sum(1 for bit in range(LADDER_MIDDLE, RUNGS) if not used[bit])
        low_out = sum(1 for bit in range(LADDER_MIDDLE) if not used[bit])

        def reading(counts):
            total = sum(count for count, use in zip(counts, used) if use)
            if early:
                return (8 * raw["probe"] + 28 - total - 8 * high_out) / 8
            return (8 * raw["probe"] - 36 + total + 8 * low_out) / 8

        probe = dict(raw, side="early" if early else "late", reading=reading(raw["seen"]),
                     expected_reading=reading(raw["expected"]))
        probe["noise"] = probe["reading"] - probe["expected_reading"]
        sampled = round(raw["sampled"])
        probe["true"] = self.centre(sampled)
        probe["drift_taps"] = self.drift_taps(sampled)
        before = self.poll_at(raw["start"])
        after = self.poll_at((raw["last_return"] or raw["end"]) + RESULT_SETTLE, after=True)
        if before is None or after is None:
            return probe
        kref_e, kref_l = self.kref(raw["start"])
        c_before = self.estimate(raw["start"])
        carried = before["live"] + before["offset"] + before["rate"] * (after["cycle"] - before["cycle"]) / RATE_ONE
        c_after = after["live"] + after["offset"]
        probe.update(acq=before["acq"], rate=before["rate"], c_before=c_before, c_after=c_after,
                     jump=c_after - carried, kref=kref_e if early else kref_l, error_before=c_before - probe["true"],
                     error_after=c_after - probe["true"], result_poll=after["cycle"],
                     pending_before=before["pending"], pending_after=after["pending"])
        # The reading's error as the tracker formed it, less the noise and the true error before it,
        # leaves the side's reference and width error
        gain = 1 if before["acq"] else 0.5
        probe["error"] = probe["jump"] / gain
        probe["side_error"] = probe["error"] - probe["noise"] - (probe["true"] - c_before)
        return probe

    def window_probes(self, before):
        return [p for p in self.probes if "jump" in p and (p["last_return"] or p["end"]) + RESULT_SETTLE < before]

    def split(self, cycle, strobe):
        true = self.centre(cycle)
        estimate = self.estimate(cycle)
        probes = self.window_probes(cycle)
        # The PHY's strobe check takes the drift at the burst's start and the sensor shift at its CS# rise
        end = next((end for start, _, _, end in self.bursts if start == cycle), cycle)
        checked = true + self.sensor_taps(end) - self.sensor_taps(cycle)
        parts = dict(cs=self.cs, cycle=cycle, strobe=strobe, true=true, error=strobe - true, estimate=estimate,
                     step=self.last_step(cycle), probes=probes, end=end, checked=checked, during=checked - true)
        if estimate is None or not probes:
            return parts
        last = probes[-1]
        sampled = round(last["sampled"])
        poll = self.poll_at(cycle)
        after = self.poll_at(last["result_poll"], after=True)
        rate_carried = after["rate"] * (cycle - after["cycle"]) / RATE_ONE
        nearest = int(estimate + 0.5) if estimate >= 0 else -int(-estimate + 0.5)
        parts.update(
            rounding=nearest - estimate, update_limit=strobe - nearest, since_last=cycle - last["start"],
            after_reading=last["c_after"] - last["true"],
            unseen_steps=self.drift_taps(sampled) - self.drift_taps(cycle),
            rate_carried=rate_carried, predicted=estimate - last["c_after"] - rate_carried,
            sensor_moved=self.sensor_taps(cycle) - self.sensor_taps(sampled), poll=poll)
        return parts


def split_misses(data):
    """Lines that split every cluster of misses of a CS into its parts, each followed by the last probes."""
    start = data["start"]
    channels = {}
    shown = {}
    lines = []
    for text in data["misses"]:
        cs = int(text[2:text.index(" ")])
        cycle = int(text.split("at cycle ")[1].split(":")[0])
        strobe = int(text.split("strobe ")[1].split(" ")[0])
        if cs in shown and cycle - shown[cs] < CLUSTER:
            continue
        shown[cs] = cycle
        channel = channels.setdefault(cs, Channel(data, cs))
        parts = channel.split(cycle, strobe)
        lines.append(f"CS{cs} burst at cycle {cycle} ({cycle - start} into the window) to {parts['end']}: "
                     f"strobe {strobe}, eye centre {parts['true']:.2f} at the start and {parts['checked']:.2f} as "
                     f"the PHY checks it, error {parts['error']:+.2f} at the start")
        step_cycle, step_sign = parts["step"]
        lines.append(f"  last drift step {step_sign:+d} at cycle {step_cycle}" if step_sign else "  no drift step")
        if "rounding" in parts:
            poll = parts["poll"]
            lines.append(f"  C {parts['estimate']:.2f} (poll at {poll['cycle']}: S {poll['live']}, C-S "
                         f"{poll['offset']:+.3f}, ACQ {poll['acq']}, V {poll['rate']}, pending {poll['pending']}, "
                         f"R {poll['drift']})")
            lines.append(f"  parts: rounding of C {parts['rounding']:+.2f}, S against that rounding "
                         f"{parts['update_limit']:+d}, sensor move inside the burst {-parts['during']:+.2f}, "
                         f"C-T after the last reading "
                         f"{parts['after_reading']:+.2f}, unseen steps {parts['unseen_steps']:+d}, rate carried "
                         f"{parts['rate_carried']:+.2f} over {parts['since_last']} cycles, predicted "
                         f"{parts['predicted']:+.2f} against a sensor move of {parts['sensor_moved']:+.2f}")
        previous = None
        for probe in parts["probes"][-SHOWN_PROBES:]:
            gap = probe["start"] - previous if previous is not None else 0
            previous = probe["start"]
            lines.append(
                f"  probe {probe['start']} (+{gap}) {probe['side']}{' acq' if probe['acq'] else ''} "
                f"Q {probe['probe']}: "
                f"reading {probe['reading']:.3f}, expected {probe['expected_reading']:.3f} "
                f"(noise {probe['noise']:+.3f}), K {probe['kref']:+.3f}, e {probe['error']:+.3f} "
                f"(side {probe['side_error']:+.3f}), eye {probe['true']:.2f} (drift {probe['drift_taps']}), "
                f"C {probe['c_before']:.2f} -> {probe['c_after']:.2f}, C-T {probe['error_before']:+.2f} -> "
                f"{probe['error_after']:+.2f}, V {probe['rate']}")
    return lines


PARTS = (("unseen steps", "unseen_steps"), ("after the last reading", "after_reading"),
         ("rate carried", "rate_carried"), ("prediction less sensor", "prediction_error"),
         ("rounding of C", "rounding"), ("S against the rounding", "update_limit"),
         ("sensor step inside the burst", "inside"))


def split_bursts(data, over):
    """Lines that split every read and write burst of the window farther than ``over`` taps from the eye
    centre, as the PHY checks it, with each part signed towards the burst's own error, and their means."""
    lines = []
    totals = {key: 0.0 for _, key in PARTS}
    count = 0
    for cs in sorted(data["cs"], key=int):
        channel = Channel(data, int(cs))
        for start, _, strobe, end in channel.bursts:
            if not data["start"] <= start < data["end"]:
                continue
            checked = channel.centre(start) + channel.sensor_taps(end) - channel.sensor_taps(start)
            if abs(strobe - checked) <= over:
                continue
            parts = channel.split(start, strobe)
            if "rounding" not in parts:
                continue
            parts["prediction_error"] = parts["predicted"] - parts["sensor_moved"]
            parts["inside"] = -parts["during"]
            sign = 1 if strobe > checked else -1
            count += 1
            for _, key in PARTS:
                totals[key] += sign * parts[key]
            lines.append(f"CS{cs} {start - data['start']:6d} {strobe - checked:+.2f} acq {parts['poll']['acq']} "
                         f"V {parts['poll']['rate']:5d} since {parts['since_last']:5d} "
                         + " ".join(f"{parts[key]:+.2f}" for _, key in PARTS))
    if count:
        lines.append(f"{count} bursts past {over} taps; mean part towards the error: "
                     + ", ".join(f"{name} {totals[key] / count:+.2f}" for name, key in PARTS))
    return lines


if __name__ == "__main__":
    with open(sys.argv[1]) as handle:
        trace = json.load(handle)
    if len(sys.argv) > 2:
        print("\n".join(split_bursts(trace, float(sys.argv[2]))))
    else:
        print("\n".join(split_misses(trace)))
