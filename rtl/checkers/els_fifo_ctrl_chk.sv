// Assertions on the shared buffer control: counts, flags, pointers and the head stage.
module els_fifo_ctrl_chk (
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
    fc_ram_count_q,
    fc_out_valid_q,
    fc_full,
    fc_empty
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic push_req;
  input logic pop_req;
  input logic fc_push;
  input logic fc_pop;
  input logic fc_ram_rd;
  input logic [BUF_AW-1:0] fc_wr_ptr_q;
  input logic [BUF_AW-1:0] fc_rd_ptr_q;
  input logic [BUF_CNT_W-1:0] fc_count_q;
  input logic [BUF_CNT_W-1:0] fc_ram_count_q;
  input logic fc_out_valid_q;
  input logic fc_full;
  input logic fc_empty;

  localparam [BUF_CNT_W-1:0] FULL_COUNT = BUF_DEPTH[BUF_CNT_W-1:0];
  localparam [BUF_CNT_W-1:0] ZERO_COUNT = '0;
  localparam [BUF_CNT_W-1:0] ONE_COUNT = BUF_CNT_W'(1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // HANDSHAKES
  a_push_taken :
  assert property (fc_push == (push_req && !fc_full));
  a_pop_taken :
  assert property (fc_pop == (pop_req && fc_out_valid_q));
  a_ram_rd_word :
  assert property (fc_ram_rd |-> fc_ram_count_q != ZERO_COUNT);
  a_head_fill :
  assert property (fc_ram_count_q != ZERO_COUNT && (!fc_out_valid_q || fc_pop) |-> fc_ram_rd);

  // COUNTS
  a_count_range :
  assert property (fc_count_q <= FULL_COUNT);
  a_count_split :
  assert property ({1'b0, fc_count_q} == {1'b0, fc_ram_count_q} + {{BUF_CNT_W{1'b0}}, fc_out_valid_q});
  a_count_step :
  assert property (fc_count_q == $past(
      fc_count_q
  ) + BUF_CNT_W'($past(
      fc_push
  )) - BUF_CNT_W'($past(
      fc_pop
  )));
  a_pointers :
  assert property (BUF_AW'(fc_wr_ptr_q - fc_rd_ptr_q) == fc_ram_count_q[BUF_AW-1:0]);
  a_full_flag :
  assert property (fc_full == (fc_count_q == FULL_COUNT));
  a_empty_flag :
  assert property (fc_empty == (fc_count_q == ZERO_COUNT));

  // HEAD STAGE
  // The head register fills first, so the RAM holds at most one word while it is empty
  a_head_first :
  assert property (fc_out_valid_q || fc_ram_count_q <= ONE_COUNT);
  a_head_loading :
  assert property (fc_empty || fc_out_valid_q || fc_ram_rd);

  // COVER
  c_full :
  cover property (fc_full);
  c_push_pop :
  cover property (fc_push && fc_pop);
  c_full_pop :
  cover property (fc_full && fc_pop);
  c_empty_push :
  cover property (fc_empty && fc_push);
  c_last_push_pop :
  cover property (fc_count_q == ONE_COUNT && fc_push && fc_pop);

endmodule

bind els_fifo_ctrl els_fifo_ctrl_chk u_chk (.*);
