// Segment table and second-order Horner evaluator of the predictor.
module els_pred_eval (
    gclk,
    seg_rd_s3,
    index_s3,
    code_s3,
    c1_rd_s4,
    c0_rd_s6,
    value_s8,
    tb_seg_we,
    tb_seg_re,
    tb_index,
    tb_wdata,
    seg_c0_rdata,
    seg_c1_rdata,
    seg_c2_rdata,
    seg_lg_rdata
);

  `include "els_defs.vh"

  localparam integer PROD_W = COEF_W + TEMP_W + 1;
  localparam integer RND_SHIFT = 11;  // both products drop 11 fraction bits
  localparam integer SUM_W = COEF_W + 1;
  localparam integer FIELD_C0 = 0;
  localparam integer FIELD_C1 = 1;
  localparam integer FIELD_C2 = 2;
  localparam integer FIELD_LG = 3;

  input wire gclk;

  // PIPELINE
  input wire seg_rd_s3;
  input wire [SEG_IDX_W-1:0] index_s3;
  input wire [TEMP_W-1:0] code_s3;
  input wire c1_rd_s4;
  input wire c0_rd_s6;
  output wire [PRED_W-1:0] value_s8;

  // TABLE ACCESS
  input wire [3:0] tb_seg_we;  // one per field: C0, C1, C2, LG
  input wire [3:0] tb_seg_re;
  input wire [SEG_IDX_W-1:0] tb_index;
  input wire [COEF_W-1:0] tb_wdata;
  output wire [COEF_W-1:0] seg_c0_rdata;
  output wire [COEF_W-1:0] seg_c1_rdata;
  output wire [COEF_W-1:0] seg_c2_rdata;
  output wire [SEG_LG_W-1:0] seg_lg_rdata;

  reg [SEG_IDX_W-1:0] pd_index_s4;
  reg [SEG_IDX_W-1:0] pd_index_s5;
  reg [SEG_IDX_W-1:0] pd_index_s6;
  reg [TEMP_W-1:0] pd_d_s4;
  reg [TEMP_W-1:0] pd_d_s5;
  reg [TEMP_W-1:0] pd_d_s6;
  reg signed [PROD_W-1:0] pd_t_s5;
  reg signed [COEF_W-1:0] pd_u_s6;
  reg signed [PROD_W-1:0] pd_v_s7;
  reg [PRED_W-1:0] pd_y_s8;

  // SEGMENT TABLE
  // Four narrow arrays rather than one wide word, so that every coefficient
  // register can be written alone. C1 and C0 are read in the stage before use.
  // LG is held in flops, so the offset mask is formed in stage 3 and the RAM
  // output of stage 4 drives only the multiply.
  reg [SEG_NUM*SEG_LG_W-1:0] pd_lg_q;
  reg [SEG_LG_W-1:0] pd_lg_rdata_q;

  always @(posedge gclk) begin
    if (tb_seg_we[FIELD_LG]) begin
      pd_lg_q[tb_index*SEG_LG_W+:SEG_LG_W] <= tb_wdata[SEG_LG_W-1:0];
    end
    if (tb_seg_re[FIELD_LG]) begin
      pd_lg_rdata_q <= pd_lg_q[tb_index*SEG_LG_W+:SEG_LG_W];
    end
  end

  assign seg_lg_rdata = pd_lg_rdata_q;

  wire [SEG_IDX_W-1:0] pd_c2_addr = tb_seg_re[FIELD_C2] ? tb_index : index_s3;
  wire [SEG_IDX_W-1:0] pd_c1_addr = tb_seg_re[FIELD_C1] ? tb_index : pd_index_s4;
  wire [SEG_IDX_W-1:0] pd_c0_addr = tb_seg_re[FIELD_C0] ? tb_index : pd_index_s6;

  els_ram_1r1w #(
      .DEPTH (SEG_NUM),
      .ADDR_W(SEG_IDX_W),
      .DATA_W(COEF_W)
  ) u_seg_c2 (
      .clk    (gclk),
      .wr_en  (tb_seg_we[FIELD_C2]),
      .wr_addr(tb_index),
      .wr_data(tb_wdata),
      .rd_en  (seg_rd_s3 | tb_seg_re[FIELD_C2]),
      .rd_addr(pd_c2_addr),
      .rd_data(seg_c2_rdata)
  );

  els_ram_1r1w #(
      .DEPTH (SEG_NUM),
      .ADDR_W(SEG_IDX_W),
      .DATA_W(COEF_W)
  ) u_seg_c1 (
      .clk    (gclk),
      .wr_en  (tb_seg_we[FIELD_C1]),
      .wr_addr(tb_index),
      .wr_data(tb_wdata),
      .rd_en  (c1_rd_s4 | tb_seg_re[FIELD_C1]),
      .rd_addr(pd_c1_addr),
      .rd_data(seg_c1_rdata)
  );

  els_ram_1r1w #(
      .DEPTH (SEG_NUM),
      .ADDR_W(SEG_IDX_W),
      .DATA_W(COEF_W)
  ) u_seg_c0 (
      .clk    (gclk),
      .wr_en  (tb_seg_we[FIELD_C0]),
      .wr_addr(tb_index),
      .wr_data(tb_wdata),
      .rd_en  (c0_rd_s6 | tb_seg_re[FIELD_C0]),
      .rd_addr(pd_c0_addr),
      .rd_data(seg_c0_rdata)
  );

  // OFFSET INSIDE THE SEGMENT
  // Segments start on a multiple of their width, so X - S is X with the bits
  // at and above log2 width cleared, as in Numerical Function Generators Using
  // Edge-Valued Binary Decision Diagrams, section IV. A width code above 10
  // keeps every bit.
  wire [SEG_LG_W-1:0] pd_lg_s3 = pd_lg_q[index_s3*SEG_LG_W+:SEG_LG_W];
  wire [TEMP_W-1:0] pd_mask_s3 = ~({TEMP_W{1'b1}} << pd_lg_s3);

  wire [TEMP_W-1:0] pd_d_s3 = code_s3 & pd_mask_s3;

  // FIRST PRODUCT AND C1 TERM
  wire signed [PROD_W-1:0] pd_t_s4 = $signed(seg_c2_rdata) * $signed({1'b0, pd_d_s4});

  // Rounding adds half an LSB before the shift, which is the dropped top
  // fraction bit used as the carry-in of the same adder.
  wire signed [SUM_W-1:0] pd_t_rnd_s5 = {pd_t_s5[PROD_W-1], pd_t_s5[PROD_W-1:RND_SHIFT]};
  wire signed [SUM_W-1:0] pd_u_sum_s5 = $signed(
      {seg_c1_rdata[COEF_W-1], seg_c1_rdata}
  ) + pd_t_rnd_s5 + $signed(
      {{(SUM_W - 1) {1'b0}}, pd_t_s5[RND_SHIFT-1]}
  );

  // Both addends are 18-bit values, so the 19-bit sum never wraps and the
  // bits above the result width show an overflow and its sign.
  wire pd_u_sign_s5 = pd_u_sum_s5[SUM_W-1];
  wire pd_u_over_s5 = pd_u_sign_s5 ^ pd_u_sum_s5[COEF_W-1];
  wire signed [COEF_W-1:0] pd_u_s5 = pd_u_over_s5 ? {pd_u_sign_s5, {(COEF_W - 1) {~pd_u_sign_s5}}} :
      pd_u_sum_s5[COEF_W-1:0];

  // SECOND PRODUCT AND C0 TERM
  wire signed [PROD_W-1:0] pd_v_s6 = pd_u_s6 * $signed({1'b0, pd_d_s6});

  wire signed [SUM_W-1:0] pd_v_rnd_s7 = {pd_v_s7[PROD_W-1], pd_v_s7[PROD_W-1:RND_SHIFT]};
  wire signed [SUM_W-1:0] pd_y_sum_s7 = $signed(
      {seg_c0_rdata[COEF_W-1], seg_c0_rdata}
  ) + pd_v_rnd_s7 + $signed(
      {{(SUM_W - 1) {1'b0}}, pd_v_s7[RND_SHIFT-1]}
  );

  wire pd_y_sign_s7 = pd_y_sum_s7[SUM_W-1];
  wire [SUM_W-PRED_W:0] pd_y_top_s7 = pd_y_sum_s7[SUM_W-1:PRED_W-1];
  wire pd_y_over_s7 = (pd_y_top_s7 != {(SUM_W - PRED_W + 1) {pd_y_sign_s7}});
  wire [PRED_W-1:0] pd_y_s7 = pd_y_over_s7 ? {pd_y_sign_s7, {(PRED_W - 1) {~pd_y_sign_s7}}} :
      pd_y_sum_s7[PRED_W-1:0];

  // STAGE REGISTERS
  always @(posedge gclk) begin
    pd_index_s4 <= index_s3;
    pd_d_s4 <= pd_d_s3;
    pd_index_s5 <= pd_index_s4;
    pd_d_s5 <= pd_d_s4;
    pd_t_s5 <= pd_t_s4;
    pd_index_s6 <= pd_index_s5;
    pd_d_s6 <= pd_d_s5;
    pd_u_s6 <= pd_u_s5;
    pd_v_s7 <= pd_v_s6;
    pd_y_s8 <= pd_y_s7;
  end

  assign value_s8 = pd_y_s8;

endmodule
