// Assertions for the read path.
module els_rdp_chk (
    clk,
    rst_n,
    sq_rp_push,
    op_full,
    rp_rx_valid_s1,
    rp_hold_q,
    chg0,
    chg1,
    bytes_ok,
    word_out,
    dest_rbuf,
    rp_pushed_q,
    rp_rsv_q,
    rp_cpl_valid,
    rp_rel_valid,
    rp_rel_words,
    rp_end_seen_q,
    rp_words_q,
    rp_periods_q,
    rp_state_q,
    rp_flush_q,
    rp_burst_q,
    rp_tmo_ext_q,
    sq_rb_lat_long,
    rp_carry_q,
    settle_cut
);

  `include "els_defs.vh"

  localparam integer PER_W = 13;

  input logic clk;
  input logic rst_n;
  input logic sq_rp_push;
  input logic op_full;
  input logic rp_rx_valid_s1;
  input logic rp_hold_q;
  input logic chg0;
  input logic chg1;
  input logic bytes_ok;
  input logic word_out;
  input logic dest_rbuf;
  input logic [BUF_CNT_W-1:0] rp_pushed_q;
  input logic [BUF_CNT_W-1:0] rp_rsv_q;
  input logic rp_cpl_valid;
  input logic rp_rel_valid;
  input logic [BUF_CNT_W-1:0] rp_rel_words;
  input logic rp_end_seen_q;
  input logic [PER_W-1:0] rp_words_q;
  input logic [PER_W-1:0] rp_periods_q;
  input logic [1:0] rp_state_q;
  input logic rp_flush_q;
  input logic rp_burst_q;
  input logic rp_tmo_ext_q;
  input logic sq_rb_lat_long;
  input logic rp_carry_q;
  input logic settle_cut;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_op_room :
  assert property (sq_rp_push |-> !op_full);
  a_serializer_free :
  assert property (rp_hold_q |-> !((chg0 || chg1) && bytes_ok));
  a_push_in_reservation :
  assert property (word_out && dest_rbuf |-> rp_pushed_q < rp_rsv_q);
  a_release_with_cpl :
  assert property (rp_rel_valid |-> rp_cpl_valid && (rp_rel_words != '0));
  a_words_within_burst :
  assert property (rp_end_seen_q |-> rp_words_q <= rp_periods_q);
  a_state_legal :
  assert property (rp_state_q != 2'd3);
  a_flush_after_words :
  assert property (rp_flush_q |-> !rp_rx_valid_s1);
  a_second_count_only_long :
  assert property (rp_tmo_ext_q && rp_burst_q |-> sq_rb_lat_long);
  a_carry_from_cut :
  assert property ($rose(rp_carry_q) |-> $past(settle_cut));

endmodule

bind els_rdp els_rdp_chk u_chk (.*);
