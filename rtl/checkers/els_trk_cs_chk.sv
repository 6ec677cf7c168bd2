// Assertions for the per-CS state of the drift tracker.
module els_trk_cs_chk (
    clk,
    rst_n,
    cfg_en,
    cfg_trk_en,
    cfg_trk_period,
    cfg_trk_starve,
    cfg_trk_acq_starve,
    cfg_trk_sleep_cap,
    cfg_trk_acq_shift,
    cfg_trk_acq_len,
    cfg_trk_acq_run,
    cfg_trk_acq_settle,
    cfg_trk_min_eye,
    pm_block,
    pd_en,
    pred_value,
    ref_grant,
    ref_answer,
    ld_shift,
    ld_frac,
    ld_move,
    boundary,
    idle_slot,
    res_any,
    probe_take,
    probe_issue,
    probe_starved,
    res_done,
    res_stale,
    res_bad,
    res_saturated,
    cs_due,
    cs_starved,
    cs_pending,
    cs_drift,
    cs_offset,
    cs_acq,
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
    dt_ref_q,
    dt_offset_q,
    dt_pend_active,
    lp_rate,
    lp_width,
    lp_add_valid,
    lp_done,
    lp_acquiring,
    lp_acq_start,
    lp_acq_up,
    cs_kref_ok,
    lp_window,
    lp_window_end,
    lp_lead,
    lp_rate_step,
    lp_centre,
    dt_accrue,
    dt_own_reading,
    dt_grid_run,
    dt_period_end,
    dt_period_count_q,
    dt_period,
    dt_due_q,
    dt_err_q,
    dt_do_load,
    dt_do_set,
    dt_do_shift,
    dt_do_fw,
    dt_do_apply,
    dt_do_capture,
    dt_do_step,
    dt_move_up,
    dt_move_down,
    dt_pend_move_up,
    dt_pend_move_down,
    dt_pass_up,
    dt_pass_down,
    dt_offset_minus,
    dt_offset_plus
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic cfg_en;
  input logic cfg_trk_en;
  input logic [TRK_PERIOD_W-1:0] cfg_trk_period;
  input logic [TRK_STARVE_W-1:0] cfg_trk_starve;
  input logic [TRK_ACQ_STARVE_W-1:0] cfg_trk_acq_starve;
  input logic [TRK_SLEEP_CAP_W-1:0] cfg_trk_sleep_cap;
  input logic [TRK_ACQ_SHIFT_W-1:0] cfg_trk_acq_shift;
  input logic [TRK_ACQ_LEN_W-1:0] cfg_trk_acq_len;
  input logic [TRK_ACQ_RUN_W-1:0] cfg_trk_acq_run;
  input logic [TRK_ACQ_SETTLE_W-1:0] cfg_trk_acq_settle;
  input logic [EYE_W-1:0] cfg_trk_min_eye;
  input logic pm_block;
  input logic pd_en;
  input logic [PRED_W-1:0] pred_value;
  input logic ref_grant;
  input logic ref_answer;
  input logic ld_shift;
  input logic [FRAC_W-1:0] ld_frac;
  input logic [EDGE_FX_W-1:0] ld_move;
  input logic boundary;
  input logic idle_slot;
  input logic res_any;
  input logic probe_take;
  input logic probe_issue;
  input logic probe_starved;
  input logic res_done;
  input logic res_stale;
  input logic res_bad;
  input logic res_saturated;
  input logic cs_due;
  input logic cs_starved;
  input logic [PRED_W-1:0] cs_pending;
  input logic [DRIFT_W-1:0] cs_drift;
  input logic [15:0] cs_offset;
  input logic cs_acq;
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
  input logic signed [PRED_W+1:0] dt_ref_q;
  input logic signed [TRK_LOOP_W-1:0] dt_offset_q;
  input logic dt_pend_active;
  input logic [TRK_RATE_W-1:0] lp_rate;
  input logic [TRK_WIDTH_W-1:0] lp_width;
  input logic lp_add_valid;
  input logic lp_done;
  input logic lp_acquiring;
  input logic lp_acq_start;
  input logic lp_acq_up;
  input logic [1:0] cs_kref_ok;
  input logic lp_window;
  input logic lp_window_end;
  input logic [1:0] lp_lead;
  input logic lp_rate_step;
  input logic [EDGE_FX_W+1:0] lp_centre;
  input logic dt_accrue;
  input logic dt_own_reading;
  input logic dt_grid_run;
  input logic dt_period_end;
  input logic [TRK_PERIOD_W-1:0] dt_period_count_q;
  input logic [TRK_PERIOD_W-1:0] dt_period;
  input logic dt_due_q;
  input logic dt_err_q;
  input logic dt_do_load;
  input logic dt_do_set;
  input logic dt_do_shift;
  input logic dt_do_fw;
  input logic dt_do_apply;
  input logic dt_do_capture;
  input logic dt_do_step;
  input logic dt_move_up;
  input logic dt_move_down;
  input logic dt_pend_move_up;
  input logic dt_pend_move_down;
  input logic dt_pass_up;
  input logic dt_pass_down;
  input logic dt_offset_minus;
  input logic dt_offset_plus;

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
  localparam longint TAP = 256;  // one tap in 1/256 tap
  localparam longint LEAD = 48;  // lead of S over C, three sixteenths of a tap
  localparam int WIDTH_TOP = (256 << EDGE_FRAC) - 1;  // top of the 16-bit W register
  localparam int CUT = TRK_LOOP_FRAC - EDGE_FRAC;

  // ESTIMATE PARTS
  // Pend, X and the sum S - REF + F that no move may change, formed here from
  // the registered parts at full width.
  wire signed [TRK_RATE_W-1:0] rate = $signed(lp_rate);
  wire signed [TRK_LOOP_W-1:0] offset = $signed(dt_offset_q);
  wire signed [PRED_W+1:0] ref_value = $signed(dt_ref_q);
  wire signed [PRED_W-1:0] pred = $signed(pred_value);
  wire signed [63:0] pend = dt_pend_active ? longint'(pred) - longint'(ref_value) : 0;
  wire signed [63:0] cut = longint'(offset) >>> CUT;
  wire signed [63:0] mix = pend + cut;
  wire signed [63:0] lead = !lp_lead[1] ? 0 : lp_lead[0] ? LEAD : -LEAD;
  wire signed [63:0] kept = (longint'(dt_strobe_q) << TRK_LOOP_FRAC) - (longint'(ref_value) << CUT) +
      longint'(offset);
  wire offset_clear = (longint'(offset) + longint'(rate) + 2 * LOOP_ONE < LOOP_TOP) &&
      (longint'(offset) + longint'(rate) - 2 * LOOP_ONE > -LOOP_TOP);

  // SLEEP CAP
  // The tracker sees the block one cycle late. An own sum of |V| over the
  // blocked cycles in which V ran into F stops V once it reaches the cap of
  // the cycle before. The signed sum of what V added, the size of its latest
  // add and the largest cap of the block are kept for the bound.
  logic block_q;
  logic [TRK_SLEEP_CAP_W-1:0] cap_before_q;
  longint sleep_size_q;
  longint sleep_added_q;
  longint sleep_last_q;
  longint sleep_cap_top_q;
  wire signed [63:0] rate_size = (rate < 0) ? -longint'(rate) : longint'(rate);
  wire sleep_stop = block_q && sleep_size_q >= (longint'(cap_before_q) << TRK_LOOP_FRAC);
  wire signed [63:0] accrual = (dt_accrue && !sleep_stop) ? longint'(rate) : 0;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q <= 1'b0;
      cap_before_q <= '0;
    end else begin
      block_q <= pm_block;
      cap_before_q <= cfg_trk_sleep_cap;
    end
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || !block_q) begin
      sleep_size_q <= 0;
      sleep_added_q <= 0;
      sleep_last_q <= 0;
      sleep_cap_top_q <= longint'(cfg_trk_sleep_cap) << TRK_LOOP_FRAC;
    end else begin
      if (dt_accrue && !sleep_stop) begin
        sleep_size_q <= sleep_size_q + rate_size;
        sleep_added_q <= sleep_added_q + longint'(rate);
        sleep_last_q <= rate_size;
      end
      if ((longint'(cfg_trk_sleep_cap) << TRK_LOOP_FRAC) > sleep_cap_top_q)
        sleep_cap_top_q <= longint'(cfg_trk_sleep_cap) << TRK_LOOP_FRAC;
    end
  end

  // What V carries into F during a block passes the cap by one add at most
  a_sleep_cap :
  assert property (sleep_added_q <= sleep_cap_top_q + sleep_last_q &&
                   -sleep_added_q <= sleep_cap_top_q + sleep_last_q);
  c_sleep_capped :
  cover property (sleep_stop && dt_accrue && rate != 0);

  function automatic int drift_add(logic [DRIFT_W-1:0] drift, int add);
    int sum = int'($signed(drift)) + add;
    if (sum > (1 << (DRIFT_W - 1)) - 1) return (1 << (DRIFT_W - 1)) - 1;
    if (sum < -(1 << (DRIFT_W - 1))) return -(1 << (DRIFT_W - 1));
    return sum;
  endfunction

  function automatic longint hold16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // The loop's C is rebuilt from S, Pend and F two cycles back
  wire signed [63:0] centre_parts = (longint'(dt_strobe_q) << EDGE_FRAC) + pend + cut;
  wire signed [63:0] centre = longint'($signed(lp_centre));

  a_centre_parts :
  assert property (disable iff (span_off) ##2 1'b1 |-> centre == $past(centre_parts, 2));
  a_offset_reported :
  assert property (disable iff (span_off) ##1 1'b1 |-> longint'($signed(cs_offset)) == hold16($past(mix)));

  // ONE ACTION PER CYCLE, ONE TAP PER UPDATE, BETWEEN BURSTS
  // A move is made only in a cycle the tracker knows every CS# of the channel
  // to be high: a burst boundary, a probe result, or an idle slot.
  logic [STROBE_W-1:0] strobe_before;
  always_ff @(posedge clk) strobe_before <= dt_strobe_q;
  wire [STROBE_W-1:0] strobe_delta = dt_strobe_q - strobe_before;
  wire strobe_one_tap = (strobe_delta == 8'd0) || (strobe_delta == 8'd1) || (strobe_delta == 8'hFF);
  wire [5:0] actions = {dt_do_load, dt_do_fw, dt_do_apply, dt_do_capture, dt_do_step, lp_add_valid};
  wire cs_high = boundary || res_any || idle_slot;

  a_one_action :
  assert property ($onehot0(actions));
  a_strobe_one_tap :
  assert property (disable iff (span_off) !(dt_do_load || dt_do_fw || dt_do_apply) |=> strobe_one_tap);
  a_step_cs_high :
  assert property (dt_do_step |-> cs_high);
  a_strobe_moves_cs_high :
  assert property (disable iff (span_off) !(dt_do_load || dt_do_fw || dt_do_apply) ##1
                   dt_strobe_q != $past(dt_strobe_q) |-> $past(cs_high));
  a_step_own_reading :
  assert property (dt_do_step && !boundary && !res_any |-> lp_done && idle_slot);

  // MOVES
  a_up_rounds :
  assert property (dt_move_up |-> mix + lead >= TAP / 2 && dt_strobe_q != '1);
  a_down_rounds :
  assert property (dt_move_down |-> mix + lead < -TAP / 2 && dt_strobe_q != '0);
  a_up_source :
  assert property (dt_move_up |-> (pend >= TAP / 2) == dt_pend_move_up);
  a_down_source :
  assert property (dt_move_down |-> (pend < -TAP / 2) == dt_pend_move_down);
  a_pass_up :
  assert property (dt_pass_up |-> !dt_move_up && !dt_move_down && pend >= TAP / 2 &&
                   longint'(offset) < -LOOP_ONE / 2);
  a_pass_down :
  assert property (dt_pass_down |-> !dt_move_up && !dt_move_down && pend < -TAP / 2 &&
                   longint'(offset) >= LOOP_ONE / 2);
  a_no_move_inside :
  assert property (dt_do_step |-> !(mix + lead >= -TAP / 2 && mix + lead < TAP / 2 && !dt_pass_up &&
                                     !dt_pass_down));
  a_move_keeps_estimate :
  assert property (disable iff (span_off) dt_do_step && offset_clear && !ref_answer |=>
                   kept == $past(kept) + $past(accrual));
  a_apply_keeps_estimate :
  assert property (disable iff (span_off) dt_do_apply && offset_clear && !ref_answer |=>
                   dt_strobe_q == '0 || dt_strobe_q == '1 || kept == $past(kept) + $past(accrual));
  a_drift_moves :
  assert property (disable iff (span_off) dt_offset_minus |=>
                   int'($signed(cs_drift)) == drift_add($past(cs_drift), 1));
  a_drift_moves_down :
  assert property (disable iff (span_off) dt_offset_plus |=>
                   int'($signed(cs_drift)) == drift_add($past(cs_drift), -1));
  a_drift_sources :
  assert property (disable iff (span_off) !dt_offset_minus && !dt_offset_plus && !dt_do_set &&
                   !dt_do_apply |=> $stable(cs_drift));
  a_pend_move_no_drift :
  assert property (disable iff (span_off) (dt_pend_move_up || dt_pend_move_down) |=> $stable(cs_drift));

  // RATE AND OFFSET
  // V changes only at the end of a rate window, by a reading that began
  // outside an acquisition, or by a firmware write.
  logic reading_acq_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reading_acq_q <= 1'b0;
    else if (dt_own_reading) reading_acq_q <= lp_acquiring;
  end

  a_rate_limit :
  assert property (int'(rate) <= TRK_RATE_MAX && int'(rate) >= -TRK_RATE_MAX);
  a_width_range :
  assert property (int'(lp_width) <= WIDTH_TOP);
  a_rate_sources :
  assert property (disable iff (span_off) !lp_window_end && !lp_rate_step && !dt_do_fw && !lp_acq_start |=>
                   $stable(lp_rate));
  a_rate_step_tracking :
  assert property (lp_rate_step |-> !reading_acq_q);
  a_rate_one_source :
  assert property (!(lp_window_end && lp_rate_step));
  a_rate_accrues :
  assert property (disable iff (span_off) !lp_add_valid && !dt_do_step && !dt_do_apply && !dt_do_load &&
                   !dt_do_fw && offset_clear |=> longint'(offset) == longint'($past(offset)) + $past(accrual));
  a_rate_kept_at_load :
  assert property (disable iff (span_off) dt_do_load && !lp_window_end && !lp_rate_step |=> $stable(lp_rate));
  a_rate_cleared_by_write :
  assert property (disable iff (span_off) dt_do_fw |=> lp_rate == '0);
  a_offset_from_load :
  assert property (disable iff (span_off) dt_do_set |=>
                   longint'(offset) == longint'($past($signed(ld_frac))) << CUT);
  a_offset_cleared :
  assert property (disable iff (span_off) dt_do_fw |=> dt_offset_q == '0);
  a_verify_move :
  assert property (disable iff (span_off) dt_do_shift && offset_clear &&
                   longint'($signed(ld_move)) < 4096 && longint'($signed(ld_move)) > -4096 |=>
                   longint'(offset) == longint'($past(offset)) + $past(accrual) +
                   (longint'($past($signed(ld_move))) << CUT));
  // A reading whose F step is made finishes, unless a set load or firmware write replaces the state
  a_reading_finishes :
  assert property (disable iff (span_off) lp_add_valid ##1 !(dt_do_set || dt_do_fw) |=>
                   lp_done || dt_do_set || dt_do_fw);
  a_verify_keeps_strobe :
  assert property (disable iff (span_off) dt_do_shift |=> $stable(dt_strobe_q) && $stable(cs_drift));

  // ACQUISITION
  // Every start makes the CS acquire, and an acquisition ends only after its
  // window has been open for 2^LEN cycles.
  longint window_cycles;
  logic window_full_q;
  wire acq_begin = dt_do_set || dt_do_fw || lp_acq_start;
  wire signed [63:0] window_len = longint'(1) << cfg_trk_acq_len;
  // The window counts the cycles in which V runs into F, from the start that
  // opened it or restarted it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_cycles <= 0;
    else if (!lp_window || acq_begin) window_cycles <= 0;
    else if (dt_accrue) window_cycles <= window_cycles + 1;
  end
  logic acq_before_q;
  logic window_before_q;
  logic begin_before_q;
  longint window_cycles_before_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_before_q <= 1'b0;
      window_before_q <= 1'b0;
      begin_before_q <= 1'b0;
      window_cycles_before_q <= 0;
    end else begin
      acq_before_q <= lp_acquiring;
      window_before_q <= lp_window;
      begin_before_q <= acq_begin;
      window_cycles_before_q <= window_cycles;
    end
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_full_q <= 1'b0;
    else if (acq_begin) window_full_q <= 1'b0;
    else if (lp_window && window_cycles + 1 >= window_len) window_full_q <= 1'b1;
  end

  a_acq_after_set :
  assert property (disable iff (span_off) dt_do_set || dt_do_fw |=> lp_acquiring && cs_acq);
  a_acq_persistent_run :
  assert property (lp_acq_start |-> cfg_trk_acq_run != '0);
  // A persistent error against the sign of V clears V as its acquisition starts
  wire rate_against = lp_acq_up ? (rate < 0) : (rate > 0);
  a_reversal_clears_rate :
  assert property (disable iff (span_off) lp_acq_start && rate_against |=> lp_rate == '0);
  a_start_keeps_rate :
  assert property (disable iff (span_off) lp_acq_start && !rate_against && !lp_window_end |=> $stable(lp_rate));
  c_reversal :
  cover property (lp_acq_start && rate_against);
  logic window_full_before_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_full_before_q <= 1'b0;
    else window_full_before_q <= window_full_q;
  end
  a_acq_ends_after_window :
  assert property (acq_before_q && !lp_acquiring |-> window_full_before_q);
  a_window_length :
  assert property (window_before_q && !lp_window && !begin_before_q |-> window_cycles_before_q + 1 == window_len);
  a_window_inside_acq :
  assert property (lp_window |-> lp_acquiring);
  // One window per acquisition, even for a reading worked in after it closed
  logic window_seen_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_seen_q <= 1'b0;
    else if (acq_begin) window_seen_q <= 1'b0;
    else if (lp_window) window_seen_q <= 1'b1;
  end
  a_window_once :
  assert property (lp_window && !window_before_q |-> !window_seen_q);
  // After a firmware write the acquisition waits for the load that tracks the CS again
  a_acq_held_untracked :
  assert property (disable iff (span_off) lp_acquiring && !dt_accrue |=> lp_acquiring);
  // LEAD
  // S leads C only while the window is open. The lead is set from A, which
  // changes only with an acquiring reading's F step, and is held until the
  // window closes or an acquisition starts.
  a_lead_in_window :
  assert property (lp_lead[1] |-> lp_window);
  a_lead_cleared_at_start :
  assert property (disable iff (span_off) acq_begin |=> !lp_lead[1]);
  a_lead_held :
  assert property (disable iff (span_off) lp_lead[1] && !acq_begin |=> lp_lead[1] || !lp_window);
  a_lead_after_step :
  assert property (disable iff (span_off) lp_lead[1] && !$stable(lp_lead) |-> $past(lp_add_valid, 2));
  a_window_end_in_acq :
  assert property (lp_window_end |-> lp_acquiring);
  a_window_open_at_start :
  assert property (disable iff (span_off) (dt_do_set || dt_do_fw) && cfg_trk_acq_settle == '0 |=> lp_window);
  a_window_closed_at_start :
  assert property (disable iff (span_off) (dt_do_set || dt_do_fw) && cfg_trk_acq_settle != '0 |=> !lp_window);

  // LIVE CODES
  // Deskew codes change only with a set load or a firmware write, never with a probe's ladder
  a_deskew_loads_only :
  assert property (disable iff (span_off) !dt_do_set && !dt_do_fw |=> $stable(dt_deskew_q));
  a_set_load :
  assert property (disable iff (span_off) dt_do_set |=> dt_valid_q && dt_tracked_q);
  a_verify_keeps_tracked :
  assert property (disable iff (span_off) dt_do_shift |=> $stable(dt_tracked_q) && $stable(dt_valid_q));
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
  a_no_pend_without_ref :
  assert property (dt_need_ref_q || (dt_ref_out_q && !dt_ref_stale_q) |-> pend == 0);

  // PROBES
  wire tracking = cfg_en && dt_valid_q && dt_tracked_q && cfg_trk_en && !pm_block &&
      cfg_trk_period != '0 && cs_kref_ok == 2'b11;
  a_due_tracking :
  assert property (cs_due |-> tracking);

  // STARVATION
  // The time in force is ACQ_STARVE while the CS acquires and STARVE
  // otherwise. A due probe that has waited that long from its due point is
  // offered as starved from the next cycle, and only then.
  int wait_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= 0;
    else if (!dt_due_q || probe_take) wait_q <= 0;
    else wait_q <= wait_q + 1;
  end
  wire [TRK_STARVE_W-1:0] starve_limit = lp_acquiring ? TRK_STARVE_W'(cfg_trk_acq_starve) : cfg_trk_starve;
  wire starve_due = dt_due_q && !probe_take && wait_q >= int'(starve_limit);

  a_starved_in_time :
  assert property (disable iff (span_off) starve_due |=> cs_starved);
  a_starved_by_rule :
  assert property (disable iff (span_off) ##1 cs_starved |-> $past(starve_due));
  c_acq_starved :
  cover property (cs_starved && cs_due && lp_acquiring);

  // GRID MODEL
  // An own count of the due grid: restarted at the acquisition period by a
  // set load or a persistent-error start, reloaded with PERIOD >> ACQ_SHIFT
  // (at least 1) while the CS acquires and with PERIOD after. The
  // acquisition period follows the settings one cycle late, as a registered
  // value. A due flag rises exactly when the count expires while the CS tracks.
  logic [TRK_PERIOD_W-1:0] grid_acq_period_q;
  logic [TRK_PERIOD_W-1:0] grid_count_q;
  wire grid_on = cfg_en && dt_valid_q && dt_tracked_q && cfg_trk_en && cfg_trk_period != '0;
  wire [TRK_PERIOD_W-1:0] grid_acq_period = cfg_trk_period >> cfg_trk_acq_shift;
  wire [TRK_PERIOD_W-1:0] grid_period = lp_acquiring ? grid_acq_period_q : cfg_trk_period;
  wire grid_expiry = (grid_count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_acq_period_q <= TRK_PERIOD_W'(1);
      grid_count_q <= '0;
    end else begin
      grid_acq_period_q <= (grid_acq_period == '0) ? TRK_PERIOD_W'(1) : grid_acq_period;
      if (dt_do_set || lp_acq_start) begin
        grid_count_q <= grid_acq_period_q - 1'b1;
      end else if (!grid_on || grid_expiry || grid_count_q >= grid_period) begin
        grid_count_q <= grid_period - 1'b1;
      end else begin
        grid_count_q <= grid_count_q - 1'b1;
      end
    end
  end

  a_due_at_expiry :
  assert property (disable iff (span_off) grid_on && !pm_block && cs_kref_ok == 2'b11 && grid_expiry &&
                   !dt_do_set |=> dt_due_q);
  a_due_only_at_expiry :
  assert property (disable iff (span_off) !$past(dt_due_q) && dt_due_q |-> $past(grid_expiry));
  a_grid_free_running :
  assert property (disable iff (span_off) dt_grid_run && !dt_do_set && !lp_acq_start && !dt_period_end &&
                   dt_period_count_q < dt_period |=> dt_period_count_q == $past(dt_period_count_q) - 1'b1);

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
    end else if (lp_done) begin
      eye_small_seen_q <= eye_below;
    end
  end

  a_trk_err_min_eye :
  assert property (disable iff (span_off) lp_done && eye_below && !eye_small_seen_q |=> dt_err_q);
  a_trk_err_from_update :
  assert property (disable iff (span_off) dt_err_q |-> $past(lp_done && eye_below && !eye_small_seen_q));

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
  cover property (lp_window ##[1:$] lp_window_end);
  c_persistent_start :
  cover property (lp_acq_start);
  c_pend_up :
  cover property (dt_pend_move_up);
  c_loop_up :
  cover property (dt_move_up && !dt_pend_move_up);
  c_loop_down :
  cover property (dt_move_down && !dt_pend_move_down);
  c_pass :
  cover property (dt_pass_up || dt_pass_down);
  c_lead_move :
  cover property ((dt_move_up && mix < TAP / 2) || (dt_move_down && mix >= -TAP / 2));
  c_verify_move :
  cover property (dt_do_shift && dt_tracked_q);
  c_ref_cancelled :
  cover property (ref_grant && !dt_need_ref_q);

endmodule

bind els_trk_cs els_trk_cs_chk u_chk (.*);
