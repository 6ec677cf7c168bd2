// Pointer, count and head-stage control shared by the read and write buffers.
module els_fifo_ctrl (
    clk,
    rst_n,
    push_req,
    pop_req,
    fc_push,
    fc_pop,
    fc_ram_rd,
    fc_wr_ptr_q,
    fc_rd_ptr_q,
    fc_count_q,
    fc_out_valid_q,
    fc_full,
    fc_empty
);

  `include "els_defs.vh"

  localparam [BUF_CNT_W-1:0] FULL_COUNT = BUF_DEPTH[BUF_CNT_W-1:0];
  localparam [BUF_CNT_W-1:0] ZERO_COUNT = {BUF_CNT_W{1'b0}};
  localparam [BUF_CNT_W-1:0] ONE_COUNT = {{(BUF_CNT_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  // REQUESTS
  input wire push_req;
  input wire pop_req;

  // RAM CONTROL AND STATE
  output wire fc_push;
  output wire fc_pop;
  output wire fc_ram_rd;
  output reg [BUF_AW-1:0] fc_wr_ptr_q;
  output reg [BUF_AW-1:0] fc_rd_ptr_q;  // next RAM word to move to the output stage
  output reg [BUF_CNT_W-1:0] fc_count_q;  // words held, RAM and output stage
  output reg fc_out_valid_q;
  output wire fc_full;
  output wire fc_empty;

  reg [BUF_CNT_W-1:0] fc_ram_count_q;  // words still in the RAM only

  // HANDSHAKES
  assign fc_full = (fc_count_q == FULL_COUNT);
  assign fc_empty = (fc_count_q == ZERO_COUNT);
  assign fc_push = push_req & ~fc_full;
  assign fc_pop = pop_req & fc_out_valid_q;

  // The RAM output register is the head stage, so a read is issued only when
  // that stage is empty or being popped.
  assign fc_ram_rd = (fc_ram_count_q != ZERO_COUNT) & (~fc_out_valid_q | fc_pop);

  // POINTERS AND COUNTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_wr_ptr_q <= {BUF_AW{1'b0}};
      fc_rd_ptr_q <= {BUF_AW{1'b0}};
      fc_count_q <= ZERO_COUNT;
      fc_ram_count_q <= ZERO_COUNT;
      fc_out_valid_q <= 1'b0;
    end else begin
      if (fc_push) begin
        fc_wr_ptr_q <= fc_wr_ptr_q + 1'b1;
      end
      if (fc_ram_rd) begin
        fc_rd_ptr_q <= fc_rd_ptr_q + 1'b1;
      end
      if (fc_push & ~fc_pop) begin
        fc_count_q <= fc_count_q + ONE_COUNT;
      end else if (fc_pop & ~fc_push) begin
        fc_count_q <= fc_count_q - ONE_COUNT;
      end
      if (fc_push & ~fc_ram_rd) begin
        fc_ram_count_q <= fc_ram_count_q + ONE_COUNT;
      end else if (fc_ram_rd & ~fc_push) begin
        fc_ram_count_q <= fc_ram_count_q - ONE_COUNT;
      end
      if (fc_ram_rd) begin
        fc_out_valid_q <= 1'b1;
      end else if (fc_pop) begin
        fc_out_valid_q <= 1'b0;
      end
    end
  end

endmodule
