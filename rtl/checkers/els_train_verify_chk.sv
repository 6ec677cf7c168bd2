// Assertions for the short verify.
module els_train_verify_chk (
    clk,
    rst_n,
    vf_start,
    vf_strobe,
    vf_deskew,
    vf_probe_early,
    vf_probe_late,
    vf_rd_req,
    vf_rd_strobe,
    vf_rd_deskew,
    vf_rd_done,
    tr_res_bad,
    vf_shift,
    vf_move,
    vf_done,
    vf_pass,
    vf_state_q,
    vf_centre_q,
    vf_late_q,
    vf_settled_q,
    vf_eye_q,
    lad_probe_deskew
);

  `include "els_defs.vh"

  localparam integer ERR_W = EDGE_FX_W + 3;
  localparam [3:0] VS_IDLE = 4'd0;
  localparam [3:0] VS_ISSUE = 4'd1;
  localparam [3:0] VS_WAIT = 4'd9;
  localparam [3:0] VS_NEXT = 4'd10;
  localparam integer READS_MAX = 9;
  localparam integer MOVES_MAX = 4;
  localparam [ERR_W-1:0] EYE_MIN = 2048;  // eight taps

  input logic clk;
  input logic rst_n;
  input logic vf_start;
  input logic [STROBE_W-1:0] vf_strobe;
  input logic [DESKEW_BUS_W-1:0] vf_deskew;
  input logic [STROBE_W-1:0] vf_probe_early;
  input logic [STROBE_W-1:0] vf_probe_late;
  input logic vf_rd_req;
  input logic [STROBE_W-1:0] vf_rd_strobe;
  input logic [DESKEW_BUS_W-1:0] vf_rd_deskew;
  input logic vf_rd_done;
  input logic tr_res_bad;
  input logic vf_shift;
  input logic [EDGE_FX_W-1:0] vf_move;
  input logic vf_done;
  input logic vf_pass;
  input logic [3:0] vf_state_q;
  input logic vf_centre_q;
  input logic vf_late_q;
  input logic vf_settled_q;
  input logic [ERR_W-1:0] vf_eye_q;  // signed
  input logic [DESKEW_BUS_W-1:0] lad_probe_deskew;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // READ CODES
  // A probe reads at the tracker's probe code of its side with the ladder, the centre read at
  // the live codes. Both are taken in the issue step and held until the result.
  a_probe_codes :
  assert property (vf_state_q == VS_ISSUE && !vf_centre_q |=> vf_rd_strobe == $past(
      vf_late_q ? vf_probe_late : vf_probe_early
  ) && vf_rd_deskew == $past(
      lad_probe_deskew
  ));
  a_centre_codes :
  assert property (vf_state_q == VS_ISSUE && vf_centre_q |=> vf_rd_strobe == $past(
      vf_strobe
  ) && vf_rd_deskew == $past(
      vf_deskew
  ));
  a_read_held :
  assert property (vf_rd_req && !vf_rd_done |=> vf_rd_req && $stable({vf_rd_strobe, vf_rd_deskew}));

  // BUDGET
  // Four rounds of two probes and a centre read, and at most one shift load per round.
  logic [3:0] reads_q;
  logic [2:0] moves_q;
  logic [3:0] probes_q;  // probe results since the start or the last shift load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q  <= '0;
      moves_q  <= '0;
      probes_q <= '0;
    end else if (vf_start && vf_state_q == VS_IDLE) begin
      reads_q  <= '0;
      moves_q  <= '0;
      probes_q <= '0;
    end else begin
      if (vf_rd_done && reads_q != '1) reads_q <= reads_q + 1'b1;
      if (vf_shift && moves_q != '1) moves_q <= moves_q + 1'b1;
      if (vf_shift) probes_q <= '0;
      else if (vf_rd_done && !vf_centre_q && probes_q != '1) probes_q <= probes_q + 1'b1;
    end
  end

  a_reads_max :
  assert property (reads_q <= 4'(READS_MAX));
  a_moves_max :
  assert property (moves_q <= 3'(MOVES_MAX));
  a_move_not_zero :
  assert property (vf_shift |-> vf_move != '0);

  // SHIFT LOADS
  // A load comes only between rounds: after the late probe's result, with no read out and
  // before the centre read.
  a_shift_between_rounds :
  assert property (vf_shift |-> vf_state_q == VS_WAIT && !vf_rd_req && !vf_centre_q &&
                   probes_q != '0 && !probes_q[0]);
  a_shift_pulse :
  assert property (vf_shift |=> !vf_shift);
  a_move_held :
  assert property (!vf_shift |-> $stable(vf_move));

  // The next probe takes its code after the tracker has had 24 cycles for the load
  a_wait_after_shift :
  assert property (vf_shift |-> !(vf_state_q == VS_ISSUE) [* 24]);

  // OUTCOMES
  // A cut or timed-out read ends the verify as failed. A pass needs a centre read, which only a
  // settled round with an eye of 8 taps or more leads to.
  a_bad_read_fails :
  assert property (vf_rd_done && tr_res_bad |=> ##[0:3] vf_done && !vf_pass);
  a_pass_after_centre :
  assert property (vf_done && vf_pass |-> vf_centre_q);
  a_centre_needs_eye :
  assert property (vf_state_q == VS_NEXT ##1 vf_centre_q && vf_state_q == VS_ISSUE |-> $past(
      vf_settled_q
  ) && $signed(
      $past(vf_eye_q)
  ) >= $signed(
      EYE_MIN
  ));
  a_one_result :
  assert property (vf_done |=> !vf_done);

  c_moved :
  cover property (vf_shift);
  c_second_round :
  cover property (moves_q == 3'd2);
  c_fraction_move :
  cover property (vf_shift && vf_move[EDGE_FRAC-1:0] != '0);
  c_nine_reads :
  cover property (reads_q == 4'(READS_MAX) && vf_done);
  c_pass :
  cover property (vf_done && vf_pass);
  c_fail_after_rounds :
  cover property (vf_done && !vf_pass && !vf_centre_q);

endmodule

bind els_train_verify els_train_verify_chk u_chk (.*);
