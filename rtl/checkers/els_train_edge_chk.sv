// Assertions for the step-1 edge search of the strobe sweep.
module els_train_edge_chk (
    clk,
    rst_n,
    eg_init,
    eg_take,
    eg_done_q,
    eg_all_done
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic eg_init;
  input logic eg_take;
  input logic [DQ_BITS-1:0] eg_done_q;
  input logic eg_all_done;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_init_alone :
  assert property (!(eg_init && eg_take));
  a_init_clears :
  assert property (eg_init |=> eg_done_q == '0);
  a_done_sticky :
  assert property (!eg_init |=> (eg_done_q & $past(eg_done_q)) == $past(eg_done_q));
  a_done_only_on_take :
  assert property (!eg_take && !eg_init |=> $stable(eg_done_q));
  a_all_done_sticky :
  assert property (eg_take && eg_all_done |=> &eg_done_q);

  c_all_done :
  cover property (eg_take && eg_all_done);

endmodule

bind els_train_edge els_train_edge_chk u_chk (.*);
