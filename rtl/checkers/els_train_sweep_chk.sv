// Assertions for the pattern reads and the confirming sweep of the training sweeps.
module els_train_sweep_chk (
    clk,
    rst_n,
    sw_rd_req,
    sw_rd_done,
    sw_rd_strobe,
    sw_rd_deskew,
    confirm,
    confirm_take,
    confirm_last,
    sw_rep_q,
    sw_side_index_q,
    sw_code_q
);

  `include "els_defs.vh"

  localparam logic [1:0] REP_LAST = 2'd2;  // values of els_train_sweep
  localparam logic [2:0] SIDE_LAST = 3'd6;

  input logic clk;
  input logic rst_n;
  input logic sw_rd_req;
  input logic sw_rd_done;
  input logic [STROBE_W-1:0] sw_rd_strobe;
  input logic [DESKEW_BUS_W-1:0] sw_rd_deskew;
  input logic confirm;
  input logic confirm_take;
  input logic confirm_last;
  input logic [1:0] sw_rep_q;
  input logic [2:0] sw_side_index_q;
  input logic [STROBE_W-1:0] sw_code_q;

  logic [1:0] rep_after;
  assign rep_after = sw_rep_q + 2'd1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // PATTERN READS
  a_codes_held :
  assert property (sw_rd_req && !sw_rd_done |=> $stable(sw_rd_strobe) && $stable(sw_rd_deskew));

  // CONFIRMING SWEEP
  a_rep_range :
  assert property (sw_rep_q <= REP_LAST);
  a_index_range :
  assert property (sw_side_index_q <= SIDE_LAST);
  a_rep_in_confirm :
  assert property (sw_rep_q != '0 |-> confirm);
  a_repeat_same_code :
  assert property (confirm_take && !confirm_last |=> $stable(sw_code_q));
  a_repeat_counts :
  assert property (confirm_take && !confirm_last |=> sw_rep_q == $past(rep_after));

  c_offset_done :
  cover property (confirm_take && confirm_last);

endmodule

bind els_train_sweep els_train_sweep_chk u_chk (.*);
