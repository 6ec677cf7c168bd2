// Registers of one chip select: shadowed configuration, active copy, live-code loads and training status.
module els_regs_cs (
    clk,
    rst_n,
    cs_wr_en,
    cs_wr_reg,
    cs_wr_data,
    cs_wr_strb,
    cs_rd_reg,
    cs_rd_data,
    cs_apply,
    cs_apply_cfg,
    cs_shadow_cfg,
    cs_active_cfg,
    dt_strobe,
    dt_deskew,
    dt_valid,
    cs_code_we,
    cs_code_strobe,
    cs_code_deskew,
    cs_code_valid,
    tr_busy,
    tr_end,
    tr_ok,
    tr_reason,
    tr_verified,
    tr_retrained,
    tr_taps_ck,
    tr_early,
    tr_late,
    tr_centre
);

  `include "els_defs.vh"
  `include "els_regmap.vh"

  localparam integer REG_SEL_W = 4;
  localparam integer CFG_WORDS = 5;  // BASE, CFG, TIMING, WAKE_PULSE, WAKE_TIME
  localparam integer CFG_VEC_W = CFG_WORDS * APB_DATA_W;
  localparam integer DESKEW_LO_W = 30;  // DQ0 to DQ5
  localparam integer DESKEW_HI_W = 10;  // DQ6 and DQ7

  // REGISTER INDEX IN THE CS BLOCK
  localparam [REG_SEL_W-1:0] SEL_BASE = 4'd0;
  localparam [REG_SEL_W-1:0] SEL_CFG = 4'd1;
  localparam [REG_SEL_W-1:0] SEL_TIMING = 4'd2;
  localparam [REG_SEL_W-1:0] SEL_WAKE_PULSE = 4'd3;
  localparam [REG_SEL_W-1:0] SEL_WAKE_TIME = 4'd4;
  localparam [REG_SEL_W-1:0] SEL_STROBE = 4'd5;
  localparam [REG_SEL_W-1:0] SEL_DESKEW_LO = 4'd6;
  localparam [REG_SEL_W-1:0] SEL_DESKEW_HI = 4'd7;
  localparam [REG_SEL_W-1:0] SEL_TR_STATUS = 4'd8;
  localparam [REG_SEL_W-1:0] SEL_TR_CK = 4'd9;
  localparam [REG_SEL_W-1:0] SEL_TR_EYE = 4'd10;

  // WRITABLE BITS
  localparam [31:0] MASK_BASE = 32'hFFFF_F000;
  localparam [31:0] MASK_CFG = 32'h000F_FFFF;
  localparam [31:0] MASK_TIMING = 32'h00FF_FFFF;
  localparam [31:0] MASK_WAKE_PULSE = 32'h0000_FFFF;
  localparam [31:0] MASK_WAKE_TIME = 32'h00FF_FFFF;

  localparam [CFG_VEC_W-1:0] RST_CFG_VEC = {
    RST_CS_WAKE_TIME, RST_CS_WAKE_PULSE, RST_CS_TIMING, RST_CS_CFG, 32'h0000_0000
  };

  input wire clk;
  input wire rst_n;

  // APB ACCESS
  input wire cs_wr_en;
  input wire [REG_SEL_W-1:0] cs_wr_reg;
  input wire [APB_DATA_W-1:0] cs_wr_data;
  input wire [3:0] cs_wr_strb;
  input wire [REG_SEL_W-1:0] cs_rd_reg;
  output reg [APB_DATA_W-1:0] cs_rd_data;

  // COMMIT
  input wire cs_apply;
  input wire [CFG_VEC_W-1:0] cs_apply_cfg;
  output wire [CFG_VEC_W-1:0] cs_shadow_cfg;
  output wire [CFG_VEC_W-1:0] cs_active_cfg;

  // LIVE CODES FROM THE TRACKER, FIRMWARE LOADS BACK
  input wire [STROBE_W-1:0] dt_strobe;
  input wire [DESKEW_BUS_W-1:0] dt_deskew;
  input wire dt_valid;
  output wire cs_code_we;
  output reg [STROBE_W-1:0] cs_code_strobe;
  output reg [DESKEW_BUS_W-1:0] cs_code_deskew;
  output reg cs_code_valid;

  // TRAINING OUTCOME OF THIS CS
  input wire tr_busy;
  input wire tr_end;
  input wire tr_ok;
  input wire [REASON_W-1:0] tr_reason;
  input wire tr_verified;
  input wire tr_retrained;
  input wire [TAPS_CK_W-1:0] tr_taps_ck;
  input wire [EYE_W-1:0] tr_early;
  input wire [EYE_W-1:0] tr_late;
  input wire [EYE_W-1:0] tr_centre;

  reg [APB_DATA_W-1:0] cs_base_q;
  reg [APB_DATA_W-1:0] cs_cfg_q;
  reg [APB_DATA_W-1:0] cs_timing_q;
  reg [APB_DATA_W-1:0] cs_wake_pulse_q;
  reg [APB_DATA_W-1:0] cs_wake_time_q;
  reg [CFG_VEC_W-1:0] cs_active_q;

  reg cs_tr_done_q;
  reg cs_tr_fail_q;
  reg [REASON_W-1:0] cs_tr_reason_q;
  reg cs_tr_verified_q;
  reg cs_tr_retrained_q;
  reg [TAPS_CK_W-1:0] cs_tr_taps_ck_q;
  reg [EYE_W-1:0] cs_tr_early_q;
  reg [EYE_W-1:0] cs_tr_late_q;
  reg [EYE_W-1:0] cs_tr_centre_q;

  // Byte-strobed merge restricted to the writable bits
  function [APB_DATA_W-1:0] merge;
    input [APB_DATA_W-1:0] old_value;
    input [APB_DATA_W-1:0] new_value;
    input [3:0] strb;
    input [APB_DATA_W-1:0] mask;
    reg [APB_DATA_W-1:0] lanes;
    begin
      lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}} & mask;
      merge = (old_value & ~lanes) | (new_value & lanes);
    end
  endfunction

  // SHADOW REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_base_q <= 32'h0000_0000;
      cs_cfg_q <= RST_CS_CFG;
      cs_timing_q <= RST_CS_TIMING;
      cs_wake_pulse_q <= RST_CS_WAKE_PULSE;
      cs_wake_time_q <= RST_CS_WAKE_TIME;
    end else if (cs_wr_en) begin
      case (cs_wr_reg)
        SEL_BASE: cs_base_q <= merge(cs_base_q, cs_wr_data, cs_wr_strb, MASK_BASE);
        SEL_CFG: cs_cfg_q <= merge(cs_cfg_q, cs_wr_data, cs_wr_strb, MASK_CFG);
        SEL_TIMING: cs_timing_q <= merge(cs_timing_q, cs_wr_data, cs_wr_strb, MASK_TIMING);
        SEL_WAKE_PULSE:
        cs_wake_pulse_q <= merge(cs_wake_pulse_q, cs_wr_data, cs_wr_strb, MASK_WAKE_PULSE);
        SEL_WAKE_TIME:
        cs_wake_time_q <= merge(cs_wake_time_q, cs_wr_data, cs_wr_strb, MASK_WAKE_TIME);
        default: ;
      endcase
    end
  end

  // ACTIVE COPY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_active_q <= RST_CFG_VEC;
    end else if (cs_apply) begin
      cs_active_q <= cs_apply_cfg;
    end
  end

  // LIVE CODE WORDS
  wire [APB_DATA_W-1:0] cs_strobe_live = {
    dt_valid, {(APB_DATA_W - STROBE_W - 1) {1'b0}}, dt_strobe
  };
  wire [APB_DATA_W-1:0] cs_deskew_lo_live = {
    {(APB_DATA_W - DESKEW_LO_W) {1'b0}}, dt_deskew[DESKEW_LO_W-1:0]
  };
  wire [APB_DATA_W-1:0] cs_deskew_hi_live = {
    {(APB_DATA_W - DESKEW_HI_W) {1'b0}}, dt_deskew[DESKEW_BUS_W-1:DESKEW_LO_W]
  };

  // The load carries every code, so the bytes not written are taken from the
  // live values of this same cycle and a tracker move cannot be undone.
  wire [APB_DATA_W-1:0] cs_lanes = {
    {8{cs_wr_strb[3]}}, {8{cs_wr_strb[2]}}, {8{cs_wr_strb[1]}}, {8{cs_wr_strb[0]}}
  };
  wire cs_code_sel = (cs_wr_reg == SEL_STROBE) | (cs_wr_reg == SEL_DESKEW_LO) |
      (cs_wr_reg == SEL_DESKEW_HI);

  assign cs_code_we = cs_wr_en & cs_code_sel & (|cs_wr_strb);

  always @(*) begin
    cs_code_strobe = dt_strobe;
    cs_code_deskew = dt_deskew;
    cs_code_valid  = dt_valid;
    case (cs_wr_reg)
      SEL_STROBE: begin
        cs_code_strobe = (dt_strobe & ~cs_lanes[STROBE_W-1:0]) |
            (cs_wr_data[STROBE_W-1:0] & cs_lanes[STROBE_W-1:0]);
        cs_code_valid = cs_lanes[STROBE_VALID] ? cs_wr_data[STROBE_VALID] : dt_valid;
      end
      SEL_DESKEW_LO: begin
        cs_code_deskew[DESKEW_LO_W-1:0] = (dt_deskew[DESKEW_LO_W-1:0] &
            ~cs_lanes[DESKEW_LO_W-1:0]) | (cs_wr_data[DESKEW_LO_W-1:0] & cs_lanes[DESKEW_LO_W-1:0]);
      end
      SEL_DESKEW_HI: begin
        cs_code_deskew[DESKEW_BUS_W-1:DESKEW_LO_W] = (dt_deskew[DESKEW_BUS_W-1:DESKEW_LO_W] &
            ~cs_lanes[DESKEW_HI_W-1:0]) | (cs_wr_data[DESKEW_HI_W-1:0] & cs_lanes[DESKEW_HI_W-1:0]);
      end
      default: ;
    endcase
  end

  // TRAINING STATUS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_tr_done_q <= 1'b0;
      cs_tr_fail_q <= 1'b0;
      cs_tr_reason_q <= TR_OK;
      cs_tr_verified_q <= 1'b0;
      cs_tr_retrained_q <= 1'b0;
    end else if (tr_end) begin
      cs_tr_done_q <= tr_ok;
      cs_tr_fail_q <= ~tr_ok;
      cs_tr_reason_q <= tr_ok ? TR_OK : tr_reason;
      cs_tr_verified_q <= tr_verified;
      cs_tr_retrained_q <= tr_retrained;
    end
  end

  // Only a full training measures the window, a passed verify keeps the old one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_tr_taps_ck_q <= {TAPS_CK_W{1'b0}};
      cs_tr_early_q   <= {EYE_W{1'b0}};
      cs_tr_late_q    <= {EYE_W{1'b0}};
      cs_tr_centre_q  <= {EYE_W{1'b0}};
    end else if (tr_end && tr_ok && !tr_verified) begin
      cs_tr_taps_ck_q <= tr_taps_ck;
      cs_tr_early_q   <= tr_early;
      cs_tr_late_q    <= tr_late;
      cs_tr_centre_q  <= tr_centre;
    end
  end

  reg [APB_DATA_W-1:0] cs_tr_status_word;
  always @(*) begin
    cs_tr_status_word = {APB_DATA_W{1'b0}};
    cs_tr_status_word[TRS_BUSY] = tr_busy;
    cs_tr_status_word[TRS_DONE] = cs_tr_done_q;
    cs_tr_status_word[TRS_FAIL] = cs_tr_fail_q;
    cs_tr_status_word[TRS_REASON_LSB+:REASON_W] = cs_tr_reason_q;
    cs_tr_status_word[TRS_VERIFIED] = cs_tr_verified_q;
    cs_tr_status_word[TRS_RETRAINED] = cs_tr_retrained_q;
  end

  // READ BACK
  always @(*) begin
    case (cs_rd_reg)
      SEL_BASE: cs_rd_data = cs_base_q;
      SEL_CFG: cs_rd_data = cs_cfg_q;
      SEL_TIMING: cs_rd_data = cs_timing_q;
      SEL_WAKE_PULSE: cs_rd_data = cs_wake_pulse_q;
      SEL_WAKE_TIME: cs_rd_data = cs_wake_time_q;
      SEL_STROBE: cs_rd_data = cs_strobe_live;
      SEL_DESKEW_LO: cs_rd_data = cs_deskew_lo_live;
      SEL_DESKEW_HI: cs_rd_data = cs_deskew_hi_live;
      SEL_TR_STATUS: cs_rd_data = cs_tr_status_word;
      SEL_TR_CK: cs_rd_data = {{(APB_DATA_W - TAPS_CK_W) {1'b0}}, cs_tr_taps_ck_q};
      SEL_TR_EYE:
      cs_rd_data = {{(APB_DATA_W - 3 * EYE_W) {1'b0}}, cs_tr_centre_q, cs_tr_late_q, cs_tr_early_q};
      default: cs_rd_data = {APB_DATA_W{1'b0}};
    endcase
  end

  assign cs_shadow_cfg = {cs_wake_time_q, cs_wake_pulse_q, cs_timing_q, cs_cfg_q, cs_base_q};
  assign cs_active_cfg = cs_active_q;

endmodule
