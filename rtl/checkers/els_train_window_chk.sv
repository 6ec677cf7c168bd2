// Assertions for the window measurement of the training engine.
module els_train_window_chk (
    clk,
    rst_n,
    tw_start,
    tw_op_valid,
    tr_op_ready,
    tw_op_strobe,
    tr_res_valid,
    tw_issued_q,
    tw_state_q,
    tw_late_side_q,
    tw_zone_q,
    tw_done,
    tw_fail,
    tw_reason,
    tw_strobe,
    tw_frac,
    tw_width,
    tw_early,
    tw_late,
    tw_early_fx_q,
    tw_late_fx_q
);

  `include "els_defs.vh"

  localparam logic [4:0] ST_IDLE = 5'd0;  // value of els_train_window
  localparam integer SIDE_READS = 16;

  input logic clk;
  input logic rst_n;
  input logic tw_start;
  input logic tw_op_valid;
  input logic tr_op_ready;
  input logic [STROBE_W-1:0] tw_op_strobe;
  input logic tr_res_valid;
  input logic tw_issued_q;
  input logic [4:0] tw_state_q;
  input logic tw_late_side_q;
  input logic [STROBE_W-1:0] tw_zone_q;
  input logic tw_done;
  input logic tw_fail;
  input logic [REASON_W-1:0] tw_reason;
  input logic [STROBE_W-1:0] tw_strobe;
  input logic [FRAC_W-1:0] tw_frac;
  input logic [TRK_WIDTH_W-1:0] tw_width;
  input logic [EYE_W-1:0] tw_early;
  input logic [EYE_W-1:0] tw_late;
  input logic [EDGE_FX_W-1:0] tw_early_fx_q;
  input logic [EDGE_FX_W-1:0] tw_late_fx_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // READS PER SIDE SINCE THE START
  logic [5:0] early_reads_q;
  logic [5:0] late_reads_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_reads_q <= '0;
      late_reads_q  <= '0;
    end else if (tw_start) begin
      early_reads_q <= '0;
      late_reads_q  <= '0;
    end else if (tr_res_valid && tw_issued_q && tw_late_side_q) begin
      late_reads_q <= late_reads_q + 1'b1;
    end else if (tr_res_valid && tw_issued_q) begin
      early_reads_q <= early_reads_q + 1'b1;
    end
  end

  // Centre from the two edges, in 1/256 tap
  logic signed [EDGE_FX_W:0] centre_sum;
  logic signed [EDGE_FX_W:0] centre_result;
  assign centre_sum = $signed(tw_early_fx_q) + $signed(tw_late_fx_q);
  assign centre_result = $signed({1'b0, tw_strobe, 8'd0}) + $signed(tw_frac);
  logic window_open;
  assign window_open = $signed(tw_late_fx_q) > $signed(tw_early_fx_q);
  logic [TRK_WIDTH_W-1:0] width_expect;
  assign width_expect = tw_late_fx_q[TRK_WIDTH_W-1:0] - tw_early_fx_q[TRK_WIDTH_W-1:0];

  // READS
  a_start_idle :
  assert property (tw_start |-> tw_state_q == ST_IDLE);
  a_request_held :
  assert property (tw_op_valid && !tr_op_ready |=> tw_op_valid && $stable(tw_op_strobe));
  a_one_read :
  assert property (tw_op_valid |-> !tw_issued_q);
  a_read_in_zone :
  assert property (tw_op_valid |-> (tw_op_strobe >= tw_zone_q) &&
      (tw_op_strobe - tw_zone_q < 8'd8));
  a_side_reads_bounded :
  assert property ((early_reads_q <= SIDE_READS) && (late_reads_q <= SIDE_READS));
  a_late_after_early :
  assert property (late_reads_q != '0 |-> early_reads_q == SIDE_READS);

  // OUTCOMES
  // A result or an edge outside its zone needs both sides read in full, and a truncation is
  // found before any read.
  a_done_pulse :
  assert property (tw_done |=> !tw_done);
  a_result_both_sides :
  assert property (tw_done && !tw_fail |->
      early_reads_q == SIDE_READS && late_reads_q == SIDE_READS);
  a_trunc_low_unread :
  assert property (tw_done && tw_reason == TR_TRUNC_LOW |-> early_reads_q == '0);
  a_trunc_high_unread :
  assert property (tw_done && tw_reason == TR_TRUNC_HIGH |-> early_reads_q == '0 &&
      late_reads_q == '0);
  a_range_both_sides :
  assert property (tw_done && tw_reason == TR_DESKEW_RANGE |->
      early_reads_q == SIDE_READS && late_reads_q == SIDE_READS);
  a_window_open :
  assert property (tw_done && !tw_fail |-> window_open && tw_width == width_expect);
  a_centre_exact :
  assert property (tw_done && !tw_fail |-> centre_result == (centre_sum >>> 1));
  a_codes_ordered :
  assert property (tw_done && !tw_fail |-> (tw_early <= tw_strobe) && (tw_strobe <= tw_late));

  c_window :
  cover property (tw_done && !tw_fail);
  c_range :
  cover property (tw_done && tw_reason == TR_DESKEW_RANGE);

endmodule

bind els_train_window els_train_window_chk u_chk (.*);
