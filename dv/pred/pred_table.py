#!/usr/bin/env python3
import argparse
import sys
from dataclasses import dataclass

import numpy as np
from numpy.polynomial import Chebyshev, Polynomial

# SENSOR CODE
CODE_W = 10
CODES = 1 << CODE_W
BLOCK_W = 3
BLOCK = 1 << BLOCK_W

# FIXED POINT
COEF_W = 18
C2_FRAC = 30
C1_FRAC = 19
C0_FRAC = 8
OUT_W = 16
OUT_FRAC = 8
ROUND_SHIFT = 11
ULP = 2.0 ** -OUT_FRAC

# Coefficient rounding costs at most half an LSB of each format at the widest d
# (2^-9, 1023 * 2^-20 < 2^-10, 1023^2 * 2^-31 < 2^-11), and the evaluation may add 1 ULP.
QUANT_ALLOWANCE = 2.0 ** -9 + 2.0 ** -10 + 2.0 ** -11 + ULP

# INDEX ENCODER
MAX_SEGMENTS = 64
RAIL_W = 5
ARAIL1_W = 6
CELL1_NUM = CODES >> BLOCK_W
CELL2_NUM = (1 << RAIL_W) * BLOCK

# REGISTER MAP
PRED_BASE = 0x1000
CELL1_BASE = 0x1200
CELL2_BASE = 0x1400
SEG_BASE = 0x1800
SEG_STRIDE = 16
SEG_C0 = 0x0
SEG_C1 = 0x4
SEG_C2 = 0x8
SEG_LG = 0xC
CELL1_ARAIL_LSB = 8
OUT_CODE_LSB = 16
OUT_VALID = 31


class SegmentationError(ValueError):
    """The curve cannot be represented within the acceptable error and the formats."""


def signed_range(width):
    return -(1 << (width - 1)), (1 << (width - 1)) - 1


def saturate(value, width):
    low, high = signed_range(width)
    return np.clip(value, low, high)


def round_shift(value, shift):
    """Round half up by an arithmetic right shift, as the predictor does."""
    return (value + (1 << (shift - 1))) >> shift


def to_field(value, width=COEF_W):
    return int(value) & ((1 << width) - 1)


