// Assertions for the taps-per-CK step of the strobe sweep.
module els_train_ck_chk (
    clk,
    rst_n,
    ck_start,
    ck_step1,
    ck_done,
    ck_rd_req,
    ck_rd_done,
    ck_code,
    ck_deskew,
    ck_shift,
    ck_end,
    ck_fail,
    ck_state_q,
    ck_lo_q,
    ck_hi_q
);

  `include "els_defs.vh"

  localparam logic [3:0] ST_BIS = 4'd2;  // encoding of els_train_ck
  localparam logic [STROBE_W-1:0] CK_COARSE = 8'd8;
  localparam logic [DESKEW_W-1:0] CK_NEXT_DESKEW = 5'd0;
  localparam logic [DESKEW_W-1:0] CK_PREV_DESKEW = 5'd31;

  input logic clk;
  input logic rst_n;
  input logic ck_start;
  input logic ck_step1;
  input logic ck_done;
  input logic ck_rd_req;
  input logic ck_rd_done;
  input logic [STROBE_W-1:0] ck_code;
  input logic [DESKEW_W-1:0] ck_deskew;
  input logic [CMP_SHIFT_W-1:0] ck_shift;
  input logic ck_end;
  input logic ck_fail;
  input logic [3:0] ck_state_q;
  input logic [STROBE_W-1:0] ck_lo_q;
  input logic [STROBE_W-1:0] ck_hi_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // START AND CLOSE
  a_start_when_idle :
  assert property (ck_start |-> !ck_step1);
  a_start_runs :
  assert property (ck_start |=> ck_step1 && ck_rd_req);
  a_close_once :
  assert property (!(ck_end && ck_fail));
  a_close_in_step1 :
  assert property ((ck_end || ck_fail) |-> ck_step1);
  a_close_leaves :
  assert property ((ck_end || ck_fail) |=> !ck_step1);
  a_done_after_end :
  assert property (ck_done == $past(ck_end));

  // READS HELD WITH THEIR CODE UNTIL THE RESULT
  a_read_in_step1 :
  assert property (ck_rd_req |-> ck_step1);
  a_read_held :
  assert property (ck_rd_req && !ck_rd_done |=> ck_rd_req && $stable(
      ck_code
  ) && $stable(
      ck_shift
  ) && $stable(
      ck_deskew
  ));

  // The intended beat is read at deskew 16, the next beat at 0 and the previous beat at 31
  a_read_deskew :
  assert property (ck_rd_req |-> ck_deskew == ((ck_shift == CMP_SHIFT_NEXT) ? CK_NEXT_DESKEW :
      (ck_shift == CMP_SHIFT_PREV) ? CK_PREV_DESKEW : DESKEW_HOME));
  a_deskew_home :
  assert property (!ck_step1 |-> ck_deskew == DESKEW_HOME);

  // Every bisection starts from a pass and a failure on opposite sides, and the midpoint keeps
  // them apart, so a crossed pair would mean a stale bound.
  a_bisect_order :
  assert property (ck_state_q == ST_BIS |-> ck_lo_q < ck_hi_q);
  // A search never spans more than one coarse step, so it takes at most three reads
  a_bisect_span :
  assert property (ck_state_q == ST_BIS |-> ck_hi_q - ck_lo_q <= CK_COARSE);
  a_code_home :
  assert property (ck_end |=> ck_code == '0 && ck_shift == CMP_SHIFT_NONE && ck_deskew == DESKEW_HOME);

  c_end :
  cover property (ck_end);
  c_fail :
  cover property (ck_fail);

endmodule

bind els_train_ck els_train_ck_chk u_chk (.*);
