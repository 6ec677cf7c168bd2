// Assertions for the write path.
module els_wrp_chk (
    clk,
    rst_n,
    wp_pop,
    wb_rd_valid,
    sq_wp_push,
    op_full,
    sq_wp_take,
    wp_active_q,
    word_empty,
    word_pop,
    wp_left_q
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic wp_pop;
  input logic wb_rd_valid;
  input logic sq_wp_push;
  input logic op_full;
  input logic sq_wp_take;
  input logic wp_active_q;
  input logic word_empty;
  input logic word_pop;
  input logic [LEN_W:0] wp_left_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_pop_not_empty :
  assert property (wp_pop |-> wb_rd_valid);
  a_op_room :
  assert property (sq_wp_push |-> !op_full);
  a_take_has_data :
  assert property (sq_wp_take |-> wp_active_q && !word_empty);
  a_word_pop_has_word :
  assert property (word_pop |-> !word_empty);
  a_left_positive :
  assert property (wp_active_q |-> wp_left_q != '0);

endmodule

bind els_wrp els_wrp_chk u_chk (.*);
