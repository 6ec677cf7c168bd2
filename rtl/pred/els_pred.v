// Drift predictor: piecewise second-order function of the sensor code.
module els_pred (
    clk,
    rst_n,
    dft_cg_enable,
    cfg_gate_hold,
    temp_code,
    temp_valid,
    rg_pd_en,
    rg_pd_we,
    rg_pd_re,
    rg_pd_addr,
    rg_pd_wdata,
    pd_rdata,
    dt_pd_req,
    dt_pd_tag,
    dt_pd_code,
    pd_req_ready,
    pd_valid,
    pd_src,
    pd_ch,
    pd_tag,
    pd_code,
    pd_value,
    pd_reload,
    pd_last_code,
    pd_last_valid,
    pd_gate_en
);

  `include "els_defs.vh"
  `include "els_regmap.vh"

  localparam integer META_W = 3 + TEMP_W;  // src, channel, tag, code
  localparam SRC_SENSOR = 1'b0;
  localparam SRC_REQUEST = 1'b1;
  localparam integer CELL1_W = RAIL_W + ARAIL1_W;
  localparam integer TB_INDEX_W = 8;
  localparam [APB_ADDR_W-1:0] OFFSET_OUT = REG_PRED_OUT - REG_PRED_BASE;
  localparam [APB_ADDR_W-1:0] OFFSET_CELL1 = REG_PRED_CELL1 - REG_PRED_BASE;
  localparam [APB_ADDR_W-1:0] OFFSET_CELL2 = REG_PRED_CELL2 - REG_PRED_BASE;
  localparam [APB_ADDR_W-1:0] OFFSET_SEG = REG_PRED_SEG - REG_PRED_BASE;
  localparam [APB_ADDR_W-1:0] OFFSET_END = REG_PRED_END - REG_PRED_BASE;
  localparam [PD_ADDR_W-1:0] WORD_CTRL = {PD_ADDR_W{1'b0}};
  localparam [PD_ADDR_W-1:0] WORD_OUT = OFFSET_OUT[PD_ADDR_W+1:2];
  localparam [PD_ADDR_W-1:0] WORD_CELL1 = OFFSET_CELL1[PD_ADDR_W+1:2];
  localparam [PD_ADDR_W-1:0] WORD_CELL2 = OFFSET_CELL2[PD_ADDR_W+1:2];
  localparam [PD_ADDR_W-1:0] WORD_SEG = OFFSET_SEG[PD_ADDR_W+1:2];
  localparam [PD_ADDR_W-1:0] WORD_END = OFFSET_END[PD_ADDR_W+1:2];
  localparam integer CELL1_RAIL_LSB = 0;  // register field positions
  localparam integer CELL1_ARAIL_LSB = 8;
  localparam integer OUT_CODE_LSB = 16;
  localparam integer OUT_VALID = 31;
  localparam integer RSEL_W = 3;
  localparam [RSEL_W-1:0] RSEL_REG = 3'd0;
  localparam [RSEL_W-1:0] RSEL_CELL1 = 3'd1;
  localparam [RSEL_W-1:0] RSEL_CELL2 = 3'd2;
  localparam [RSEL_W-1:0] RSEL_C0 = 3'd3;
  localparam [RSEL_W-1:0] RSEL_C1 = 3'd4;
  localparam [RSEL_W-1:0] RSEL_C2 = 3'd5;
  localparam [RSEL_W-1:0] RSEL_LG = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire dft_cg_enable;
  input wire [PWR_HOLD_W-1:0] cfg_gate_hold;

  // SENSOR
  input wire [TEMP_W-1:0] temp_code;
  input wire temp_valid;

  // REGISTER ACCESS
  input wire rg_pd_en;
  input wire rg_pd_we;
  input wire rg_pd_re;
  input wire [PD_ADDR_W-1:0] rg_pd_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // No table field reaches above bit 17
  input wire [APB_DATA_W-1:0] rg_pd_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [APB_DATA_W-1:0] pd_rdata;

  // TRACKER REQUESTS
  input wire [NUM_CH-1:0] dt_pd_req;
  input wire [NUM_CH-1:0] dt_pd_tag;
  input wire [NUM_CH*TEMP_W-1:0] dt_pd_code;
  output wire [NUM_CH-1:0] pd_req_ready;

  // BROADCAST
  output wire pd_valid;
  output wire pd_src;
  output wire pd_ch;
  output wire pd_tag;
  output wire [TEMP_W-1:0] pd_code;
  output wire [PRED_W-1:0] pd_value;
  output wire pd_reload;
  output wire [TEMP_W-1:0] pd_last_code;
  output wire pd_last_valid;
  output wire pd_gate_en;

  reg pd_en_q;
  reg pd_reload_q;
  reg [TEMP_W-1:0] pd_last_code_q;
  reg pd_last_valid_q;
  reg pd_rr_q;  // channel that wins when both request

  // ENABLE AND RELOAD
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_en_q <= 1'b0;
      pd_reload_q <= 1'b0;
    end else begin
      pd_en_q <= rg_pd_en;
      pd_reload_q <= rg_pd_en & ~pd_en_q;
    end
  end

  // LAST SENSOR CODE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_last_code_q  <= {TEMP_W{1'b0}};
      pd_last_valid_q <= 1'b0;
    end else if (temp_valid) begin
      pd_last_code_q  <= temp_code;
      pd_last_valid_q <= 1'b1;
    end
  end

  // REQUEST ARBITRATION
  // A sensor code is taken in its own cycle, so every reading is evaluated
  // with the same latency and none can be lost to a collision. The channels
  // use the cycles without a reading and take turns among themselves.
  wire pd_take_sensor = pd_en_q & temp_valid;
  wire pd_free = pd_en_q & ~temp_valid;
  assign pd_req_ready[0] = pd_free & (~dt_pd_req[1] | ~pd_rr_q);
  assign pd_req_ready[1] = pd_free & (~dt_pd_req[0] | pd_rr_q);
  wire [NUM_CH-1:0] pd_take_ch = dt_pd_req & pd_req_ready;
  wire pd_take = pd_take_sensor | (|pd_take_ch);
  wire [META_W-1:0] pd_meta_in = pd_take_sensor ? {SRC_SENSOR, 2'b00, temp_code} :
      pd_take_ch[1] ? {SRC_REQUEST, 1'b1, dt_pd_tag[1], dt_pd_code[TEMP_W+:TEMP_W]} :
      {SRC_REQUEST, 1'b0, dt_pd_tag[0], dt_pd_code[0+:TEMP_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_rr_q <= 1'b0;
    end else if (|pd_take_ch) begin
      pd_rr_q <= pd_take_ch[0];
    end
  end

  // STAGE VALIDS
  // Every stage is dropped while disabled, so no answer from before a disable
  // can reach the trackers after the next enable.
  reg pd_valid_s0;
  reg pd_valid_s1;
  reg pd_valid_s2;
  reg pd_valid_s3;
  reg pd_valid_s4;
  reg pd_valid_s5;
  reg pd_valid_s6;
  reg pd_valid_s7;
  reg pd_valid_s8;
  reg [META_W-1:0] pd_meta_s0;

  // TABLE ACCESS REGISTERS
  reg pd_tb_we_q;
  reg pd_tb_re_q;
  reg [PD_ADDR_W-1:0] pd_tb_addr_q;
  reg [COEF_W-1:0] pd_tb_wdata_q;  // widest table field

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_valid_s0 <= 1'b0;
      pd_valid_s1 <= 1'b0;
      pd_valid_s2 <= 1'b0;
      pd_valid_s3 <= 1'b0;
      pd_valid_s4 <= 1'b0;
      pd_valid_s5 <= 1'b0;
      pd_valid_s6 <= 1'b0;
      pd_valid_s7 <= 1'b0;
      pd_valid_s8 <= 1'b0;
      pd_meta_s0 <= {META_W{1'b0}};
      pd_tb_we_q <= 1'b0;
      pd_tb_re_q <= 1'b0;
      pd_tb_addr_q <= {PD_ADDR_W{1'b0}};
      pd_tb_wdata_q <= {COEF_W{1'b0}};
    end else begin
      pd_valid_s0 <= pd_take;
      pd_valid_s1 <= pd_valid_s0 & pd_en_q;
      pd_valid_s2 <= pd_valid_s1 & pd_en_q;
      pd_valid_s3 <= pd_valid_s2 & pd_en_q;
      pd_valid_s4 <= pd_valid_s3 & pd_en_q;
      pd_valid_s5 <= pd_valid_s4 & pd_en_q;
      pd_valid_s6 <= pd_valid_s5 & pd_en_q;
      pd_valid_s7 <= pd_valid_s6 & pd_en_q;
      pd_valid_s8 <= pd_valid_s7 & pd_en_q;
      if (pd_take) begin
        pd_meta_s0 <= pd_meta_in;
      end
      pd_tb_we_q <= rg_pd_we;
      pd_tb_re_q <= rg_pd_re;
      if (rg_pd_we | rg_pd_re) begin
        pd_tb_addr_q <= rg_pd_addr;
      end
      if (rg_pd_we) begin
        pd_tb_wdata_q <= rg_pd_wdata[COEF_W-1:0];
      end
    end
  end

  // TABLE DECODE
  wire pd_in_cell1 = (pd_tb_addr_q >= WORD_CELL1) && (pd_tb_addr_q < WORD_CELL2);
  wire pd_in_cell2 = (pd_tb_addr_q >= WORD_CELL2) && (pd_tb_addr_q < WORD_SEG);
  wire pd_in_seg = (pd_tb_addr_q >= WORD_SEG) && (pd_tb_addr_q < WORD_END);
  wire [1:0] pd_seg_field = pd_tb_addr_q[1:0];
  wire [3:0] pd_seg_onehot = 4'b0001 << pd_seg_field;
  wire [TB_INDEX_W-1:0] pd_tb_index = pd_in_seg ? {2'b00, pd_tb_addr_q[SEG_IDX_W+1:2]} :
      pd_tb_addr_q[TB_INDEX_W-1:0];

  wire pd_cell1_we = pd_tb_we_q & pd_in_cell1;
  wire pd_cell1_re = pd_tb_re_q & pd_in_cell1;
  wire pd_cell2_we = pd_tb_we_q & pd_in_cell2;
  wire pd_cell2_re = pd_tb_re_q & pd_in_cell2;
  wire [3:0] pd_seg_we = {4{pd_tb_we_q & pd_in_seg}} & pd_seg_onehot;
  wire [3:0] pd_seg_re = {4{pd_tb_re_q & pd_in_seg}} & pd_seg_onehot;
  wire [CELL1_W-1:0] pd_cell_wdata = pd_in_cell1 ?
      {pd_tb_wdata_q[CELL1_ARAIL_LSB+:ARAIL1_W], pd_tb_wdata_q[CELL1_RAIL_LSB+:RAIL_W]} :
      {{(CELL1_W - ARAIL2_W) {1'b0}}, pd_tb_wdata_q[ARAIL2_W-1:0]};

  // GATED CLOCK
  // Every term below needs a gated edge at the end of the next cycle. The
  // enable flop is therefore set just in time, and the hold counts from the
  // last edge used.
  wire pd_active = pd_take | rg_pd_we | rg_pd_re | pd_valid_s0 | pd_valid_s1 | pd_valid_s2 |
      pd_valid_s3 | pd_valid_s4 | pd_valid_s5 | pd_valid_s6;
  reg pd_gate_en_q;
  reg [PWR_HOLD_W-1:0] pd_hold_q;
  wire gclk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_gate_en_q <= 1'b0;
      pd_hold_q <= {PWR_HOLD_W{1'b0}};
    end else begin
      pd_gate_en_q <= pd_active | (pd_hold_q != {PWR_HOLD_W{1'b0}});
      if (pd_active) begin
        pd_hold_q <= cfg_gate_hold;
      end else if (pd_hold_q != {PWR_HOLD_W{1'b0}}) begin
        pd_hold_q <= pd_hold_q - 1'b1;
      end
    end
  end

  els_clk_gate u_gate (
      .clk    (clk),
      .en     (pd_gate_en_q),
      .test_en(dft_cg_enable),
      .gclk   (gclk)
  );

  // REQUEST DATA ALONG THE PIPELINE
  reg [META_W-1:0] pd_meta_s1;
  reg [META_W-1:0] pd_meta_s2;
  reg [META_W-1:0] pd_meta_s3;
  reg [META_W-1:0] pd_meta_s4;
  reg [META_W-1:0] pd_meta_s5;
  reg [META_W-1:0] pd_meta_s6;
  reg [META_W-1:0] pd_meta_s7;
  reg [META_W-1:0] pd_meta_s8;

  always @(posedge gclk) begin
    pd_meta_s1 <= pd_meta_s0;
    pd_meta_s2 <= pd_meta_s1;
    pd_meta_s3 <= pd_meta_s2;
    pd_meta_s4 <= pd_meta_s3;
    pd_meta_s5 <= pd_meta_s4;
    pd_meta_s6 <= pd_meta_s5;
    pd_meta_s7 <= pd_meta_s6;
    pd_meta_s8 <= pd_meta_s7;
  end

  // SEGMENT INDEX ENCODER
  wire [SEG_IDX_W-1:0] pd_index_s3;
  wire [  CELL1_W-1:0] pd_cell1_rdata;
  wire [ ARAIL2_W-1:0] pd_cell2_rdata;

  els_pred_sie u_sie (
      .gclk        (gclk),
      .cell1_rd_s0 (pd_valid_s0 & pd_en_q),
      .code_high_s0(pd_meta_s0[TEMP_W-1:3]),
      .cell2_rd_s1 (pd_valid_s1 & pd_en_q),
      .code_low_s1 (pd_meta_s1[2:0]),
      .index_s3    (pd_index_s3),
      .tb_cell1_we (pd_cell1_we),
      .tb_cell1_re (pd_cell1_re),
      .tb_cell2_we (pd_cell2_we),
      .tb_cell2_re (pd_cell2_re),
      .tb_index    (pd_tb_index),
      .tb_wdata    (pd_cell_wdata),
      .cell1_rdata (pd_cell1_rdata),
      .cell2_rdata (pd_cell2_rdata)
  );

  // EVALUATOR
  wire [  PRED_W-1:0] pd_value_s8;
  wire [  COEF_W-1:0] pd_c0_rdata;
  wire [  COEF_W-1:0] pd_c1_rdata;
  wire [  COEF_W-1:0] pd_c2_rdata;
  wire [SEG_LG_W-1:0] pd_lg_rdata;

  els_pred_eval u_eval (
      .gclk        (gclk),
      .seg_rd_s3   (pd_valid_s3 & pd_en_q),
      .index_s3    (pd_index_s3),
      .code_s3     (pd_meta_s3[TEMP_W-1:0]),
      .c1_rd_s4    (pd_valid_s4 & pd_en_q),
      .c0_rd_s6    (pd_valid_s6 & pd_en_q),
      .value_s8    (pd_value_s8),
      .tb_seg_we   (pd_seg_we),
      .tb_seg_re   (pd_seg_re),
      .tb_index    (pd_tb_index[SEG_IDX_W-1:0]),
      .tb_wdata    (pd_tb_wdata_q),
      .seg_c0_rdata(pd_c0_rdata),
      .seg_c1_rdata(pd_c1_rdata),
      .seg_c2_rdata(pd_c2_rdata),
      .seg_lg_rdata(pd_lg_rdata)
  );

  // PRED_OUT
  reg [PRED_W-1:0] pd_out_value_q;
  reg [TEMP_W-1:0] pd_out_code_q;
  reg pd_out_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_out_value_q <= {PRED_W{1'b0}};
      pd_out_code_q  <= {TEMP_W{1'b0}};
      pd_out_valid_q <= 1'b0;
    end else if (pd_valid_s8 && pd_meta_s8[META_W-1] == SRC_SENSOR) begin
      pd_out_value_q <= pd_value_s8;
      pd_out_code_q  <= pd_meta_s8[TEMP_W-1:0];
      pd_out_valid_q <= 1'b1;
    end
  end

  // READ DATA
  // The select and the register word are taken with the table read, so the
  // answer holds until the next read.
  reg [RSEL_W-1:0] pd_rsel_q;
  reg [APB_DATA_W-1:0] pd_reg_rdata_q;
  reg [APB_DATA_W-1:0] pd_rdata_mux;
  wire [APB_DATA_W-1:0] pd_out_word = {
    pd_out_valid_q, {(OUT_VALID - OUT_CODE_LSB - TEMP_W) {1'b0}}, pd_out_code_q, pd_out_value_q
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_rsel_q <= RSEL_REG;
      pd_reg_rdata_q <= {APB_DATA_W{1'b0}};
    end else if (pd_tb_re_q) begin
      pd_rsel_q <= pd_in_cell1 ? RSEL_CELL1 : pd_in_cell2 ? RSEL_CELL2 :
          !pd_in_seg ? RSEL_REG : (pd_seg_field == 2'd0) ? RSEL_C0 :
          (pd_seg_field == 2'd1) ? RSEL_C1 : (pd_seg_field == 2'd2) ? RSEL_C2 : RSEL_LG;
      pd_reg_rdata_q <= (pd_tb_addr_q == WORD_CTRL) ? {{(APB_DATA_W - 1) {1'b0}}, rg_pd_en} :
          (pd_tb_addr_q == WORD_OUT) ? pd_out_word : {APB_DATA_W{1'b0}};
    end
  end

  always @(*) begin
    case (pd_rsel_q)
      RSEL_CELL1: begin
        pd_rdata_mux = {APB_DATA_W{1'b0}};
        pd_rdata_mux[CELL1_RAIL_LSB+:RAIL_W] = pd_cell1_rdata[RAIL_W-1:0];
        pd_rdata_mux[CELL1_ARAIL_LSB+:ARAIL1_W] = pd_cell1_rdata[CELL1_W-1:RAIL_W];
      end
      RSEL_CELL2: pd_rdata_mux = {{(APB_DATA_W - ARAIL2_W) {1'b0}}, pd_cell2_rdata};
      RSEL_C0: pd_rdata_mux = {{(APB_DATA_W - COEF_W) {1'b0}}, pd_c0_rdata};
      RSEL_C1: pd_rdata_mux = {{(APB_DATA_W - COEF_W) {1'b0}}, pd_c1_rdata};
      RSEL_C2: pd_rdata_mux = {{(APB_DATA_W - COEF_W) {1'b0}}, pd_c2_rdata};
      RSEL_LG: pd_rdata_mux = {{(APB_DATA_W - SEG_LG_W) {1'b0}}, pd_lg_rdata};
      default: pd_rdata_mux = pd_reg_rdata_q;
    endcase
  end

  // OUTPUTS
  assign pd_rdata = pd_rdata_mux;
  assign pd_valid = pd_valid_s8;
  assign pd_src = pd_meta_s8[META_W-1];
  assign pd_ch = pd_meta_s8[META_W-2];
  assign pd_tag = pd_meta_s8[META_W-3];
  assign pd_code = pd_meta_s8[TEMP_W-1:0];
  assign pd_value = pd_value_s8;
  assign pd_reload = pd_reload_q;
  assign pd_last_code = pd_last_code_q;
  assign pd_last_valid = pd_last_valid_q;
  assign pd_gate_en = pd_gate_en_q;

endmodule
