// Assertions for the code moves of the training engine.
module els_train_load_chk (
    clk,
    rst_n,
    ld_store_prep,
    ld_store,
    ld_write_back,
    ld_set_read,
    ld_set_move,
    ld_set_load,
    ld_verify,
    ld_invalidate,
    ld_set_loaded,
    ld_measured,
    tr_ts_we,
    tr_ts_wdata,
    tr_ld_valid,
    tr_ld_shift,
    tr_ld_frac,
    tr_ld_width,
    tr_ld_kref_e,
    tr_ld_kref_l,
    tr_ld_kref_ok,
    tr_ld_move,
    ld_set_q,
    ld_live_kref_ok,
    ld_live_valid,
    vf_move
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ld_store_prep;
  input logic ld_store;
  input logic ld_write_back;
  input logic ld_set_read;
  input logic ld_set_move;
  input logic ld_set_load;
  input logic ld_verify;
  input logic ld_invalidate;
  input logic ld_set_loaded;
  input logic ld_measured;
  input logic tr_ts_we;
  input logic [TSET_W-1:0] tr_ts_wdata;
  input logic tr_ld_valid;
  input logic tr_ld_shift;
  input logic [FRAC_W-1:0] tr_ld_frac;
  input logic [TRK_WIDTH_W-1:0] tr_ld_width;
  input logic [KREF_W-1:0] tr_ld_kref_e;
  input logic [KREF_W-1:0] tr_ld_kref_l;
  input logic tr_ld_kref_ok;
  input logic [EDGE_FX_W-1:0] tr_ld_move;
  input logic [TSET_W-1:0] ld_set_q;
  input logic [1:0] ld_live_kref_ok;
  input logic ld_live_valid;
  input logic [EDGE_FX_W-1:0] vf_move;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [7:0] steps = {
    ld_store_prep,
    ld_store,
    ld_write_back,
    ld_set_read,
    ld_set_move,
    ld_set_load,
    ld_verify,
    ld_invalidate
  };

  a_one_step :
  assert property ($onehot0(steps));
  a_set_write_cause :
  assert property (tr_ts_we |-> $past(
      ld_store || ld_write_back || (ld_invalidate && ld_set_loaded)
  ));
  a_load_cause :
  assert property (tr_ld_valid |-> $past(ld_store || ld_set_load || ld_verify));
  // A training writes its set as it loads, a measurement at the live codes only loads
  a_store_writes_both :
  assert property (ld_store |=> tr_ld_valid && (tr_ts_we == !$past(ld_measured)));
  a_set_moved_in_order :
  assert property (ld_set_move |-> $past(ld_set_read));

  // A set load passes the set's view of the eye as stored. A write-back stores VALID live codes
  // only, with REF_OK only when both references are taken.
  a_set_load_as_stored :
  assert property (ld_set_load |=> tr_ld_valid && !tr_ld_shift &&
      (tr_ld_kref_ok == ld_set_q[TS_REF_OK]) &&
      (tr_ld_frac == ld_set_q[TS_FRAC_LSB+:FRAC_W]) &&
      (tr_ld_width == ld_set_q[TS_WIDTH_LSB+:TRK_WIDTH_W]) &&
      (tr_ld_kref_e == ld_set_q[TS_KREF_E_LSB+:KREF_W]) &&
      (tr_ld_kref_l == ld_set_q[TS_KREF_L_LSB+:KREF_W]));
  a_write_back_valid :
  assert property (ld_write_back |=> (tr_ts_we == $past(ld_live_valid)));
  a_write_back_ref_ok :
  assert property (ld_write_back ##1 tr_ts_we |-> tr_ts_wdata[TS_VALID] &&
      (tr_ts_wdata[TS_REF_OK] == $past(
      &ld_live_kref_ok
  )));
  a_verify_move :
  assert property (ld_verify |=> tr_ld_valid && tr_ld_shift && (tr_ld_move == $past(vf_move)));

endmodule

bind els_train_load els_train_load_chk u_chk (.*);
