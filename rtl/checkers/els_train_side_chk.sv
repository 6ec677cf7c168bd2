// Assertions for one side of the confirming sweep.
module els_train_side_chk (
    clk,
    rst_n,
    sd_init,
    sd_take,
    sd_last,
    sd_all_done,
    sd_seen_q,
    sd_done_q
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic sd_init;
  input logic sd_take;
  input logic sd_last;
  input logic sd_all_done;
  input logic [DQ_BITS-1:0] sd_seen_q;
  input logic [DQ_BITS-1:0] sd_done_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // CLEARING
  a_init_alone :
  assert property (!(sd_init && sd_take));
  a_init_clears :
  assert property (sd_init |=> sd_done_q == '0 && sd_seen_q == '0);

  // EDGES
  a_done_sticky :
  assert property (!sd_init |=> (sd_done_q & $past(sd_done_q)) == $past(sd_done_q));
  a_seen_sticky :
  assert property (!sd_init |=> (sd_seen_q & $past(sd_seen_q)) == $past(sd_seen_q));
  a_done_after_pass :
  assert property ((sd_done_q & ~sd_seen_q) == '0);
  a_done_on_last_read :
  assert property (!(sd_take && sd_last) && !sd_init |=> $stable(sd_done_q));
  a_all_done :
  assert property (sd_take && sd_last && sd_all_done |=> &sd_done_q);

  c_all_done :
  cover property (sd_take && sd_last && sd_all_done);

endmodule

bind els_train_side els_train_side_chk u_chk (.*);
