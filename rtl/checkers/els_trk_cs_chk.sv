// Assertions for the per-CS state of the drift tracker.
module els_trk_cs_chk (
    clk,
    rst_n,
    cfg_en,
    cfg_trk_en,
    cfg_trk_period,
    cfg_trk_acq_probes,
    cfg_trk_acq_shift,
    cfg_trk_min_eye,
    pm_block,
    pd_en,
    ref_grant,
    ld_shift,
    boundary,
    res_any,
    probe_issue,
    probe_starved,
    res_done,
    res_stale,
    res_bad,
    res_saturated,
    cs_due,
    cs_pending,
    cs_drift,
    cs_probes,
    cs_fails,
    cs_starve_count,
    dt_strobe_q,
    dt_deskew_q,
    dt_valid_q,
    dt_tracked_q,
    dt_need_ref_q,
    dt_ref_out_q,
    dt_ref_stale_q,
    dt_offset_q,
    dt_apply_whole_q,
    lp_rate,
    lp_width,
    lp_add_valid,
    lp_done,
    lp_eye_check,
    dt_pend_zero,
    dt_accrue,
    dt_acquiring,
    dt_acq_left_q,
    dt_own_reading,
    dt_grid_run,
    dt_tracking,
    dt_period_end,
    dt_period_count_q,
    dt_period,
    dt_due_q,
    dt_err_q,
    dt_do_load,
    dt_do_set,
    dt_do_fw,
    dt_do_apply,
    dt_do_capture,
    dt_do_step,
    dt_loop_move,
    dt_move_up,
    dt_move_down
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic cfg_en;
  input logic cfg_trk_en;
  input logic [TRK_PERIOD_W-1:0] cfg_trk_period;
  input logic [TRK_ACQ_W-1:0] cfg_trk_acq_probes;
  input logic [TRK_ACQ_SHIFT_W-1:0] cfg_trk_acq_shift;
  input logic [EYE_W-1:0] cfg_trk_min_eye;
  input logic pm_block;
  input logic pd_en;
  input logic ref_grant;
  input logic ld_shift;
  input logic boundary;
  input logic res_any;
  input logic probe_issue;
  input logic probe_starved;
  input logic res_done;
  input logic res_stale;
  input logic res_bad;
  input logic res_saturated;
  input logic cs_due;
  input logic [PRED_W-1:0] cs_pending;
  input logic [DRIFT_W-1:0] cs_drift;
  input logic [TRK_CNT_W-1:0] cs_probes;
  input logic [TRK_CNT_W-1:0] cs_fails;
  input logic [TRK_CNT_W-1:0] cs_starve_count;
  input logic [STROBE_W-1:0] dt_strobe_q;
  input logic [DESKEW_BUS_W-1:0] dt_deskew_q;
  input logic dt_valid_q;
  input logic dt_tracked_q;
  input logic dt_need_ref_q;
  input logic dt_ref_out_q;
  input logic dt_ref_stale_q;
  input logic signed [TRK_LOOP_W-1:0] dt_offset_q;
  input logic signed [TRK_LOOP_W-TRK_LOOP_FRAC:0] dt_apply_whole_q;
  input logic [TRK_RATE_W-1:0] lp_rate;
  input logic [TRK_WIDTH_W-1:0] lp_width;
  input logic lp_add_valid;
  input logic lp_done;
  input logic lp_eye_check;
  input logic dt_pend_zero;
  input logic dt_accrue;
  input logic dt_acquiring;
  input logic [TRK_ACQ_W-1:0] dt_acq_left_q;
  input logic dt_own_reading;
  input logic dt_grid_run;
  input logic dt_tracking;
  input logic dt_period_end;
  input logic [TRK_PERIOD_W-1:0] dt_period_count_q;
  input logic [TRK_PERIOD_W-1:0] dt_period;
  input logic dt_due_q;
  input logic dt_err_q;
  input logic dt_do_load;
  input logic dt_do_set;
  input logic dt_do_fw;
  input logic dt_do_apply;
  input logic dt_do_capture;
  input logic dt_do_step;
  input logic dt_loop_move;
  input logic dt_move_up;
  input logic dt_move_down;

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

  localparam longint LOOP_ONE = longint'(1) << TRK_LOOP_FRAC;
  localparam longint LOOP_TOP = (longint'(1) << (TRK_LOOP_W - 1)) - 1;
  localparam int WIDTH_TOP = 255 << EDGE_FRAC;

  logic [STROBE_W-1:0] strobe_before;
  always_ff @(posedge clk) strobe_before <= dt_strobe_q;
  wire [STROBE_W-1:0] strobe_delta = dt_strobe_q - strobe_before;
  wire strobe_one_tap = (strobe_delta == 8'd0) || (strobe_delta == 8'd1) || (strobe_delta == 8'hFF);
  wire [5:0] actions = {dt_do_load, dt_do_fw, dt_do_apply, dt_do_capture, dt_do_step, lp_add_valid};
  wire tracking = cfg_en && dt_valid_q && dt_tracked_q && cfg_trk_en && !pm_block &&
      cfg_trk_period != '0;
  wire signed [TRK_RATE_W-1:0] rate = $signed(lp_rate);
  wire signed [TRK_LOOP_W-1:0] offset = $signed(dt_offset_q);
  wire offset_clear = (longint'(offset) + longint'(rate) + 2 * LOOP_ONE < LOOP_TOP) &&
      (longint'(offset) + longint'(rate) - 2 * LOOP_ONE > -LOOP_TOP);

  function automatic int drift_add(logic [DRIFT_W-1:0] drift, int add);
    int sum = int'($signed(drift)) + add;
    if (sum > (1 << (DRIFT_W - 1)) - 1) return (1 << (DRIFT_W - 1)) - 1;
    if (sum < -(1 << (DRIFT_W - 1))) return -(1 << (DRIFT_W - 1));
    return sum;
  endfunction

  // Updates (burst boundaries and probe results) not yet spent on a one-tap
  // move. The CS's own reading counts when the loop has worked it in. They
  // lapse while nothing is pending, F is within half a tap and no reading is open.
  localparam logic [3:0] BUDGET_MAX = 4'd7;
  logic [2:0] tap_budget;
  logic reading_open;
  logic reading_added;
  wire [2:0] updates = 3'(boundary) + 3'(res_any && !dt_own_reading) + 3'(lp_done);
  wire loop_due = (longint'(offset) >= LOOP_ONE / 2) || (longint'(offset) < -LOOP_ONE / 2);
  wire nothing_left = dt_pend_zero && !loop_due && !reading_open;
  wire [3:0] budget_sum = 4'(tap_budget) + 4'(updates);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tap_budget <= '0;
    else if (nothing_left) tap_budget <= updates;
    else tap_budget <= 3'((budget_sum > BUDGET_MAX) ? BUDGET_MAX : budget_sum) - 3'(dt_do_step);
  end

  // One loop update per reading
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_open  <= 1'b0;
      reading_added <= 1'b0;
    end else if (dt_do_load || dt_do_fw) begin
      reading_open  <= 1'b0;
      reading_added <= 1'b0;
    end else if (dt_own_reading) begin
      reading_open  <= 1'b1;
      reading_added <= 1'b0;
    end else if (lp_done) begin
      reading_open <= 1'b0;
    end else if (lp_add_valid) begin
      reading_added <= 1'b1;
    end
  end

  // ONE ACTION PER CYCLE, ONE TAP PER UPDATE
  a_one_action :
  assert property ($onehot0(actions));
  a_strobe_one_tap :
  assert property (disable iff (span_off) !(dt_do_load || dt_do_fw || dt_do_apply) |=> strobe_one_tap);
  a_tap_per_update :
  assert property (dt_do_step |-> tap_budget != 0);
  a_reading_single :
  assert property (dt_own_reading |-> !reading_open);
  a_done_per_reading :
  assert property (lp_done |-> reading_open);
  a_add_per_reading :
  assert property (lp_add_valid |-> reading_open && !reading_added);

  // LOOP MOVES
  a_loop_up_half :
  assert property (dt_move_up |-> dt_pend_zero && longint'(offset) >= LOOP_ONE / 2 && dt_strobe_q != '1);
  a_loop_down_half :
  assert property (dt_move_down |-> dt_pend_zero && longint'(offset) < -LOOP_ONE / 2 &&
                   dt_strobe_q != '0);
  a_loop_up_moves :
  assert property (disable iff (span_off) dt_move_up |=> dt_strobe_q == $past(dt_strobe_q) + 1'b1 &&
                   int'($signed(cs_drift)) == drift_add($past(cs_drift), 1));
  a_loop_down_moves :
  assert property (disable iff (span_off) dt_move_down |=> dt_strobe_q == $past(dt_strobe_q) - 1'b1 &&
                   int'($signed(cs_drift)) == drift_add($past(cs_drift), -1));
  a_loop_move_offset :
  assert property (disable iff (span_off) dt_loop_move && offset_clear |=>
                   longint'(offset) == longint'($past(offset)) + ($past(dt_accrue) ? longint'($past(rate)) : 0) +
                   ($past(dt_move_up) ? -LOOP_ONE : LOOP_ONE));
  a_drift_loop_only :
  assert property (disable iff (span_off) !dt_loop_move && !dt_do_load && !dt_do_apply |=> $stable(cs_drift));

  // RATE AND OFFSET
  a_rate_limit :
  assert property (int'(rate) <= TRK_RATE_MAX && int'(rate) >= -TRK_RATE_MAX);
  a_width_range :
  assert property (int'(lp_width) <= WIDTH_TOP);
  a_rate_accrues :
  assert property (disable iff (span_off) !lp_add_valid && !dt_do_step && !dt_do_apply && !dt_do_set &&
                   !dt_do_fw && offset_clear |=> longint'(offset) == longint'($past(offset)) +
                   ($past(dt_accrue) ? longint'($past(rate)) : 0));
  a_rate_kept_at_load :
  assert property (disable iff (span_off) dt_do_load |=> $stable(lp_rate));
  a_rate_cleared_by_write :
  assert property (disable iff (span_off) dt_do_fw |=> lp_rate == '0);
  a_offset_cleared :
  assert property (disable iff (span_off) dt_do_set || dt_do_fw |=> dt_offset_q == '0);
  a_offset_kept_at_verify :
  assert property (disable iff (span_off) dt_do_load && ld_shift && offset_clear |=>
                   longint'(offset) == longint'($past(offset)) + ($past(dt_accrue) ? longint'($past(rate)) : 0));

  // LIVE CODES
  // Deskew codes change only with a set load or a firmware write, never with a probe's ladder
  a_deskew_loads_only :
  assert property (disable iff (span_off) !dt_do_set && !dt_do_fw |=> $stable(dt_deskew_q));
  a_set_load :
  assert property (disable iff (span_off) dt_do_set |=> dt_valid_q && dt_tracked_q);
  a_verify_keeps_tracked :
  assert property (disable iff (span_off) dt_do_load && ld_shift |=> $stable(dt_tracked_q) && $stable(dt_valid_q));
  a_write_untracks :
  assert property (disable iff (span_off) dt_do_fw |=> !dt_tracked_q);

  // PENDING OFFSET AND REFERENCE
  a_pred_off_no_pending :
  assert property (disable iff (span_off) !pd_en |=> cs_pending == '0);
  a_pred_off_no_request :
  assert property (disable iff (span_off) !pd_en |=> !dt_need_ref_q && !dt_ref_out_q);
  a_one_request :
  assert property (ref_grant |-> !dt_ref_out_q);
  a_no_offset_without_ref :
  assert property (disable iff (span_off) dt_need_ref_q || (dt_ref_out_q && !dt_ref_stale_q) |=> cs_pending == '0);

  // PROBES AND ACQUISITION
  a_due_tracking :
  assert property (cs_due |-> tracking);

  // GRID MODEL
  // An own count of the due grid: restarted at each set load, reloaded with
  // PERIOD >> ACQ_SHIFT (at least 1) for the first ACQ_PROBES probes and with
  // PERIOD after them. The acquisition period follows the settings one cycle
  // late, as a registered value. A due flag rises exactly when the count
  // expires while the CS tracks.
  logic [TRK_ACQ_W-1:0] grid_acq_left_q;
  logic [TRK_PERIOD_W-1:0] grid_acq_period_q;
  logic [TRK_PERIOD_W-1:0] grid_count_q;
  wire grid_on = cfg_en && dt_valid_q && dt_tracked_q && cfg_trk_en && cfg_trk_period != '0;
  wire [TRK_PERIOD_W-1:0] grid_acq_period = cfg_trk_period >> cfg_trk_acq_shift;
  wire [TRK_PERIOD_W-1:0] grid_period = (grid_acq_left_q != '0) ? grid_acq_period_q : cfg_trk_period;
  wire [TRK_PERIOD_W-1:0] grid_restart = (cfg_trk_acq_probes != '0) ? grid_acq_period_q : cfg_trk_period;
  wire grid_expiry = (grid_count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_acq_left_q <= '0;
      grid_acq_period_q <= TRK_PERIOD_W'(1);
      grid_count_q <= '0;
    end else begin
      grid_acq_period_q <= (grid_acq_period == '0) ? TRK_PERIOD_W'(1) : grid_acq_period;
      if (dt_do_set) begin
        grid_acq_left_q <= cfg_trk_acq_probes;
      end else if (dt_do_fw) begin
        grid_acq_left_q <= '0;
      end else if (probe_issue && grid_acq_left_q != '0) begin
        grid_acq_left_q <= grid_acq_left_q - 1'b1;
      end
      if (dt_do_set) begin
        grid_count_q <= grid_restart - 1'b1;
      end else if (!grid_on || grid_expiry || grid_count_q >= grid_period) begin
        grid_count_q <= grid_period - 1'b1;
      end else begin
        grid_count_q <= grid_count_q - 1'b1;
      end
    end
  end

  a_due_at_expiry :
  assert property (disable iff (span_off) grid_on && !pm_block && grid_expiry && !dt_do_set |=> dt_due_q);
  a_due_only_at_expiry :
  assert property (disable iff (span_off) !$past(dt_due_q) && dt_due_q |-> $past(grid_expiry));
  a_grid_free_running :
  assert property (disable iff (span_off) dt_grid_run && !dt_do_set && !dt_period_end &&
                   dt_period_count_q < dt_period |=> dt_period_count_q == $past(dt_period_count_q) - 1'b1);
  a_acquisition_start :
  assert property (disable iff (span_off) dt_do_set |=> dt_acq_left_q == $past(cfg_trk_acq_probes));
  a_acquisition_count :
  assert property (disable iff (span_off) dt_acq_left_q != $past(dt_acq_left_q) && !$past(dt_do_set) &&
                   !$past(dt_do_fw) |-> dt_acq_left_q == $past(dt_acq_left_q) - 1'b1);

  // EYE CHECK
  // An update whose W leaves fewer whole taps than MIN_EYE raises the error
  // in the next cycle unless the update before it already did, and every
  // error comes from such an update. The last result restarts at a set load.
  logic eye_small_seen_q;
  wire eye_below = (lp_width >> EDGE_FRAC) < TRK_WIDTH_W'(cfg_trk_min_eye);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eye_small_seen_q <= 1'b0;
    end else if (dt_do_set) begin
      eye_small_seen_q <= 1'b0;
    end else if (lp_eye_check) begin
      eye_small_seen_q <= eye_below;
    end
  end

  a_trk_err_min_eye :
  assert property (disable iff (span_off) lp_eye_check && eye_below && !eye_small_seen_q |=> dt_err_q);
  a_trk_err_from_update :
  assert property (disable iff (span_off) dt_err_q |-> $past(lp_eye_check && eye_below && !eye_small_seen_q));

  // EVENT COUNTERS
  // Each counter steps by one two cycles after its event, and only then. The
  // values of the cycle before are held here with a reset, because a reset
  // between two clock edges would leave a past value from before it.
  wire fail_event = res_done && !res_stale && !dt_do_load && !dt_do_fw && (res_bad || res_saturated);
  logic [1:0] probe_event_q;
  logic [1:0] fail_event_q;
  logic [1:0] starve_event_q;
  logic [TRK_CNT_W-1:0] probes_before_q;
  logic [TRK_CNT_W-1:0] fails_before_q;
  logic [TRK_CNT_W-1:0] starved_before_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_event_q <= '0;
      fail_event_q <= '0;
      starve_event_q <= '0;
      probes_before_q <= '0;
      fails_before_q <= '0;
      starved_before_q <= '0;
    end else begin
      probe_event_q <= {probe_event_q[0], probe_issue};
      fail_event_q <= {fail_event_q[0], fail_event};
      starve_event_q <= {starve_event_q[0], probe_issue && probe_starved};
      probes_before_q <= cs_probes;
      fails_before_q <= cs_fails;
      starved_before_q <= cs_starve_count;
    end
  end

  a_probes_count :
  assert property (cs_probes == probes_before_q + TRK_CNT_W'(probe_event_q[1]));
  a_fails_count :
  assert property (cs_fails == fails_before_q + TRK_CNT_W'(fail_event_q[1]));
  a_starved_count :
  assert property (cs_starve_count == starved_before_q + TRK_CNT_W'(starve_event_q[1]));

  // COVERAGE
  c_rate_top :
  cover property (int'(rate) == TRK_RATE_MAX);
  c_rate_bottom :
  cover property (int'(rate) == -TRK_RATE_MAX);
  c_acquisition_run :
  cover property (dt_own_reading && dt_acquiring ##[1:$] dt_own_reading && !dt_acquiring);
  c_loop_up :
  cover property (dt_move_up);
  c_loop_down :
  cover property (dt_move_down);
  c_apply_with_offset :
  cover property (dt_do_apply && dt_apply_whole_q != '0);
  c_verify_move :
  cover property (dt_do_load && ld_shift && dt_tracked_q);
  c_ref_cancelled :
  cover property (ref_grant && !dt_need_ref_q);

endmodule

bind els_trk_cs els_trk_cs_chk u_chk (.*);
