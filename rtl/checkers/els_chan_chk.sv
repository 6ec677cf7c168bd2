// Assertions for the channel wrapper's datapath clock gate.
module els_chan_chk (
    clk,
    rst_n,
    sc_idle,
    sq_idle,
    rp_drained,
    wb_push,
    rb_pop,
    sq_rp_push,
    sq_wp_push,
    ch_gate_en
);

  input logic clk;
  input logic rst_n;
  input logic sc_idle;
  input logic sq_idle;
  input logic rp_drained;
  input logic wb_push;
  input logic rb_pop;
  input logic sq_rp_push;
  input logic sq_wp_push;
  input logic ch_gate_en;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // GATE OPEN WHILE THE CHANNEL HAS WORK
  a_gate_queue :
  assert property (!sc_idle |-> ch_gate_en);
  a_gate_op :
  assert property (!sq_idle || !rp_drained |-> ch_gate_en);
  a_gate_buffers :
  assert property (wb_push || rb_pop |-> ch_gate_en);

  // GATE OPEN A CYCLE BEFORE A DESCRIPTOR PUSH
  a_gate_ahead :
  assert property (sq_rp_push || sq_wp_push |-> $past(ch_gate_en));

endmodule

bind els_chan els_chan_chk u_chk (.*);
