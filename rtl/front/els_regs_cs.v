// Registers of one chip select: shadowed configuration, active copy and live codes.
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
    cs_strobe_word,
    cs_deskew
);

  `include "els_defs.vh"
  `include "els_regmap.vh"

  localparam integer REG_SEL_W = 3;
  localparam integer CFG_WORDS = 5;  // BASE, CFG, TIMING, WAKE_PULSE, WAKE_TIME
  localparam integer CFG_VEC_W = CFG_WORDS * APB_DATA_W;
  localparam integer DESKEW_LO_W = 30;  // DQ0 to DQ5
  localparam integer DESKEW_HI_W = 10;  // DQ6 and DQ7

  // REGISTER INDEX IN THE CS BLOCK
  localparam [REG_SEL_W-1:0] SEL_BASE = 3'd0;
  localparam [REG_SEL_W-1:0] SEL_CFG = 3'd1;
  localparam [REG_SEL_W-1:0] SEL_TIMING = 3'd2;
  localparam [REG_SEL_W-1:0] SEL_WAKE_PULSE = 3'd3;
  localparam [REG_SEL_W-1:0] SEL_WAKE_TIME = 3'd4;
  localparam [REG_SEL_W-1:0] SEL_STROBE = 3'd5;
  localparam [REG_SEL_W-1:0] SEL_DESKEW_LO = 3'd6;
  localparam [REG_SEL_W-1:0] SEL_DESKEW_HI = 3'd7;

  // WRITABLE BITS
  localparam [31:0] MASK_BASE = 32'hFFFF_F000;
  localparam [31:0] MASK_CFG = 32'h000F_FFFF;
  localparam [31:0] MASK_TIMING = 32'h00FF_FFFF;
  localparam [31:0] MASK_WAKE_PULSE = 32'h0000_FFFF;
  localparam [31:0] MASK_WAKE_TIME = 32'h00FF_FFFF;
  localparam [31:0] MASK_STROBE = 32'h8000_00FF;
  localparam [31:0] MASK_DESKEW_LO = 32'h3FFF_FFFF;
  localparam [31:0] MASK_DESKEW_HI = 32'h0000_03FF;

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

  // LIVE CODES
  output wire [APB_DATA_W-1:0] cs_strobe_word;
  output wire [DESKEW_BUS_W-1:0] cs_deskew;

  reg [APB_DATA_W-1:0] cs_base_q;
  reg [APB_DATA_W-1:0] cs_cfg_q;
  reg [APB_DATA_W-1:0] cs_timing_q;
  reg [APB_DATA_W-1:0] cs_wake_pulse_q;
  reg [APB_DATA_W-1:0] cs_wake_time_q;
  reg [APB_DATA_W-1:0] cs_strobe_q;
  reg [APB_DATA_W-1:0] cs_deskew_lo_q;
  reg [APB_DATA_W-1:0] cs_deskew_hi_q;
  reg [ CFG_VEC_W-1:0] cs_active_q;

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

  // SHADOW AND LIVE REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_base_q <= 32'h0000_0000;
      cs_cfg_q <= RST_CS_CFG;
      cs_timing_q <= RST_CS_TIMING;
      cs_wake_pulse_q <= RST_CS_WAKE_PULSE;
      cs_wake_time_q <= RST_CS_WAKE_TIME;
      cs_strobe_q <= 32'h0000_0000;
      cs_deskew_lo_q <= RST_CS_DESKEW_LO;
      cs_deskew_hi_q <= RST_CS_DESKEW_HI;
    end else if (cs_wr_en) begin
      case (cs_wr_reg)
        SEL_BASE: cs_base_q <= merge(cs_base_q, cs_wr_data, cs_wr_strb, MASK_BASE);
        SEL_CFG: cs_cfg_q <= merge(cs_cfg_q, cs_wr_data, cs_wr_strb, MASK_CFG);
        SEL_TIMING: cs_timing_q <= merge(cs_timing_q, cs_wr_data, cs_wr_strb, MASK_TIMING);
        SEL_WAKE_PULSE:
        cs_wake_pulse_q <= merge(cs_wake_pulse_q, cs_wr_data, cs_wr_strb, MASK_WAKE_PULSE);
        SEL_WAKE_TIME:
        cs_wake_time_q <= merge(cs_wake_time_q, cs_wr_data, cs_wr_strb, MASK_WAKE_TIME);
        SEL_STROBE: cs_strobe_q <= merge(cs_strobe_q, cs_wr_data, cs_wr_strb, MASK_STROBE);
        SEL_DESKEW_LO:
        cs_deskew_lo_q <= merge(cs_deskew_lo_q, cs_wr_data, cs_wr_strb, MASK_DESKEW_LO);
        SEL_DESKEW_HI:
        cs_deskew_hi_q <= merge(cs_deskew_hi_q, cs_wr_data, cs_wr_strb, MASK_DESKEW_HI);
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

  // READ BACK
  always @(*) begin
    case (cs_rd_reg)
      SEL_BASE: cs_rd_data = cs_base_q;
      SEL_CFG: cs_rd_data = cs_cfg_q;
      SEL_TIMING: cs_rd_data = cs_timing_q;
      SEL_WAKE_PULSE: cs_rd_data = cs_wake_pulse_q;
      SEL_WAKE_TIME: cs_rd_data = cs_wake_time_q;
      SEL_STROBE: cs_rd_data = cs_strobe_q;
      SEL_DESKEW_LO: cs_rd_data = cs_deskew_lo_q;
      SEL_DESKEW_HI: cs_rd_data = cs_deskew_hi_q;
    endcase
  end

  assign cs_shadow_cfg = {cs_wake_time_q, cs_wake_pulse_q, cs_timing_q, cs_cfg_q, cs_base_q};
  assign cs_active_cfg = cs_active_q;
  assign cs_strobe_word = cs_strobe_q;
  assign cs_deskew = {cs_deskew_hi_q[DESKEW_HI_W-1:0], cs_deskew_lo_q[DESKEW_LO_W-1:0]};

endmodule
