// Tracker region of the register block: per-CS probe settings and the trackers' read-only state.
module els_regs_trk (
    clk,
    rst_n,
    tk_wr_en,
    tk_wr_cs,
    tk_wr_reg,
    tk_wr_data,
    tk_wr_strb,
    tk_rd_cs,
    tk_rd_reg,
    tk_rd_data,
    rg_trk_period,
    rg_trk_starve,
    rg_trk_min_eye,
    rg_trk_auto,
    rg_trk_en,
    rg_trk_acq_probes,
    rg_trk_acq_shift,
    rg_trk_pos_shift,
    rg_trk_rate_shift,
    rg_trk_width_shift,
    dt_strobe,
    dt_tracked,
    dt_early,
    dt_late,
    dt_pending,
    dt_drift,
    dt_probes,
    dt_fails,
    dt_starved,
    dt_rate
);

  `include "els_defs.vh"
  `include "els_regmap.vh"

  localparam integer REG_SEL_W = 3;

  // REGISTER INDEX IN THE TRK BLOCK
  localparam [REG_SEL_W-1:0] SEL_CFG = 3'd0;
  localparam [REG_SEL_W-1:0] SEL_STARVE = 3'd1;
  localparam [REG_SEL_W-1:0] SEL_CODES = 3'd2;
  localparam [REG_SEL_W-1:0] SEL_PROBES = 3'd3;
  localparam [REG_SEL_W-1:0] SEL_FAILS = 3'd4;
  localparam [REG_SEL_W-1:0] SEL_STARVED = 3'd5;
  localparam [REG_SEL_W-1:0] SEL_OFFSET = 3'd6;
  localparam [REG_SEL_W-1:0] SEL_LOOP = 3'd7;

  // WRITABLE BITS
  localparam [31:0] MASK_CFG = 32'h03FF_FFFF;
  localparam [31:0] MASK_STARVE = 32'h0FFF_FFFF;
  localparam [31:0] MASK_LOOP = 32'h0000_F1FF;

  input wire clk;
  input wire rst_n;

  // APB ACCESS
  input wire tk_wr_en;
  input wire [CS_IDX_W-1:0] tk_wr_cs;
  input wire [REG_SEL_W-1:0] tk_wr_reg;
  input wire [APB_DATA_W-1:0] tk_wr_data;
  input wire [3:0] tk_wr_strb;
  input wire [CS_IDX_W-1:0] tk_rd_cs;
  input wire [REG_SEL_W-1:0] tk_rd_reg;
  output reg [APB_DATA_W-1:0] tk_rd_data;

  // SETTINGS PER CS
  output wire [NUM_CS*TRK_PERIOD_W-1:0] rg_trk_period;
  output wire [NUM_CS*TRK_STARVE_W-1:0] rg_trk_starve;
  output wire [NUM_CS*EYE_W-1:0] rg_trk_min_eye;
  output wire [NUM_CS-1:0] rg_trk_auto;
  output wire [NUM_CS-1:0] rg_trk_en;
  output wire [NUM_CS*TRK_ACQ_W-1:0] rg_trk_acq_probes;
  output wire [NUM_CS*TRK_ACQ_SHIFT_W-1:0] rg_trk_acq_shift;
  output wire [NUM_CS*TRK_POS_SHIFT_W-1:0] rg_trk_pos_shift;
  output wire [NUM_CS*TRK_RATE_SHIFT_W-1:0] rg_trk_rate_shift;
  output wire [NUM_CS*TRK_WIDTH_SHIFT_W-1:0] rg_trk_width_shift;

  // TRACKER STATE PER CS
  input wire [NUM_CS*STROBE_W-1:0] dt_strobe;
  input wire [NUM_CS-1:0] dt_tracked;
  input wire [NUM_CS*EYE_W-1:0] dt_early;
  input wire [NUM_CS*EYE_W-1:0] dt_late;
  input wire [NUM_CS*PRED_W-1:0] dt_pending;
  input wire [NUM_CS*DRIFT_W-1:0] dt_drift;
  input wire [NUM_CS*TRK_CNT_W-1:0] dt_probes;
  input wire [NUM_CS*TRK_CNT_W-1:0] dt_fails;
  input wire [NUM_CS*TRK_CNT_W-1:0] dt_starved;
  input wire [NUM_CS*TRK_RATE_W-1:0] dt_rate;

  reg [NUM_CS*APB_DATA_W-1:0] tk_cfg_q;
  reg [NUM_CS*APB_DATA_W-1:0] tk_starve_q;
  reg [NUM_CS*APB_DATA_W-1:0] tk_loop_q;

  wire [APB_DATA_W-1:0] tk_lanes = {
    {8{tk_wr_strb[3]}}, {8{tk_wr_strb[2]}}, {8{tk_wr_strb[1]}}, {8{tk_wr_strb[0]}}
  };

  // SETTINGS
  genvar cs;
  generate
    for (cs = 0; cs < NUM_CS; cs = cs + 1) begin : g_cs
      wire hit = tk_wr_en & (tk_wr_cs == cs);
      wire [APB_DATA_W-1:0] cfg_lanes = tk_lanes & MASK_CFG;
      wire [APB_DATA_W-1:0] starve_lanes = tk_lanes & MASK_STARVE;
      wire [APB_DATA_W-1:0] loop_lanes = tk_lanes & MASK_LOOP;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tk_cfg_q[cs*APB_DATA_W+:APB_DATA_W] <= RST_TRK_CFG;
          tk_starve_q[cs*APB_DATA_W+:APB_DATA_W] <= RST_TRK_STARVE;
          tk_loop_q[cs*APB_DATA_W+:APB_DATA_W] <= RST_TRK_LOOP;
        end else if (hit) begin
          if (tk_wr_reg == SEL_CFG) begin
            tk_cfg_q[cs*APB_DATA_W+:APB_DATA_W] <=
                (tk_cfg_q[cs*APB_DATA_W+:APB_DATA_W] & ~cfg_lanes) | (tk_wr_data & cfg_lanes);
          end
          if (tk_wr_reg == SEL_STARVE) begin
            tk_starve_q[cs*APB_DATA_W+:APB_DATA_W] <=
                (tk_starve_q[cs*APB_DATA_W+:APB_DATA_W] & ~starve_lanes) |
                (tk_wr_data & starve_lanes);
          end
          if (tk_wr_reg == SEL_LOOP) begin
            tk_loop_q[cs*APB_DATA_W+:APB_DATA_W] <=
                (tk_loop_q[cs*APB_DATA_W+:APB_DATA_W] & ~loop_lanes) | (tk_wr_data & loop_lanes);
          end
        end
      end

      wire [APB_DATA_W-1:0] cfg = tk_cfg_q[cs*APB_DATA_W+:APB_DATA_W];
      assign rg_trk_period[cs*TRK_PERIOD_W+:TRK_PERIOD_W] = cfg[TRKC_PERIOD_LSB+:TRK_PERIOD_W];
      assign rg_trk_min_eye[cs*EYE_W+:EYE_W] = cfg[TRKC_MIN_EYE_LSB+:EYE_W];
      assign rg_trk_auto[cs] = cfg[TRKC_AUTO];
      assign rg_trk_en[cs] = cfg[TRKC_EN];
      assign rg_trk_starve[cs*TRK_STARVE_W+:TRK_STARVE_W] =
          tk_starve_q[cs*APB_DATA_W+TRKS_STARVE_LSB+:TRK_STARVE_W];
      assign rg_trk_acq_probes[cs*TRK_ACQ_W+:TRK_ACQ_W] =
          tk_starve_q[cs*APB_DATA_W+TRKS_ACQ_PROBES_LSB+:TRK_ACQ_W];
      assign rg_trk_acq_shift[cs*TRK_ACQ_SHIFT_W+:TRK_ACQ_SHIFT_W] =
          tk_starve_q[cs*APB_DATA_W+TRKS_ACQ_SHIFT_LSB+:TRK_ACQ_SHIFT_W];
      assign rg_trk_pos_shift[cs*TRK_POS_SHIFT_W+:TRK_POS_SHIFT_W] =
          tk_loop_q[cs*APB_DATA_W+TRKL_POS_SHIFT_LSB+:TRK_POS_SHIFT_W];
      assign rg_trk_rate_shift[cs*TRK_RATE_SHIFT_W+:TRK_RATE_SHIFT_W] =
          tk_loop_q[cs*APB_DATA_W+TRKL_RATE_SHIFT_LSB+:TRK_RATE_SHIFT_W];
      assign rg_trk_width_shift[cs*TRK_WIDTH_SHIFT_W+:TRK_WIDTH_SHIFT_W] =
          tk_loop_q[cs*APB_DATA_W+TRKL_WIDTH_SHIFT_LSB+:TRK_WIDTH_SHIFT_W];
    end
  endgenerate

  // READ BACK
  wire [EYE_W-1:0] tk_early = dt_early[tk_rd_cs*EYE_W+:EYE_W];
  wire [EYE_W-1:0] tk_late = dt_late[tk_rd_cs*EYE_W+:EYE_W];
  wire [STROBE_W-1:0] tk_live = dt_strobe[tk_rd_cs*STROBE_W+:STROBE_W];
  wire [PRED_W-1:0] tk_pending = dt_pending[tk_rd_cs*PRED_W+:PRED_W];
  wire [DRIFT_W-1:0] tk_drift = dt_drift[tk_rd_cs*DRIFT_W+:DRIFT_W];
  wire [TRK_RATE_W-1:0] tk_rate = dt_rate[tk_rd_cs*TRK_RATE_W+:TRK_RATE_W];
  wire [TRKL_RATE_LSB-1:0] tk_loop = tk_loop_q[tk_rd_cs*APB_DATA_W+:TRKL_RATE_LSB];

  always @(*) begin
    case (tk_rd_reg)
      SEL_CFG: tk_rd_data = tk_cfg_q[tk_rd_cs*APB_DATA_W+:APB_DATA_W];
      SEL_STARVE: tk_rd_data = tk_starve_q[tk_rd_cs*APB_DATA_W+:APB_DATA_W];
      SEL_CODES:
      tk_rd_data = {
        {(APB_DATA_W - 3 * EYE_W - 1) {1'b0}}, dt_tracked[tk_rd_cs], tk_live, tk_late, tk_early
      };
      SEL_PROBES: tk_rd_data = dt_probes[tk_rd_cs*TRK_CNT_W+:TRK_CNT_W];
      SEL_FAILS: tk_rd_data = dt_fails[tk_rd_cs*TRK_CNT_W+:TRK_CNT_W];
      SEL_STARVED: tk_rd_data = dt_starved[tk_rd_cs*TRK_CNT_W+:TRK_CNT_W];
      SEL_OFFSET: tk_rd_data = {{(APB_DATA_W - PRED_W - DRIFT_W) {1'b0}}, tk_drift, tk_pending};
      SEL_LOOP: tk_rd_data = {tk_rate, tk_loop};
      default: tk_rd_data = {APB_DATA_W{1'b0}};
    endcase
  end

endmodule
