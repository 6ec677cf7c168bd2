// Assertions for the per-CS state of the drift tracker.
module els_trk_cs_chk (
    clk,
    rst_n,
    cfg_en,
    cfg_trk_en,
    cfg_trk_period,
    pm_block,
    pd_en,
    pred_valid,
    pred_value,
    ref_grant,
    ld_drift_add,
    boundary,
    res_any,
    probe_take,
    cs_due,
    cs_pending,
    dt_strobe_q,
    cs_drift,
    dt_valid_q,
    dt_tracked_q,
    dt_need_ref_q,
    dt_ref_out_q,
    dt_ref_stale_q,
    dt_edge_q,
    dt_edge_side_q,
    dt_follow_q,
    dt_early_q,
    dt_late_q,
    dt_early_frac_q,
    dt_late_frac_q,
    dt_early_rate_q,
    dt_late_rate_q,
    dt_pend_zero,
    dt_grid_run,
    dt_tracking,
    dt_period_end,
    dt_period_count_q,
    dt_due_q,
    dt_err_state_q,
    dt_err_q,
    dt_do_load,
    dt_do_fw,
    dt_do_apply,
    dt_do_edge,
    dt_do_follow,
    dt_do_step,
    dt_follow_move,
    dt_tap_step
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic cfg_en;
  input logic cfg_trk_en;
  input logic [TRK_PERIOD_W-1:0] cfg_trk_period;
  input logic pm_block;
  input logic pd_en;
  input logic pred_valid;
  input logic [PRED_W-1:0] pred_value;
  input logic ref_grant;
  input logic [DRIFT_W-1:0] ld_drift_add;
  input logic boundary;
  input logic res_any;
  input logic probe_take;
  input logic cs_due;
  input logic [PRED_W-1:0] cs_pending;
  input logic [STROBE_W-1:0] dt_strobe_q;
  input logic [DRIFT_W-1:0] cs_drift;
  input logic dt_valid_q;
  input logic dt_tracked_q;
  input logic dt_need_ref_q;
  input logic dt_ref_out_q;
  input logic dt_ref_stale_q;
  input logic dt_edge_q;
  input logic dt_edge_side_q;
  input logic dt_follow_q;
  input logic [EYE_W-1:0] dt_early_q;
  input logic [EYE_W-1:0] dt_late_q;
  input logic [2:0] dt_early_frac_q;
  input logic [2:0] dt_late_frac_q;
  input logic [4:0] dt_early_rate_q;
  input logic [4:0] dt_late_rate_q;
  input logic dt_pend_zero;
  input logic dt_grid_run;
  input logic dt_tracking;
  input logic dt_period_end;
  input logic [TRK_PERIOD_W-1:0] dt_period_count_q;
  input logic dt_due_q;
  input logic dt_err_state_q;
  input logic dt_err_q;
  input logic dt_do_load;
  input logic dt_do_fw;
  input logic dt_do_apply;
  input logic dt_do_edge;
  input logic dt_do_follow;
  input logic dt_do_step;
  input logic dt_follow_move;
  input logic dt_tap_step;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Coverage runs judge disable iff only at clock edges (Verilator), so a reset that comes and
  // goes between two edges is kept here until the next edge for the properties that span a cycle.
  logic settled_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end
  wire span_off = !rst_n || !settled_q;

  logic [STROBE_W-1:0] strobe_before;
  always_ff @(posedge clk) strobe_before <= dt_strobe_q;
  wire [STROBE_W-1:0] strobe_delta = dt_strobe_q - strobe_before;
  wire [5:0] actions = {dt_do_load, dt_do_fw, dt_do_apply, dt_do_edge, dt_do_follow, dt_do_step};
  wire tracking = cfg_en && dt_valid_q && dt_tracked_q && cfg_trk_en && !pm_block &&
      cfg_trk_period != '0;
  wire strobe_one_tap = (strobe_delta == 8'd0) || (strobe_delta == 8'd1) || (strobe_delta == 8'hFF);

  // Edge positions in eighth taps, and twice the midpoint against the strobe
  localparam int EDGE_UNITS = 8;
  localparam int RATE_LIMIT = 10;
  localparam int EDGE_MOVE_MAX = 3;  // one tap plus the rate limit, rounded up
  wire [15:0] edge_total = 16'(EDGE_UNITS * (int'(dt_early_q) + int'(dt_late_q)) +
                              int'(dt_early_frac_q) + int'(dt_late_frac_q));
  wire [15:0] strobe_twice = 16'(2 * EDGE_UNITS * int'(dt_strobe_q));
  wire signed [4:0] early_rate = $signed(dt_early_rate_q);
  wire signed [4:0] late_rate = $signed(dt_late_rate_q);
  wire mid_above = edge_total > strobe_twice + 16'(2 * EDGE_UNITS);
  wire mid_below = edge_total < strobe_twice;

  function automatic int distance(logic [EYE_W-1:0] later, logic [EYE_W-1:0] earlier);
    return (later > earlier) ? int'(later) - int'(earlier) : int'(earlier) - int'(later);
  endfunction

  // Updates (burst boundaries and probe results) not yet spent on a one-tap
  // move. They lapse while nothing is pending and no result update is open.
  localparam logic [3:0] BUDGET_MAX = 4'd7;
  logic [2:0] tap_budget;
  wire [2:0] updates = 3'(boundary) + 3'(res_any);
  wire tap_move = dt_tap_step || dt_follow_move;
  wire nothing_left = dt_pend_zero && !dt_edge_q && !dt_follow_q;
  wire [3:0] budget_sum = 4'(tap_budget) + 4'(updates);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tap_budget <= '0;
    else if (nothing_left) tap_budget <= updates;
    else tap_budget <= 3'((budget_sum > BUDGET_MAX) ? BUDGET_MAX : budget_sum) - 3'(tap_move);
  end

  function automatic int drift_add(logic [DRIFT_W-1:0] drift, logic [DRIFT_W-1:0] add);
    int sum = int'($signed(drift)) + int'($signed(add));
    if (sum > (1 << (DRIFT_W - 1)) - 1) return (1 << (DRIFT_W - 1)) - 1;
    if (sum < -(1 << (DRIFT_W - 1))) return -(1 << (DRIFT_W - 1));
    return sum;
  endfunction

  // ONE UPDATE PER CYCLE
  a_one_action :
  assert property ($onehot0(actions));
  a_strobe_one_tap :
  assert property (disable iff (span_off) !(dt_do_load || dt_do_fw || dt_do_apply) |=> strobe_one_tap);
  a_tap_per_update :
  assert property (tap_move |-> tap_budget != 0);
  a_result_single_move :
  assert property (dt_do_follow |-> !(dt_follow_move && dt_tap_step));
  a_drift_from_follow :
  assert property (disable iff (span_off) !dt_follow_move && !dt_do_load |=> $stable(cs_drift));

  // EDGE LOOPS AND MIDPOINT FOLLOW
  a_rate_limit :
  assert property (early_rate <= RATE_LIMIT && early_rate >= -RATE_LIMIT && late_rate <= RATE_LIMIT &&
                   late_rate >= -RATE_LIMIT);
  a_early_loop :
  assert property (disable iff (span_off) dt_do_edge && !dt_edge_side_q |=> $stable(
      dt_late_q
  ) && distance(
      dt_early_q, $past(dt_early_q)
  ) <= EDGE_MOVE_MAX);
  a_late_loop :
  assert property (disable iff (span_off) dt_do_edge && dt_edge_side_q |=> $stable(
      dt_early_q
  ) && distance(
      dt_late_q, $past(dt_late_q)
  ) <= EDGE_MOVE_MAX);
  a_follow_up :
  assert property (disable iff (span_off) dt_do_follow && mid_above |=> dt_strobe_q == $past(
      dt_strobe_q
  ) + 1'b1);
  a_follow_down :
  assert property (disable iff (span_off) dt_do_follow && mid_below |=> dt_strobe_q == $past(
      dt_strobe_q
  ) - 1'b1);
  a_follow_hold :
  assert property (disable iff (span_off) dt_do_follow && !mid_above && !mid_below && dt_pend_zero |=> $stable(
      dt_strobe_q
  ));
  a_reload_edges :
  assert property (disable iff (span_off) dt_do_load || dt_do_fw |=> dt_early_rate_q == '0 && dt_late_rate_q == '0 &&
                   dt_early_frac_q == 3'd4 && dt_late_frac_q == 3'd4);

  // LOADS
  a_load_tracks :
  assert property (disable iff (span_off) dt_do_load |=> dt_valid_q && dt_tracked_q);
  a_load_no_offset :
  assert property (disable iff (span_off) dt_do_load |-> ##2 cs_pending == '0);
  a_fw_untracks :
  assert property (disable iff (span_off) dt_do_fw |=> !dt_tracked_q);
  a_load_drift :
  assert property (disable iff (span_off) dt_do_load |=> int'($signed(
      cs_drift
  )) == drift_add(
      $past(cs_drift), $past(ld_drift_add)
  ));
  a_fw_takes_prediction :
  assert property (disable iff (span_off) dt_do_fw && pd_en && pred_valid ##1 pd_en && $stable(
      pred_value
  ) |=> cs_pending == '0);
  a_fw_asks :
  assert property (disable iff (span_off) dt_do_fw && pd_en && !pred_valid |=> dt_need_ref_q);

  // PREDICTED OFFSET
  a_no_offset_disabled :
  assert property (disable iff (span_off) !pd_en |=> cs_pending == '0);
  a_ref_idle_disabled :
  assert property (disable iff (span_off) !pd_en |=> !dt_need_ref_q && !dt_ref_out_q);
  a_one_ref_out :
  assert property (ref_grant |-> !dt_ref_out_q);
  a_cancelled_stale :
  assert property (disable iff (span_off) ref_grant && !dt_need_ref_q |=> dt_ref_stale_q);
  a_no_offset_while_asking :
  assert property (disable iff (span_off) dt_need_ref_q || (dt_ref_out_q && !dt_ref_stale_q) |=> cs_pending == '0);

  // PROBES
  a_due_tracking :
  assert property (cs_due |-> tracking);
  a_take_keeps_grid :
  assert property (disable iff (span_off) probe_take && dt_period_end && dt_tracking |=> dt_due_q);
  a_grid_free_running :
  assert property (disable iff (span_off) dt_grid_run && !dt_period_end && dt_period_count_q < cfg_trk_period |=>
                   dt_period_count_q == $past(
      dt_period_count_q
  ) - 1'b1);
  a_count_in_period :
  assert property (disable iff (span_off) dt_grid_run && $past(
      dt_grid_run
  ) && $stable(
      cfg_trk_period
  ) |-> dt_period_count_q < cfg_trk_period);
  a_err_event :
  assert property (dt_err_q |-> $past(!dt_err_state_q && dt_do_follow));

  // COVERAGE
  c_rate_limit :
  cover property (dt_do_edge ##1 early_rate == RATE_LIMIT || late_rate == RATE_LIMIT);
  c_follow_hold_off_code :
  cover property (dt_do_follow && !mid_above && !mid_below && edge_total != strobe_twice + 16'd8);
  c_apply_waits :
  cover property (dt_do_apply && dt_tracked_q);
  c_step :
  cover property (dt_do_step);
  c_result_step :
  cover property (dt_do_follow && dt_tap_step);
  c_request_cancelled :
  cover property (ref_grant && !dt_need_ref_q);
  c_take_at_grid :
  cover property (probe_take && dt_period_end && dt_tracking);

endmodule

bind els_trk_cs els_trk_cs_chk u_chk (.*);
