// Assertions for the maintenance-slot arbiter.
module els_mnt_arb_chk (
    clk,
    rst_n,
    pm_block,
    tr_lock,
    pm_op_valid,
    pm_op_ready,
    pm_op_done,
    tr_op_valid,
    tr_op_ready,
    tr_op_cs,
    tr_res_valid,
    mt_valid,
    mt_ready,
    mt_cs,
    mt_done,
    dt_op_valid,
    dt_op_ready,
    dt_op_cs,
    dt_res_valid,
    ma_valid,
    sc_mt_ready,
    ma_kind,
    ma_dest,
    ma_cs,
    ma_strobe,
    ma_deskew,
    ma_busy,
    ma_state_q,
    ma_owner_q
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [CS_PER_CH-1:0] pm_block;
  input logic tr_lock;
  input logic pm_op_valid;
  input logic pm_op_ready;
  input logic pm_op_done;
  input logic tr_op_valid;
  input logic tr_op_ready;
  input logic tr_op_cs;
  input logic tr_res_valid;
  input logic mt_valid;
  input logic mt_ready;
  input logic mt_cs;
  input logic mt_done;
  input logic dt_op_valid;
  input logic dt_op_ready;
  input logic dt_op_cs;
  input logic dt_res_valid;
  input logic ma_valid;
  input logic sc_mt_ready;
  input logic [OP_KIND_W-1:0] ma_kind;
  input logic [DEST_W-1:0] ma_dest;
  input logic ma_cs;
  input logic [STROBE_W-1:0] ma_strobe;
  input logic [DESKEW_BUS_W-1:0] ma_deskew;
  input logic ma_busy;
  input logic [1:0] ma_state_q;
  input logic [1:0] ma_owner_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // GRANTS
  a_one_grant :
  assert property ($onehot0({pm_op_ready, tr_op_ready, mt_ready, dt_op_ready}));
  a_pm_ready_valid :
  assert property (pm_op_ready |-> pm_op_valid);
  a_tr_ready_valid :
  assert property (tr_op_ready |-> tr_op_valid);
  a_mt_ready_valid :
  assert property (mt_ready |-> mt_valid);
  a_dt_ready_valid :
  assert property (dt_op_ready |-> dt_op_valid);
  a_no_probe_in_training :
  assert property (dt_op_ready |-> !tr_lock);
  a_tr_not_blocked :
  assert property (tr_op_ready |-> !pm_block[tr_op_cs]);
  a_mt_not_blocked :
  assert property (mt_ready |-> !pm_block[mt_cs]);
  a_dt_not_blocked :
  assert property (dt_op_ready |-> !pm_block[dt_op_cs]);

  // OFFER TO THE SCHEDULER
  // An offer stays until taken unless its owner let go or its CS got blocked
  logic owner_asks;
  always_comb begin
    case (ma_owner_q)
      2'd0: owner_asks = pm_op_valid;
      2'd1: owner_asks = tr_op_valid && !pm_block[tr_op_cs];
      2'd2: owner_asks = mt_valid && !pm_block[mt_cs];
      default: owner_asks = dt_op_valid && !pm_block[dt_op_cs] && !tr_lock;
    endcase
  end

  a_offer_held :
  assert property (ma_valid && !sc_mt_ready |=> ma_valid || !owner_asks);
  a_offer_stable :
  assert property (ma_valid && !sc_mt_ready ##1 ma_valid |-> $stable(
      {ma_kind, ma_dest, ma_cs, ma_strobe, ma_deskew}
  ));
  c_offer_withdrawn :
  cover property (ma_valid && !sc_mt_ready ##1 !ma_valid && (ma_owner_q != 2'd0));
  a_owner_still_asks :
  assert property (ma_valid |-> (ma_owner_q == 2'd0 && pm_op_valid) || (ma_owner_q == 2'd1 &&
      tr_op_valid) || (ma_owner_q == 2'd2 && mt_valid) || (ma_owner_q == 2'd3 && dt_op_valid));
  a_pattern_to_compare :
  assert property (ma_valid |-> ((ma_kind == OP_PAT) == (ma_dest == DEST_CMP)));

  // COMPLETIONS
  a_one_completion :
  assert property ($onehot0({pm_op_done, mt_done, tr_res_valid, dt_res_valid}));
  a_completion_after_run :
  assert property (pm_op_done || mt_done || tr_res_valid || dt_res_valid |-> !ma_valid);
  a_busy_state :
  assert property (ma_busy == (ma_state_q != 2'd0));

  c_probe_granted :
  cover property (dt_op_ready);
  c_training_granted :
  cover property (tr_op_ready);

endmodule

bind els_mnt_arb els_mnt_arb_chk u_chk (.*);
