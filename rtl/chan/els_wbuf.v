// Write buffer: 128-word data FIFO with byte strobes behind the RAM wrapper.
module els_wbuf (
    clk,
    gclk,
    rst_n,
    sp_push,
    sp_data,
    sp_strb,
    wb_ready,
    wp_pop,
    wb_rd_valid,
    wb_rd_data,
    wb_rd_strb,
    wb_empty
);

  `include "els_defs.vh"

  input wire clk;
  input wire gclk;
  input wire rst_n;

  // PACKED WORDS FROM THE SYSTEM PORT
  input wire sp_push;
  input wire [AXI_DATA_W-1:0] sp_data;
  input wire [AXI_STRB_W-1:0] sp_strb;
  output wire wb_ready;

  // HEAD WORD TO THE WRITE PATH
  input wire wp_pop;
  output wire wb_rd_valid;
  output wire [AXI_DATA_W-1:0] wb_rd_data;
  output wire [AXI_STRB_W-1:0] wb_rd_strb;
  output wire wb_empty;

  localparam [BUF_CNT_W-1:0] FULL_COUNT = BUF_DEPTH[BUF_CNT_W-1:0];
  localparam [BUF_CNT_W-1:0] ZERO_COUNT = {BUF_CNT_W{1'b0}};
  localparam [BUF_CNT_W-1:0] ONE_COUNT = {{(BUF_CNT_W - 1) {1'b0}}, 1'b1};

  reg [BUF_AW-1:0] wb_wr_ptr_q;
  reg [BUF_AW-1:0] wb_rd_ptr_q;  // next RAM word to move to the output stage
  reg [BUF_CNT_W-1:0] wb_count_q;  // words held, RAM and output stage
  reg [BUF_CNT_W-1:0] wb_ram_count_q;  // words still in the RAM only
  reg wb_out_valid_q;

  // HANDSHAKES
  wire wb_push = sp_push & (wb_count_q != FULL_COUNT);
  wire wb_pop = wp_pop & wb_out_valid_q;

  // The RAM output register is the head stage, so a read is issued only when
  // that stage is empty or being popped.
  wire wb_ram_rd = (wb_ram_count_q != ZERO_COUNT) & (~wb_out_valid_q | wb_pop);

  // POINTERS AND COUNTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_wr_ptr_q <= {BUF_AW{1'b0}};
      wb_rd_ptr_q <= {BUF_AW{1'b0}};
      wb_count_q <= ZERO_COUNT;
      wb_ram_count_q <= ZERO_COUNT;
      wb_out_valid_q <= 1'b0;
    end else begin
      if (wb_push) begin
        wb_wr_ptr_q <= wb_wr_ptr_q + 1'b1;
      end
      if (wb_ram_rd) begin
        wb_rd_ptr_q <= wb_rd_ptr_q + 1'b1;
      end
      if (wb_push & ~wb_pop) begin
        wb_count_q <= wb_count_q + ONE_COUNT;
      end else if (wb_pop & ~wb_push) begin
        wb_count_q <= wb_count_q - ONE_COUNT;
      end
      if (wb_push & ~wb_ram_rd) begin
        wb_ram_count_q <= wb_ram_count_q + ONE_COUNT;
      end else if (wb_ram_rd & ~wb_push) begin
        wb_ram_count_q <= wb_ram_count_q - ONE_COUNT;
      end
      if (wb_ram_rd) begin
        wb_out_valid_q <= 1'b1;
      end else if (wb_pop) begin
        wb_out_valid_q <= 1'b0;
      end
    end
  end

  // STORAGE
  els_ram_1r1w #(
      .DEPTH (BUF_DEPTH),
      .ADDR_W(BUF_AW),
      .DATA_W(AXI_DATA_W)
  ) u_data_ram (
      .clk    (gclk),
      .wr_en  (wb_push),
      .wr_addr(wb_wr_ptr_q),
      .wr_data(sp_data),
      .rd_en  (wb_ram_rd),
      .rd_addr(wb_rd_ptr_q),
      .rd_data(wb_rd_data)
  );

  els_ram_1r1w #(
      .DEPTH (BUF_DEPTH),
      .ADDR_W(BUF_AW),
      .DATA_W(AXI_STRB_W)
  ) u_strb_ram (
      .clk    (gclk),
      .wr_en  (wb_push),
      .wr_addr(wb_wr_ptr_q),
      .wr_data(sp_strb),
      .rd_en  (wb_ram_rd),
      .rd_addr(wb_rd_ptr_q),
      .rd_data(wb_rd_strb)
  );

  // OUTPUTS
  assign wb_ready = (wb_count_q != FULL_COUNT);
  assign wb_rd_valid = wb_out_valid_q;
  assign wb_empty = (wb_count_q == ZERO_COUNT);

endmodule
