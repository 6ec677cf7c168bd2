// Assertions for the write buffer.
module els_wbuf_chk (
    clk,
    rst_n,
    sp_push,
    wb_ready,
    wp_pop,
    wb_rd_valid,
    wb_rd_data,
    wb_rd_strb,
    wb_empty,
    wb_count_q,
    wb_ram_count_q,
    wb_out_valid_q
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic sp_push;
  input logic wb_ready;
  input logic wp_pop;
  input logic wb_rd_valid;
  input logic [AXI_DATA_W-1:0] wb_rd_data;
  input logic [AXI_STRB_W-1:0] wb_rd_strb;
  input logic wb_empty;
  input logic [BUF_CNT_W-1:0] wb_count_q;
  input logic [BUF_CNT_W-1:0] wb_ram_count_q;
  input logic wb_out_valid_q;

  localparam [BUF_CNT_W-1:0] FULL_COUNT = BUF_DEPTH[BUF_CNT_W-1:0];
  localparam [BUF_CNT_W-1:0] ZERO_COUNT = '0;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // HANDSHAKES
  a_push_not_full :
  assert property (sp_push |-> wb_ready);
  a_pop_not_empty :
  assert property (wp_pop |-> wb_rd_valid);
  a_head_stable :
  assert property (wb_rd_valid && !wp_pop |=> wb_rd_valid && $stable(
      wb_rd_data
  ) && $stable(
      wb_rd_strb
  ));

  // COUNTS
  a_count_range :
  assert property (wb_count_q <= FULL_COUNT);
  a_count_split :
  assert property (wb_count_q == wb_ram_count_q + {{(BUF_CNT_W - 1) {1'b0}}, wb_out_valid_q});
  a_empty_flag :
  assert property (wb_empty == (wb_count_q == ZERO_COUNT));

endmodule

bind els_wbuf els_wbuf_chk u_chk (.*);
