// Edge reading of a ladder probe from its per-DQ match counts, in eighths of a tap.
module els_trk_reading (
    rd_late,
    rd_code,
    rd_pass,
    rd_use,
    rd_reading,
    rd_saturated
);

  `include "els_defs.vh"

  input wire rd_late;
  input wire [STROBE_W-1:0] rd_code;
  input wire [DQ_BITS*PASS_CNT_W-1:0] rd_pass;
  input wire [DQ_BITS-1:0] rd_use;
  output wire [READ_W-1:0] rd_reading;
  output wire rd_saturated;

  localparam integer SUM_W = PASS_CNT_W + 4;
  localparam integer READ_EARLY_BIAS_I = 8 * RUNG_HALF - 4;
  localparam integer READ_LATE_BIAS_I = 8 * RUNG_HALF + 4;
  localparam [READ_W-1:0] READ_EARLY_BIAS = READ_EARLY_BIAS_I[READ_W-1:0];
  localparam [READ_W-1:0] READ_LATE_BIAS = READ_LATE_BIAS_I[READ_W-1:0];
  localparam [PASS_CNT_W-1:0] PASS_ALL = PAT_PROBE_LEN[PASS_CNT_W-1:0];

  integer dq;
  reg [SUM_W-1:0] rd_sum;
  reg [3:0] rd_out_lo;
  reg [3:0] rd_out_hi;
  reg rd_all_pass;
  reg rd_none_pass;
  reg [PASS_CNT_W-1:0] rd_count;

  // SUM OVER RUNGS IN USE
  always @(*) begin
    rd_sum = {SUM_W{1'b0}};
    rd_out_lo = 4'd0;
    rd_out_hi = 4'd0;
    rd_all_pass = 1'b1;
    rd_none_pass = 1'b1;
    for (dq = 0; dq < DQ_BITS; dq = dq + 1) begin
      rd_count = rd_pass[dq*PASS_CNT_W+:PASS_CNT_W];
      if (rd_use[dq]) begin
        rd_sum = rd_sum + {{(SUM_W - PASS_CNT_W) {1'b0}}, rd_count};
        if (rd_count != PASS_ALL) rd_all_pass = 1'b0;
        if (rd_count != 0) rd_none_pass = 1'b0;
      end else if (dq < RUNG_HALF) begin
        rd_out_lo = rd_out_lo + 4'd1;
      end else begin
        rd_out_hi = rd_out_hi + 4'd1;
      end
    end
  end

  // READING
  // Two's complement wraps, so the sums are formed unsigned at READ_W bits.
  wire [READ_W-1:0] rd_base = {{(READ_W - STROBE_W - 3) {1'b0}}, rd_code, 3'b000};
  wire [READ_W-1:0] rd_sum_x = {{(READ_W - SUM_W) {1'b0}}, rd_sum};
  wire [READ_W-1:0] rd_lo_x = {{(READ_W - 7) {1'b0}}, rd_out_lo, 3'b000};
  wire [READ_W-1:0] rd_hi_x = {{(READ_W - 7) {1'b0}}, rd_out_hi, 3'b000};
  wire [READ_W-1:0] rd_early_x = rd_base + READ_EARLY_BIAS - rd_sum_x - rd_hi_x;
  wire [READ_W-1:0] rd_late_x = rd_base - READ_LATE_BIAS + rd_sum_x + rd_lo_x;

  assign rd_reading   = rd_late ? rd_late_x : rd_early_x;
  assign rd_saturated = rd_all_pass | rd_none_pass;

endmodule
