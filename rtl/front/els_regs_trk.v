// Tracker region of the register block: per-CS probe and acquisition settings, the trackers' read-only state and the probe allowances.
module els_regs_trk (
    clk,
    rst_n,
    tk_wr_en,
    tk_wr_addr,
    tk_wr_data,
    tk_wr_strb,
    tk_rd_addr,
    tk_rd_data,
    rg_trk_period,
    rg_trk_starve,
    rg_trk_min_eye,
    rg_trk_auto,
    rg_trk_en,
    rg_trk_acq_shift,
    rg_trk_pos_shift,
    rg_trk_rate_shift,
    rg_trk_width_shift,
    rg_trk_acq_len,
    rg_trk_acq_pos_shift,
    rg_trk_acq_thresh,
    rg_trk_acq_run,
    rg_trk_acq_settle,
    rg_trk_acq_starve,
    rg_trk_sleep_cap,
    rg_allow_share,
    dt_strobe,
    dt_tracked,
    dt_early,
    dt_late,
    dt_pending,
    dt_drift,
    dt_probes,
    dt_fails,
    dt_starved,
    dt_rate,
    dt_kref_e,
    dt_kref_l,
    dt_kref_ok,
    dt_offset,
    dt_acq,
    ma_allow_level
);

  `include "els_defs.vh"
  `include "els_regmap.vh"
  `include "els_sat.vh"

  localparam integer ADDR_W = 6;  // word address inside the region
  localparam integer REG_SEL_W = 3;
  localparam integer ACQ_SEL_W = 2;

  // REGISTER INDEX IN THE TRK BLOCK OF A CS
  localparam [REG_SEL_W-1:0] SEL_CFG = 3'd0;
  localparam [REG_SEL_W-1:0] SEL_STARVE = 3'd1;
  localparam [REG_SEL_W-1:0] SEL_CODES = 3'd2;
  localparam [REG_SEL_W-1:0] SEL_PROBES = 3'd3;
  localparam [REG_SEL_W-1:0] SEL_FAILS = 3'd4;
  localparam [REG_SEL_W-1:0] SEL_STARVED = 3'd5;
  localparam [REG_SEL_W-1:0] SEL_OFFSET = 3'd6;
  localparam [REG_SEL_W-1:0] SEL_LOOP = 3'd7;

  // REGISTER INDEX IN THE ACQUISITION BLOCK OF A CS
  localparam [ACQ_SEL_W-1:0] SEL_ACQ = 2'd0;
  localparam [ACQ_SEL_W-1:0] SEL_REF = 2'd1;
  localparam [ACQ_SEL_W-1:0] SEL_EST = 2'd2;
  localparam [ACQ_SEL_W-1:0] SEL_LIMIT = 2'd3;

  // WRITABLE BITS
  localparam [31:0] MASK_CFG = 32'h03FF_FFFF;
  localparam [31:0] MASK_STARVE = 32'h0F00_FFFF;
  localparam [31:0] MASK_LOOP = 32'h0000_F1FF;
  localparam [31:0] MASK_ACQ = 32'h0FFF_FF1F;
  localparam [31:0] MASK_LIMIT = 32'h000F_0FFF;
  localparam [31:0] MASK_ALLOW = 32'h0000_00FF;

  // Edge references are held to the field width, from -8 to just under +8 taps

  input wire clk;
  input wire rst_n;

  // APB ACCESS
  input wire tk_wr_en;
  input wire [ADDR_W-1:0] tk_wr_addr;
  input wire [APB_DATA_W-1:0] tk_wr_data;
  input wire [3:0] tk_wr_strb;
  input wire [ADDR_W-1:0] tk_rd_addr;
  output reg [APB_DATA_W-1:0] tk_rd_data;

  // SETTINGS PER CS
  output wire [NUM_CS*TRK_PERIOD_W-1:0] rg_trk_period;
  output wire [NUM_CS*TRK_STARVE_W-1:0] rg_trk_starve;
  output wire [NUM_CS*EYE_W-1:0] rg_trk_min_eye;
  output wire [NUM_CS-1:0] rg_trk_auto;
  output wire [NUM_CS-1:0] rg_trk_en;
  output wire [NUM_CS*TRK_ACQ_SHIFT_W-1:0] rg_trk_acq_shift;
  output wire [NUM_CS*TRK_POS_SHIFT_W-1:0] rg_trk_pos_shift;
  output wire [NUM_CS*TRK_RATE_SHIFT_W-1:0] rg_trk_rate_shift;
  output wire [NUM_CS*TRK_WIDTH_SHIFT_W-1:0] rg_trk_width_shift;
  output wire [NUM_CS*TRK_ACQ_LEN_W-1:0] rg_trk_acq_len;
  output wire [NUM_CS*TRK_POS_SHIFT_W-1:0] rg_trk_acq_pos_shift;
  output wire [NUM_CS*TRK_ACQ_THRESH_W-1:0] rg_trk_acq_thresh;
  output wire [NUM_CS*TRK_ACQ_RUN_W-1:0] rg_trk_acq_run;
  output wire [NUM_CS*TRK_ACQ_SETTLE_W-1:0] rg_trk_acq_settle;
  output wire [NUM_CS*TRK_ACQ_STARVE_W-1:0] rg_trk_acq_starve;
  output wire [NUM_CS*TRK_SLEEP_CAP_W-1:0] rg_trk_sleep_cap;

  // SETTINGS PER CHANNEL
  output wire [NUM_CH*ALLOW_SHARE_W-1:0] rg_allow_share;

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
  input wire [NUM_CS*EDGE_FX_W-1:0] dt_kref_e;
  input wire [NUM_CS*EDGE_FX_W-1:0] dt_kref_l;
  input wire [NUM_CS*2-1:0] dt_kref_ok;  // late side in the upper bit
  input wire [NUM_CS*TRKE_OFFSET_W-1:0] dt_offset;
  input wire [NUM_CS-1:0] dt_acq;

  // ALLOWANCE PER CHANNEL
  input wire [NUM_CH*ALLOW_LEVEL_W-1:0] ma_allow_level;

  // Only the low bits of the held value are kept
  /* verilator lint_off UNUSEDSIGNAL */
  function [KREF_W-1:0] hold_kref;
    input [EDGE_FX_W-1:0] value;
    reg [SAT_W-1:0] held;
    begin
      held = sat_fit({{(SAT_W - EDGE_FX_W) {value[EDGE_FX_W-1]}}, value}, KREF_W);
      hold_kref = held[KREF_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg [NUM_CS*APB_DATA_W-1:0] tk_cfg_q;
  reg [NUM_CS*APB_DATA_W-1:0] tk_starve_q;
  reg [NUM_CS*APB_DATA_W-1:0] tk_loop_q;
  reg [NUM_CS*APB_DATA_W-1:0] tk_acq_q;
  reg [NUM_CS*APB_DATA_W-1:0] tk_limit_q;
  reg [NUM_CH*APB_DATA_W-1:0] tk_allow_q;

  wire [APB_DATA_W-1:0] tk_lanes = {
    {8{tk_wr_strb[3]}}, {8{tk_wr_strb[2]}}, {8{tk_wr_strb[1]}}, {8{tk_wr_strb[0]}}
  };

  // ADDRESS DECODE
  // Offsets from the region base: TRK blocks below 0x80, acquisition blocks below 0xC0, then allowances
  wire tk_wr_main = ~tk_wr_addr[5];
  wire tk_wr_acq_block = tk_wr_addr[5] & ~tk_wr_addr[4];
  wire tk_wr_allow = tk_wr_addr[5] & tk_wr_addr[4];
  wire [CS_IDX_W-1:0] tk_wr_main_cs = tk_wr_addr[4:3];
  wire [REG_SEL_W-1:0] tk_wr_reg = tk_wr_addr[2:0];
  wire [CS_IDX_W-1:0] tk_wr_acq_cs = tk_wr_addr[3:2];
  wire [ACQ_SEL_W-1:0] tk_wr_acq_reg = tk_wr_addr[1:0];

  wire tk_rd_main = ~tk_rd_addr[5];
  wire tk_rd_acq_block = tk_rd_addr[5] & ~tk_rd_addr[4];
  wire [CS_IDX_W-1:0] tk_rd_main_cs = tk_rd_addr[4:3];
  wire [REG_SEL_W-1:0] tk_rd_reg = tk_rd_addr[2:0];
  wire [CS_IDX_W-1:0] tk_rd_acq_cs = tk_rd_addr[3:2];
  wire [ACQ_SEL_W-1:0] tk_rd_acq_reg = tk_rd_addr[1:0];
  wire tk_rd_ch = tk_rd_addr[0];

  // SETTINGS PER CS
  genvar cs;
  generate
    for (cs = 0; cs < NUM_CS; cs = cs + 1) begin : g_cs
      wire hit = tk_wr_en & tk_wr_main & (tk_wr_main_cs == cs);
      wire acq_hit = tk_wr_en & tk_wr_acq_block & (tk_wr_acq_cs == cs) & (tk_wr_acq_reg == SEL_ACQ);
      wire limit_hit = tk_wr_en & tk_wr_acq_block & (tk_wr_acq_cs == cs) &
          (tk_wr_acq_reg == SEL_LIMIT);
      wire [APB_DATA_W-1:0] cfg_lanes = tk_lanes & MASK_CFG;
      wire [APB_DATA_W-1:0] starve_lanes = tk_lanes & MASK_STARVE;
      wire [APB_DATA_W-1:0] loop_lanes = tk_lanes & MASK_LOOP;
      wire [APB_DATA_W-1:0] acq_lanes = tk_lanes & MASK_ACQ;
      wire [APB_DATA_W-1:0] limit_lanes = tk_lanes & MASK_LIMIT;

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

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tk_acq_q[cs*APB_DATA_W+:APB_DATA_W]   <= RST_TRK_ACQ;
          tk_limit_q[cs*APB_DATA_W+:APB_DATA_W] <= RST_TRK_LIMIT;
        end else begin
          if (acq_hit) begin
            tk_acq_q[cs*APB_DATA_W+:APB_DATA_W] <=
                (tk_acq_q[cs*APB_DATA_W+:APB_DATA_W] & ~acq_lanes) | (tk_wr_data & acq_lanes);
          end
          if (limit_hit) begin
            tk_limit_q[cs*APB_DATA_W+:APB_DATA_W] <=
                (tk_limit_q[cs*APB_DATA_W+:APB_DATA_W] & ~limit_lanes) | (tk_wr_data & limit_lanes);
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
      assign rg_trk_acq_shift[cs*TRK_ACQ_SHIFT_W+:TRK_ACQ_SHIFT_W] =
          tk_starve_q[cs*APB_DATA_W+TRKS_ACQ_SHIFT_LSB+:TRK_ACQ_SHIFT_W];
      assign rg_trk_pos_shift[cs*TRK_POS_SHIFT_W+:TRK_POS_SHIFT_W] =
          tk_loop_q[cs*APB_DATA_W+TRKL_POS_SHIFT_LSB+:TRK_POS_SHIFT_W];
      assign rg_trk_rate_shift[cs*TRK_RATE_SHIFT_W+:TRK_RATE_SHIFT_W] =
          tk_loop_q[cs*APB_DATA_W+TRKL_RATE_SHIFT_LSB+:TRK_RATE_SHIFT_W];
      assign rg_trk_width_shift[cs*TRK_WIDTH_SHIFT_W+:TRK_WIDTH_SHIFT_W] =
          tk_loop_q[cs*APB_DATA_W+TRKL_WIDTH_SHIFT_LSB+:TRK_WIDTH_SHIFT_W];

      assign rg_trk_acq_len[cs*TRK_ACQ_LEN_W+:TRK_ACQ_LEN_W] =
          tk_acq_q[cs*APB_DATA_W+TRKA_LEN_LSB+:TRK_ACQ_LEN_W];
      assign rg_trk_acq_pos_shift[cs*TRK_POS_SHIFT_W+:TRK_POS_SHIFT_W] =
          tk_acq_q[cs*APB_DATA_W+TRKA_POS_SHIFT_LSB+:TRK_POS_SHIFT_W];
      assign rg_trk_acq_thresh[cs*TRK_ACQ_THRESH_W+:TRK_ACQ_THRESH_W] =
          tk_acq_q[cs*APB_DATA_W+TRKA_THRESH_LSB+:TRK_ACQ_THRESH_W];
      assign rg_trk_acq_run[cs*TRK_ACQ_RUN_W+:TRK_ACQ_RUN_W] =
          tk_acq_q[cs*APB_DATA_W+TRKA_RUN_LSB+:TRK_ACQ_RUN_W];
      assign rg_trk_acq_settle[cs*TRK_ACQ_SETTLE_W+:TRK_ACQ_SETTLE_W] =
          tk_acq_q[cs*APB_DATA_W+TRKA_SETTLE_LSB+:TRK_ACQ_SETTLE_W];
      assign rg_trk_acq_starve[cs*TRK_ACQ_STARVE_W+:TRK_ACQ_STARVE_W] =
          tk_limit_q[cs*APB_DATA_W+TRKM_ACQ_STARVE_LSB+:TRK_ACQ_STARVE_W];
      assign rg_trk_sleep_cap[cs*TRK_SLEEP_CAP_W+:TRK_SLEEP_CAP_W] =
          tk_limit_q[cs*APB_DATA_W+TRKM_SLEEP_CAP_LSB+:TRK_SLEEP_CAP_W];
    end
  endgenerate

  // ALLOWANCE SHARE PER CHANNEL
  wire [APB_DATA_W-1:0] allow_lanes = tk_lanes & MASK_ALLOW;

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_ch
      wire hit = tk_wr_en & tk_wr_allow & (tk_wr_addr[0] == ch);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tk_allow_q[ch*APB_DATA_W+:APB_DATA_W] <= RST_TRK_ALLOW;
        end else if (hit) begin
          tk_allow_q[ch*APB_DATA_W+:APB_DATA_W] <=
              (tk_allow_q[ch*APB_DATA_W+:APB_DATA_W] & ~allow_lanes) | (tk_wr_data & allow_lanes);
        end
      end

      assign rg_allow_share[ch*ALLOW_SHARE_W+:ALLOW_SHARE_W] =
          tk_allow_q[ch*APB_DATA_W+ALLOW_SHARE_LSB+:ALLOW_SHARE_W];
    end
  endgenerate

  // READ BACK, TRK BLOCKS
  wire [EYE_W-1:0] tk_early = dt_early[tk_rd_main_cs*EYE_W+:EYE_W];
  wire [EYE_W-1:0] tk_late = dt_late[tk_rd_main_cs*EYE_W+:EYE_W];
  wire [STROBE_W-1:0] tk_live = dt_strobe[tk_rd_main_cs*STROBE_W+:STROBE_W];
  wire [PRED_W-1:0] tk_pending = dt_pending[tk_rd_main_cs*PRED_W+:PRED_W];
  wire [DRIFT_W-1:0] tk_drift = dt_drift[tk_rd_main_cs*DRIFT_W+:DRIFT_W];
  wire [TRK_RATE_W-1:0] tk_rate = dt_rate[tk_rd_main_cs*TRK_RATE_W+:TRK_RATE_W];
  wire [TRKL_RATE_LSB-1:0] tk_loop = tk_loop_q[tk_rd_main_cs*APB_DATA_W+:TRKL_RATE_LSB];

  reg [APB_DATA_W-1:0] tk_main_rd_data;
  always @(*) begin
    case (tk_rd_reg)
      SEL_CFG: tk_main_rd_data = tk_cfg_q[tk_rd_main_cs*APB_DATA_W+:APB_DATA_W];
      SEL_STARVE: tk_main_rd_data = tk_starve_q[tk_rd_main_cs*APB_DATA_W+:APB_DATA_W];
      SEL_CODES:
      tk_main_rd_data = {
        {(APB_DATA_W - 3 * EYE_W - 1) {1'b0}}, dt_tracked[tk_rd_main_cs], tk_live, tk_late, tk_early
      };
      SEL_PROBES: tk_main_rd_data = dt_probes[tk_rd_main_cs*TRK_CNT_W+:TRK_CNT_W];
      SEL_FAILS: tk_main_rd_data = dt_fails[tk_rd_main_cs*TRK_CNT_W+:TRK_CNT_W];
      SEL_STARVED: tk_main_rd_data = dt_starved[tk_rd_main_cs*TRK_CNT_W+:TRK_CNT_W];
      SEL_OFFSET:
      tk_main_rd_data = {{(APB_DATA_W - PRED_W - DRIFT_W) {1'b0}}, tk_drift, tk_pending};
      SEL_LOOP: tk_main_rd_data = {tk_rate, tk_loop};
      default: tk_main_rd_data = {APB_DATA_W{1'b0}};
    endcase
  end

  // READ BACK, ACQUISITION BLOCKS
  wire [KREF_W-1:0] tk_kref_e = hold_kref(dt_kref_e[tk_rd_acq_cs*EDGE_FX_W+:EDGE_FX_W]);
  wire [KREF_W-1:0] tk_kref_l = hold_kref(dt_kref_l[tk_rd_acq_cs*EDGE_FX_W+:EDGE_FX_W]);
  wire [1:0] tk_kref_ok = dt_kref_ok[tk_rd_acq_cs*2+:2];
  wire [TRKE_OFFSET_W-1:0] tk_offset = dt_offset[tk_rd_acq_cs*TRKE_OFFSET_W+:TRKE_OFFSET_W];

  reg [APB_DATA_W-1:0] tk_acq_rd_data;
  always @(*) begin
    tk_acq_rd_data = {APB_DATA_W{1'b0}};
    case (tk_rd_acq_reg)
      SEL_ACQ:   tk_acq_rd_data = tk_acq_q[tk_rd_acq_cs*APB_DATA_W+:APB_DATA_W];
      SEL_REF: begin
        tk_acq_rd_data[TRKR_KREF_E_LSB+:KREF_W] = tk_kref_e;
        tk_acq_rd_data[TRKR_KREF_L_LSB+:KREF_W] = tk_kref_l;
        tk_acq_rd_data[TRKR_OK_E] = tk_kref_ok[0];
        tk_acq_rd_data[TRKR_OK_L] = tk_kref_ok[1];
      end
      SEL_EST: begin
        tk_acq_rd_data[TRKE_OFFSET_LSB+:TRKE_OFFSET_W] = tk_offset;
        tk_acq_rd_data[TRKE_ACQ] = dt_acq[tk_rd_acq_cs];
      end
      SEL_LIMIT: tk_acq_rd_data = tk_limit_q[tk_rd_acq_cs*APB_DATA_W+:APB_DATA_W];
    endcase
  end

  // READ BACK, ALLOWANCES
  reg [APB_DATA_W-1:0] tk_allow_rd_data;
  always @(*) begin
    tk_allow_rd_data = tk_allow_q[tk_rd_ch*APB_DATA_W+:APB_DATA_W];
    tk_allow_rd_data[ALLOW_LEVEL_LSB+:ALLOW_LEVEL_W] =
        ma_allow_level[tk_rd_ch*ALLOW_LEVEL_W+:ALLOW_LEVEL_W];
  end

  always @(*) begin
    if (tk_rd_main) begin
      tk_rd_data = tk_main_rd_data;
    end else if (tk_rd_acq_block) begin
      tk_rd_data = tk_acq_rd_data;
    end else begin
      tk_rd_data = tk_allow_rd_data;
    end
  end

endmodule