def from_field(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def horner(c0, c1, c2, d):
    """Fixed-point evaluation; returns (Q7.8 output, C1 stage saturated, output saturated)."""
    d = np.asarray(d, dtype=np.int64)
    t = np.int64(c2) * d
    u_raw = np.int64(c1) + round_shift(t, ROUND_SHIFT)
    u = saturate(u_raw, COEF_W)
    y_raw = np.int64(c0) + round_shift(u * d, ROUND_SHIFT)
    y = saturate(y_raw, OUT_W)
    return y, u != u_raw, y != y_raw


@dataclass
class Segment:
    start: int
    lg: int
    poly: tuple  # power basis in d, taps
    fit_error: float
    c0: int
    c1: int
    c2: int

    @property
    def width(self):
        return 1 << self.lg

    @property
    def end(self):
        return self.start + self.width

    def in_format(self):
        low, high = signed_range(COEF_W)
        if not all(low <= c <= high for c in (self.c0, self.c1, self.c2)):
            return False
        _, u_sat, y_sat = horner(self.c0, self.c1, self.c2, np.arange(self.width))
        return not (u_sat.any() or y_sat.any())


def fit_segment(values, start, lg):
    """Degree-2 Chebyshev fit over the codes of one segment, in the power basis of d."""
    width = 1 << lg
    d = np.arange(width, dtype=np.float64)
    y = np.asarray(values[start:start + width], dtype=np.float64)
    if width == 1:
        poly = np.array([y[0], 0.0, 0.0])
    else:
        series = Chebyshev.fit(d, y, deg=min(2, width - 1), domain=[0, width - 1])
        poly = np.zeros(3)
        coef = series.convert(kind=Polynomial).coef
        poly[:len(coef)] = coef
    fit_error = float(np.max(np.abs(Polynomial(poly)(d) - y)))
    c0 = int(np.rint(poly[0] * 2.0 ** C0_FRAC))
    c1 = int(np.rint(poly[1] * 2.0 ** C1_FRAC))
    c2 = int(np.rint(poly[2] * 2.0 ** C2_FRAC))
    return Segment(start, lg, tuple(float(p) for p in poly), fit_error, c0, c1, c2)


def segment_curve(values, error, max_segments=MAX_SEGMENTS):
    """Recursive halving of [0, 1024) until every segment fits within ``error`` taps.

    This is the recursive segmentation of *Numerical Function Generators Using
    Edge-Valued Binary Decision Diagrams*, section III, with the maximum error
    measured on the codes rather than bounded from the derivative.

    A segment is also halved when its coefficients or its intermediate sums leave
    the 18-bit formats. A single code that still does not fit is a failure.
    """
    values = np.asarray(values, dtype=np.float64)
    if values.shape != (CODES,):
        raise SegmentationError(f"the curve must give {CODES} values, not {values.shape}")
    segments = []

    def visit(start, lg):
        segment = fit_segment(values, start, lg)
        if segment.fit_error <= error and segment.in_format():
            segments.append(segment)
            if len(segments) > max_segments:
                raise SegmentationError(f"more than {max_segments} segments needed for an error of {error} taps")
            return
        if lg == 0:
            raise SegmentationError(f"code {start}: value {values[start]:.4f} taps is outside the Q7.8 range")
        half = 1 << (lg - 1)
        visit(start, lg - 1)
        visit(start + half, lg - 1)

    visit(0, CODE_W)
    return segments


def build_cascade(segments):
    """Cell contents of the index encoder.

    Cell 1 gives, per block of eight codes, the rail of the block's split pattern
    and the index of the segment holding its first code. Cell 2 gives the offset
    of each code's segment within the block. Rail 0 is the unsplit block.
    """
    index = np.empty(CODES, dtype=np.int64)
    for number, segment in enumerate(segments):
        index[segment.start:segment.end] = number
    rails = {(0,): 0}
    cell1 = []
    cell2 = np.zeros(CELL2_NUM, dtype=np.int64)
    for block in range(CELL1_NUM):
        codes = index[BLOCK * block:BLOCK * (block + 1)]
        pattern = tuple(k for k in range(BLOCK) if k == 0 or codes[k] != codes[k - 1])
        rail = rails.setdefault(pattern, len(rails))
        if rail >= 1 << RAIL_W:
            raise SegmentationError("more split patterns than rails")
        cell1.append((rail, int(codes[0])))
        cell2[BLOCK * rail:BLOCK * (rail + 1)] = codes - codes[0]
    return cell1, cell2, rails


class PredTable:
    """Segments, cell contents and reference evaluations of one curve."""

    def __init__(self, values, error, max_segments=MAX_SEGMENTS):
        self.values = np.asarray(values, dtype=np.float64)
        self.error = error
        self.segments = segment_curve(self.values, error, max_segments)
        self.cell1, self.cell2, self.rails = build_cascade(self.segments)
        codes = np.arange(CODES)
        expected = np.concatenate([np.full(s.width, n) for n, s in enumerate(self.segments)])
        if not np.array_equal(self.segment_index(codes), expected):
            raise SegmentationError("index cascade does not reproduce the segmentation")

    @classmethod
    def from_function(cls, function, error, **kwargs):
        return cls(function(np.arange(CODES, dtype=np.float64)), error, **kwargs)

    # INDEX ENCODER
    def segment_index(self, x):
        x = np.asarray(x, dtype=np.int64)
        rail = np.array([entry[0] for entry in self.cell1])[x >> BLOCK_W]
        arail1 = np.array([entry[1] for entry in self.cell1])[x >> BLOCK_W]
        arail2 = self.cell2[(rail << BLOCK_W) | (x & (BLOCK - 1))]
        return (arail1 + arail2) & ((1 << ARAIL1_W) - 1)

    def _columns(self, x):
        x = np.asarray(x, dtype=np.int64)
        index = self.segment_index(x)
        pick = lambda name: np.array([getattr(s, name) for s in self.segments], dtype=np.int64)[index]
        lg = pick("lg")
        d = x & ((np.int64(1) << lg) - 1)
        return d, pick("c0"), pick("c1"), pick("c2")

    # EVALUATION
    def reference(self, x):
        """Float64 evaluation of the quantized coefficients, in taps."""
        d, c0, c1, c2 = self._columns(x)
        d = d.astype(np.float64)
        return c2 * 2.0 ** -C2_FRAC * d * d + c1 * 2.0 ** -C1_FRAC * d + c0 * 2.0 ** -C0_FRAC

    def fixed(self, x):
        """Bit-exact Q7.8 output of the specified Horner steps."""
        d, c0, c1, c2 = self._columns(x)
        return horner(c0, c1, c2, d)[0]

    def curve(self, x):
        return self.values[np.asarray(x, dtype=np.int64)]

    # REGISTERS
    def register_writes(self):
        """(APB address, value) of every table word, unused segments zeroed."""
        writes = []
        for i, (rail, arail) in enumerate(self.cell1):
            writes.append((CELL1_BASE + 4 * i, rail | arail << CELL1_ARAIL_LSB))
        for j, arail in enumerate(self.cell2):
            writes.append((CELL2_BASE + 4 * j, int(arail)))
        for k in range(MAX_SEGMENTS):
            base = SEG_BASE + SEG_STRIDE * k
            if k < len(self.segments):
                s = self.segments[k]
                fields = (to_field(s.c0), to_field(s.c1), to_field(s.c2), s.lg)
            else:
                fields = (0, 0, 0, 0)
            for offset, value in zip((SEG_C0, SEG_C1, SEG_C2, SEG_LG), fields):
                writes.append((base + offset, value))
        return writes

    def describe(self):
        widths = {}
        for s in self.segments:
            widths[s.width] = widths.get(s.width, 0) + 1
        worst = max(s.fit_error for s in self.segments)
        shape = ", ".join(f"{count} x {width}" for width, count in sorted(widths.items()))
        return (f"{len(self.segments)} segments ({shape}), {len(self.rails)} rails, "
                f"worst fit error {worst:.5f} taps against {self.error}")


def curve_from_expression(text):
    """A curve given as a NumPy expression of the code ``x``."""
    def function(x):
        return np.broadcast_to(eval(text, {"np": np, "__builtins__": {}}, {"x": x}), x.shape).astype(np.float64)
    return function


def main(argv=None):
    parser = argparse.ArgumentParser(description="Predictor tables for a tap-offset curve of the sensor code.")
    source = parser.add_mutually_exclusive_group(required=True)
    source.add_argument("--curve", help="NumPy expression of the code x giving the offset in taps")
    source.add_argument("--values", help="text file with 1024 offsets in taps, one per code")
    parser.add_argument("--error", type=float, required=True, help="acceptable error in taps")
    parser.add_argument("-o", "--output", help="file for the register writes (default: standard output)")
    args = parser.parse_args(argv)

    if args.curve:
        values = curve_from_expression(args.curve)(np.arange(CODES, dtype=np.float64))
        origin = f"curve {args.curve}"
    else:
        values = np.loadtxt(args.values, dtype=np.float64)
        origin = f"values of {args.values}"
    try:
        table = PredTable(values, args.error)
    except SegmentationError as err:
        print(f"pred_table: {err}", file=sys.stderr)
        return 1

    codes = np.arange(CODES)
    worst = float(np.max(np.abs(table.fixed(codes) * ULP - table.curve(codes))))
    lines = [f"# Generated by dv/pred/pred_table.py from the {origin}, acceptable error {args.error} taps.",
             f"# {table.describe()}, worst output error {worst:.5f} taps.",
             "# APB address, value"]
    lines += [f"0x{address:04X} 0x{value:08X}" for address, value in table.register_writes()]
    text = "\n".join(lines) + "\n"
    if args.output:
        with open(args.output, "w", encoding="ascii") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)
    print(f"pred_table: {table.describe()}", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
