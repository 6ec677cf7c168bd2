// Segment index encoder of the predictor, a two-cell LUT cascade with an arail adder.
module els_pred_sie (
    gclk,
    cell1_rd_s0,
    code_high_s0,
    cell2_rd_s1,
    code_low_s1,
    index_s3,
    tb_cell1_we,
    tb_cell1_re,
    tb_cell2_we,
    tb_cell2_re,
    tb_index,
    tb_wdata,
    cell1_rdata,
    cell2_rdata
);

  `include "els_defs.vh"

  localparam integer CODE_LOW_W = 3;  // code bits below the cell 1 address
  localparam integer CELL1_AW = TEMP_W - CODE_LOW_W;
  localparam integer CELL1_W = RAIL_W + ARAIL1_W;
  localparam integer CELL2_AW = RAIL_W + CODE_LOW_W;
  localparam integer TB_INDEX_W = 8;

  input wire gclk;

  // PIPELINE
  input wire cell1_rd_s0;
  input wire [CELL1_AW-1:0] code_high_s0;  // X[9:3]
  input wire cell2_rd_s1;
  input wire [CODE_LOW_W-1:0] code_low_s1;
  output wire [SEG_IDX_W-1:0] index_s3;

  // TABLE ACCESS
  input wire tb_cell1_we;
  input wire tb_cell1_re;
  input wire tb_cell2_we;
  input wire tb_cell2_re;
  input wire [TB_INDEX_W-1:0] tb_index;
  input wire [CELL1_W-1:0] tb_wdata;  // {arail, rail} for cell 1, arail in the low bits for cell 2
  output wire [CELL1_W-1:0] cell1_rdata;
  output wire [ARAIL2_W-1:0] cell2_rdata;

  reg  [ ARAIL1_W-1:0] pd_arail1_s2;
  reg  [SEG_IDX_W-1:0] pd_index_s3;

  // CELL 1
  // The cascade is the EV form of Numerical Function Generators Using
  // Edge-Valued Binary Decision Diagrams, section IV-A.
  wire [ CELL1_AW-1:0] pd_cell1_addr = tb_cell1_re ? tb_index[CELL1_AW-1:0] : code_high_s0;

  els_ram_1r1w #(
      .DEPTH (CELL1_NUM),
      .ADDR_W(CELL1_AW),
      .DATA_W(CELL1_W)
  ) u_cell1 (
      .clk    (gclk),
      .wr_en  (tb_cell1_we),
      .wr_addr(tb_index[CELL1_AW-1:0]),
      .wr_data(tb_wdata),
      .rd_en  (cell1_rd_s0 | tb_cell1_re),
      .rd_addr(pd_cell1_addr),
      .rd_data(cell1_rdata)
  );

  wire [  RAIL_W-1:0] pd_rail_s1 = cell1_rdata[RAIL_W-1:0];
  wire [ARAIL1_W-1:0] pd_arail1_s1 = cell1_rdata[CELL1_W-1:RAIL_W];

  // CELL 2
  wire [CELL2_AW-1:0] pd_cell2_addr = tb_cell2_re ? tb_index : {pd_rail_s1, code_low_s1};

  els_ram_1r1w #(
      .DEPTH (CELL2_NUM),
      .ADDR_W(CELL2_AW),
      .DATA_W(ARAIL2_W)
  ) u_cell2 (
      .clk    (gclk),
      .wr_en  (tb_cell2_we),
      .wr_addr(tb_index),
      .wr_data(tb_wdata[ARAIL2_W-1:0]),
      .rd_en  (cell2_rd_s1 | tb_cell2_re),
      .rd_addr(pd_cell2_addr),
      .rd_data(cell2_rdata)
  );

  wire [ARAIL2_W-1:0] pd_arail2_s2 = cell2_rdata;

  // ARAIL ADDER
  // The index wraps at 64, as the cascade tables are built for a modulo sum.
  always @(posedge gclk) begin
    pd_arail1_s2 <= pd_arail1_s1;
    pd_index_s3  <= pd_arail1_s2 + {{(SEG_IDX_W - ARAIL2_W) {1'b0}}, pd_arail2_s2};
  end

  assign index_s3 = pd_index_s3;

endmodule
