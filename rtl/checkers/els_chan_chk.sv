// Assertions for the channel wrapper's datapath clock gate.
module els_chan_chk (
    clk,
    rst_n,
    sc_idle,
    sq_idle,
    rp_drained,
    wb_load,
    wb_push,
    wb_ready,
    wb_empty,
    rb_empty,
    rb_pop,
    sq_rp_push,
    sq_wp_push,
    phy_rx_valid,
    rp_push,
    rp_rel_valid,
    rp_cmp_valid,
    rp_cpl_valid,
    rp_timeout,
    xw_valid,
    ch_gate_en
);

  input logic clk;
  input logic rst_n;
  input logic sc_idle;
  input logic sq_idle;
  input logic rp_drained;
  input logic wb_load;
  input logic wb_push;
  input logic wb_ready;
  input logic wb_empty;
  input logic rb_empty;
  input logic rb_pop;
  input logic sq_rp_push;
  input logic sq_wp_push;
  input logic phy_rx_valid;
  input logic rp_push;
  input logic rp_rel_valid;
  input logic rp_cmp_valid;
  input logic rp_cpl_valid;
  input logic rp_timeout;
  input logic xw_valid;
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
  a_gate_stored :
  assert property (!wb_empty || !rb_empty |-> ch_gate_en);

  // GATE OPEN A CYCLE BEFORE A DESCRIPTOR PUSH
  a_gate_ahead :
  assert property (sq_rp_push || sq_wp_push |-> $past(ch_gate_en));

  // WRITE WORDS ANNOUNCED A CYCLE AHEAD
  // The port may push without a new announcement only a word that waited for a full buffer.
  a_load_ahead :
  assert property (wb_push |-> $past(wb_load || !wb_ready));

  // PHY RETURN AND READ PATH PULSES
  // A returned word is taken into the read path's input stage, which needs one more edge to
  // clear. Every read path output pulse needs the edge that ends it.
  a_gate_return :
  assert property (phy_rx_valid |-> ch_gate_en ##1 ch_gate_en);
  a_gate_pulses :
  assert property (rp_push || rp_rel_valid || rp_cmp_valid || rp_cpl_valid || rp_timeout || xw_valid
                   |-> ch_gate_en);

endmodule

bind els_chan els_chan_chk u_chk (.*);
