// Drift tracker state of one chip select, with its live codes, loop offset, predicted offset and probe timer.
module els_trk_cs (
    clk,
    rst_n,
    cfg_en,
    cfg_trk_en,
    cfg_trk_auto,
    cfg_trk_period,
    cfg_trk_starve,
    cfg_trk_acq_starve,
    cfg_trk_sleep_cap,
    cfg_trk_min_eye,
    cfg_trk_acq_shift,
    cfg_trk_acq_len,
    cfg_trk_acq_pos_shift,
    cfg_trk_acq_thresh,
    cfg_trk_acq_run,
    cfg_trk_acq_settle,
    cfg_trk_pos_shift,
    cfg_trk_rate_shift,
    cfg_trk_width_shift,
    pm_block,
    pm_apply,
    pd_en,
    pd_reload,
    pd_last_code,
    pred_valid,
    pred_value,
    pred_code,
    ref_grant,
    ref_answer,
    ref_value,
    ld_valid,
    ld_shift,
    ld_strobe,
    ld_deskew,
    ld_frac,
    ld_width,
    ld_kref_e,
    ld_kref_l,
    ld_kref_ok,
    ld_move,
    ld_align,
    ld_drift_add,
    fw_we,
    fw_strobe,
    fw_deskew,
    fw_valid,
    boundary,
    idle_slot,
    res_any,
    probe_take,
    probe_starved,
    probe_issue,
    res_done,
    res_stale,
    res_side,
    res_bad,
    res_saturated,
    res_reading,
    cs_due,
    cs_starved,
    cs_side,
    cs_need_ref,
    cs_busy,
    cs_run,
    cs_strobe,
    cs_deskew,
    cs_valid,
    cs_tracked,
    cs_early,
    cs_late,
    cs_probe_early,
    cs_probe_late,
    cs_early_fx,
    cs_late_fx,
    cs_kref_e,
    cs_kref_l,
    cs_kref_ok,
    cs_rate,
    cs_align,
    cs_pending,
    cs_applied,
    cs_moving,
    cs_drift,
    cs_offset,
    cs_acq,
    cs_frac,
    cs_width,
    cs_probes,
    cs_fails,
    cs_starve_count,
    cs_err,
    cs_retrain
);

  `include "els_defs.vh"
  `include "els_sat.vh"

  localparam integer REF_W = PRED_W + 2;  // guard bits for a reference moved by whole taps
  localparam integer PEND_FX_W = REF_W + 1;  // P - REF in 1/256 tap
  localparam integer PEND_W = PEND_FX_W - PRED_FRAC;  // whole taps of Pend
  localparam integer CUT_W = TRK_LOOP_W - (TRK_LOOP_FRAC - PRED_FRAC);  // F cut to 1/256 tap
  localparam integer MIX_W = PEND_FX_W + 2;  // Pend + F in 1/256 tap
  localparam integer MIX_SPLIT_W = MIX_W / 2;  // low part of a carry-select sum
  localparam integer WHOLE_W = MIX_W - PRED_FRAC + 1;  // taps of F in an apply
  localparam integer POS_W = WHOLE_W + 1;  // code plus offset before clamping
  localparam integer MOVED_W = STROBE_W + 2;
  localparam integer SUM_W = TRK_LOOP_W + 2;
  localparam integer SPLIT_W = SUM_W / 2;  // low part of a carry-select sum, as wide as the high
  localparam integer DRIFT_SUM_W = DRIFT_W + 4;
  localparam integer OFFSET_W = 16;
  localparam integer SLEEP_SUM_W = TRK_SLEEP_CAP_W + TRK_LOOP_FRAC + 1;
  localparam signed [MIX_W-1:0] HALF_TAP = 1 <<< (PRED_FRAC - 1);
  localparam signed [MIX_W-1:0] LEAD_TAP = 3 <<< (PRED_FRAC - 4);
  localparam signed [REF_W-1:0] REF_TAP = 1 <<< PRED_FRAC;
  localparam signed [SUM_W-1:0] LOOP_TAP = 1 <<< TRK_LOOP_FRAC;
  localparam signed [SUM_W-1:0] LOOP_MAX = (1 <<< (TRK_LOOP_W - 1)) - 1;
  localparam signed [SUM_W-1:0] LOOP_MIN = -(1 <<< (TRK_LOOP_W - 1));
  localparam [STROBE_W-1:0] CODE_MAX = {STROBE_W{1'b1}};
  localparam [STROBE_W-1:0] CODE_MIN = {STROBE_W{1'b0}};
  localparam [DESKEW_BUS_W-1:0] DESKEW_RESET = {DQ_BITS{DESKEW_HOME}};
  localparam integer HALF_LSB = TRK_LOOP_FRAC - 1;

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  input wire cfg_en;
  input wire cfg_trk_en;
  input wire cfg_trk_auto;
  input wire [TRK_PERIOD_W-1:0] cfg_trk_period;
  input wire [TRK_STARVE_W-1:0] cfg_trk_starve;
  input wire [TRK_ACQ_STARVE_W-1:0] cfg_trk_acq_starve;
  input wire [TRK_SLEEP_CAP_W-1:0] cfg_trk_sleep_cap;
  input wire [EYE_W-1:0] cfg_trk_min_eye;
  input wire [TRK_ACQ_SHIFT_W-1:0] cfg_trk_acq_shift;
  input wire [TRK_ACQ_LEN_W-1:0] cfg_trk_acq_len;
  input wire [TRK_POS_SHIFT_W-1:0] cfg_trk_acq_pos_shift;
  input wire [TRK_ACQ_THRESH_W-1:0] cfg_trk_acq_thresh;
  input wire [TRK_ACQ_RUN_W-1:0] cfg_trk_acq_run;
  input wire [TRK_ACQ_SETTLE_W-1:0] cfg_trk_acq_settle;
  input wire [TRK_POS_SHIFT_W-1:0] cfg_trk_pos_shift;
  input wire [TRK_RATE_SHIFT_W-1:0] cfg_trk_rate_shift;
  input wire [TRK_WIDTH_SHIFT_W-1:0] cfg_trk_width_shift;
  input wire pm_block;
  input wire pm_apply;

  // PREDICTIONS
  input wire pd_en;
  input wire pd_reload;
  input wire [TEMP_W-1:0] pd_last_code;
  input wire pred_valid;
  input wire [PRED_W-1:0] pred_value;
  input wire [TEMP_W-1:0] pred_code;
  input wire ref_grant;
  input wire ref_answer;
  input wire [PRED_W-1:0] ref_value;

  // CODE LOADS
  input wire ld_valid;
  input wire ld_shift;  // verify move: F and the apply only
  input wire [STROBE_W-1:0] ld_strobe;
  input wire [DESKEW_BUS_W-1:0] ld_deskew;
  input wire [FRAC_W-1:0] ld_frac;
  input wire [TRK_WIDTH_W-1:0] ld_width;
  input wire [KREF_W-1:0] ld_kref_e;
  input wire [KREF_W-1:0] ld_kref_l;
  input wire ld_kref_ok;
  input wire [EDGE_FX_W-1:0] ld_move;  // signed taps, EDGE_FRAC fraction bits
  input wire [TEMP_W-1:0] ld_align;
  input wire [DRIFT_W-1:0] ld_drift_add;  // signed taps counted into R
  input wire fw_we;
  input wire [STROBE_W-1:0] fw_strobe;
  input wire [DESKEW_BUS_W-1:0] fw_deskew;
  input wire fw_valid;

  // PROBES
  input wire boundary;
  input wire idle_slot;
  input wire res_any;  // probe result of any CS of the channel
  input wire probe_take;
  input wire probe_starved;  // the issued probe was taken without an idle slot
  input wire probe_issue;
  input wire res_done;
  input wire res_stale;
  input wire res_side;  // 0 early probe, 1 late probe
  input wire res_bad;  // cut or timed out, no reading
  input wire res_saturated;
  input wire [READ_W-1:0] res_reading;

  // STATE
  output wire cs_due;
  output wire cs_starved;
  output wire cs_side;
  output wire cs_need_ref;
  output wire cs_busy;  // a reading is still being worked in
  output wire cs_run;  // tracking on, sleep aside
  output wire [STROBE_W-1:0] cs_strobe;
  output wire [DESKEW_BUS_W-1:0] cs_deskew;
  output wire cs_valid;
  output wire cs_tracked;
  output wire [EYE_W-1:0] cs_early;
  output wire [EYE_W-1:0] cs_late;
  output wire [STROBE_W-1:0] cs_probe_early;
  output wire [STROBE_W-1:0] cs_probe_late;
  output wire [EDGE_FX_W-1:0] cs_early_fx;
  output wire [EDGE_FX_W-1:0] cs_late_fx;
  output wire [EDGE_FX_W-1:0] cs_kref_e;
  output wire [EDGE_FX_W-1:0] cs_kref_l;
  output wire [1:0] cs_kref_ok;
  output wire [TRK_RATE_W-1:0] cs_rate;
  output wire [TEMP_W-1:0] cs_align;
  output wire [PRED_W-1:0] cs_pending;  // whole taps of Pend
  output wire cs_applied;  // no whole offset owed to an apply
  output wire cs_moving;  // a decided code change has not reached the live codes yet
  output wire [DRIFT_W-1:0] cs_drift;
  output wire [OFFSET_W-1:0] cs_offset;  // C - S in 1/256 tap
  output wire cs_acq;
  output wire [FRAC_W-1:0] cs_frac;
  output wire [TRK_WIDTH_W-1:0] cs_width;
  output wire [TRK_CNT_W-1:0] cs_probes;
  output wire [TRK_CNT_W-1:0] cs_fails;
  output wire [TRK_CNT_W-1:0] cs_starve_count;
  output wire cs_err;
  output wire cs_retrain;

  reg [STROBE_W-1:0] dt_strobe_q;
  reg [STROBE_W-1:0] dt_strobe_d_q;
  reg [DESKEW_BUS_W-1:0] dt_deskew_q;
  reg dt_valid_q;
  reg dt_tracked_q;
  reg [TEMP_W-1:0] dt_align_q;
  reg signed [DRIFT_W-1:0] dt_drift_q;
  reg signed [TRK_LOOP_W-1:0] dt_offset_q;
  reg signed [REF_W-1:0] dt_ref_q;
  reg dt_ref_valid_q;
  reg dt_need_ref_q;
  reg dt_ref_out_q;
  reg dt_ref_stale_q;
  reg dt_apply_q;  // whole estimate requested, taken once the reference is known
  reg dt_apply_cap_q;  // whole taps of Pend and of Pend + F taken
  reg dt_apply_sum_q;  // strobe moved by Pend's taps, F's taps formed
  reg dt_apply_fit_q;  // strobe moved by F's taps, and the part of them that fits
  reg dt_apply_go_q;  // moved in this cycle
  reg [1:0] dt_apply_tail_q;  // cycles until the estimates show the move
  reg signed [PEND_W-1:0] dt_apply_pend_q;
  reg signed [WHOLE_W-1:0] dt_apply_mix_q;
  reg signed [WHOLE_W-1:0] dt_apply_whole_q;
  reg [STROBE_W-1:0] dt_apply_base_q;
  reg [STROBE_W-1:0] dt_apply_strobe_q;
  reg signed [MOVED_W-1:0] dt_apply_moved_q;
  reg dt_err_state_q;
  reg dt_err_q;
  reg dt_retrain_q;
  reg [PRED_W-1:0] dt_pending_q;
  reg signed [PEND_FX_W-1:0] dt_pend_q;
  reg signed [MIX_W-1:0] dt_est_q;

  wire lp_add_valid;
  wire lp_add_due;
  wire [TRK_LOOP_W-1:0] lp_add;
  wire [TRK_RATE_W-1:0] lp_rate;
  wire [TRK_WIDTH_W-1:0] lp_width;
  wire lp_busy;
  wire lp_done;
  wire lp_eye_small;
  wire lp_acquiring;
  wire lp_acq_start;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  wire lp_acq_up;
  wire lp_window;
  wire lp_window_end;
  wire [1:0] lp_lead;
  wire lp_rate_step;
  wire [EDGE_FX_W+1:0] lp_centre;
  /* verilator lint_on UNUSEDSIGNAL */

  // PENDING OFFSET AND THE ROUNDING OF C
  // Pend = P - REF at full precision, 0 while the reference is awaited. The
  // sums take P and REF whether or not Pend is active, and pd_en, which comes
  // late from the registers, picks between them and F alone after the adders.
  wire dt_pend_ready = pred_valid & dt_ref_valid_q & dt_valid_q;
  wire dt_pend_active = pd_en & dt_pend_ready;
  wire signed [MIX_W-1:0] dt_pred_ext = $signed(
      {{(MIX_W - PRED_W) {pred_value[PRED_W-1]}}, pred_value}
  );
  wire signed [MIX_W-1:0] dt_ref_ext = $signed({{(MIX_W - REF_W) {dt_ref_q[REF_W-1]}}, dt_ref_q});
  wire signed [MIX_W-1:0] dt_cut_ext = $signed(
      {{(MIX_W - CUT_W) {dt_offset_q[TRK_LOOP_W-1]}}, dt_offset_q[TRK_LOOP_W-1:TRK_LOOP_W-CUT_W]}
  );
  wire signed [MIX_W-1:0] dt_pend_all = dt_pred_ext - dt_ref_ext;
  wire signed [MIX_W-1:0] dt_mix_all = dt_pred_ext - dt_ref_ext + dt_cut_ext;
  /* verilator lint_off UNUSEDSIGNAL */
  // Pend fits its register, the top guard bits are for the sums with F
  wire signed [MIX_W-1:0] dt_pend_fx = dt_pend_active ? dt_pend_all : {MIX_W{1'b0}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [MIX_W-1:0] dt_mix = dt_pend_active ? dt_mix_all : dt_cut_ext;  // X = Pend + F

  // Whole taps of Pend and X, as floor(value + 1/2)
  /* verilator lint_off UNUSEDSIGNAL */
  // Whole taps only, and the top guard bits of a Pend that always fits
  wire signed [MIX_W-1:0] dt_pend_round = dt_pred_ext - dt_ref_ext + HALF_TAP;
  wire signed [MIX_W-1:0] dt_mix_round = dt_pred_ext - dt_ref_ext + dt_cut_ext + HALF_TAP;
  wire signed [MIX_W-1:0] dt_cut_round = dt_cut_ext + HALF_TAP;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PEND_W-1:0] dt_pend_round_whole = dt_pend_round[PEND_FX_W-1:PRED_FRAC];
  wire dt_pend_zero = (dt_pend_round_whole == {PEND_W{1'b0}});
  wire signed [PEND_W-1:0] dt_pend_whole = dt_pend_active ? dt_pend_round_whole : {PEND_W{1'b0}};
  wire signed [WHOLE_W-1:0] dt_mix_whole = dt_pend_active ? $signed(
      {dt_mix_round[MIX_W-1], dt_mix_round[MIX_W-1:PRED_FRAC]}
  ) : $signed(
      {dt_cut_round[MIX_W-1], dt_cut_round[MIX_W-1:PRED_FRAC]}
  );

  // F >= 1/2 and F < -1/2 are read from the top bits of F alone
  wire dt_offset_up = ~dt_offset_q[TRK_LOOP_W-1] & (|dt_offset_q[TRK_LOOP_W-2:HALF_LSB]);
  wire dt_offset_down = dt_offset_q[TRK_LOOP_W-1] & ~(&dt_offset_q[TRK_LOOP_W-2:HALF_LSB]);

  // Moves round X + D, with the lead D of an open rate window
  wire signed [MIX_W-1:0] dt_lead_fx = !lp_lead[1] ? {MIX_W{1'b0}} : lp_lead[0] ? LEAD_TAP : -LEAD_TAP;
  wire dt_cut_up = (dt_cut_ext >= HALF_TAP - dt_lead_fx);
  wire dt_cut_down = (dt_cut_ext < -HALF_TAP - dt_lead_fx);

  // MOVE COMPARES
  // The compares take P and REF whether or not Pend is active, and pd_en
  // picks the outcome last. Without Pend, X is F cut to 1/256 tap, whose
  // compares with one half are those of F itself. Each compare is the sign of
  // P - REF (+ F) + constant in carry-save form, finished by a carry-select
  // adder, because synthesis otherwise chains two ripple adders here.
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the sign of a compare is kept
  function mix_sign;
    input [MIX_W-1:0] first;
    input [MIX_W-1:0] second;
    input [MIX_W-1:0] third;
    input [MIX_W-1:0] fourth;
    reg [MIX_W-1:0] bits;
    reg [MIX_W-1:0] carries;
    reg [MIX_W-1:0] sum_bits;
    reg [MIX_W-1:0] sum_carries;
    reg [MIX_SPLIT_W:0] low;
    reg [MIX_W-MIX_SPLIT_W-1:0] high_zero;
    reg [MIX_W-MIX_SPLIT_W:0] high_one;
    begin
      bits = first ^ second ^ third;
      carries = {
        (first[MIX_W-2:0] & second[MIX_W-2:0]) | (first[MIX_W-2:0] & third[MIX_W-2:0]) |
          (second[MIX_W-2:0] & third[MIX_W-2:0]),
        1'b0
      };
      sum_bits = bits ^ carries ^ fourth;
      sum_carries = {
        (bits[MIX_W-2:0] & carries[MIX_W-2:0]) | (bits[MIX_W-2:0] & fourth[MIX_W-2:0]) |
          (carries[MIX_W-2:0] & fourth[MIX_W-2:0]),
        1'b0
      };
      low = {1'b0, sum_bits[MIX_SPLIT_W-1:0]} + {1'b0, sum_carries[MIX_SPLIT_W-1:0]};
      high_zero = sum_bits[MIX_W-1:MIX_SPLIT_W] + sum_carries[MIX_W-1:MIX_SPLIT_W];
      high_one = {sum_bits[MIX_W-1:MIX_SPLIT_W], 1'b1} + {sum_carries[MIX_W-1:MIX_SPLIT_W], 1'b1};
      mix_sign = low[MIX_SPLIT_W] ? high_one[MIX_W-MIX_SPLIT_W] : high_zero[MIX_W-MIX_SPLIT_W-1];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // -REF is its complement plus one, which joins the constant
  wire [MIX_W-1:0] dt_ref_not = ~dt_ref_ext;
  wire dt_pend_high_neg = mix_sign(dt_pred_ext, dt_ref_not, {MIX_W{1'b0}}, 1 - HALF_TAP);
  wire dt_pend_low_neg = mix_sign(dt_pred_ext, dt_ref_not, {MIX_W{1'b0}}, 1 + HALF_TAP);
  wire dt_mix_high_neg = mix_sign(dt_pred_ext, dt_ref_not, dt_cut_ext, 1 - HALF_TAP + dt_lead_fx);
  wire dt_mix_low_neg = mix_sign(dt_pred_ext, dt_ref_not, dt_cut_ext, 1 + HALF_TAP + dt_lead_fx);
  wire dt_x_up_on = dt_pend_ready ? ~dt_mix_high_neg : dt_cut_up;  // X + D >= 1/2
  wire dt_x_down_on = dt_pend_ready ? dt_mix_low_neg : dt_cut_down;  // X + D < -1/2
  wire dt_pend_up_on = dt_pend_ready & ~dt_pend_high_neg;  // Pend >= 1/2
  wire dt_pend_down_on = dt_pend_ready & dt_pend_low_neg;  // Pend < -1/2

  // ACTION OF THIS CYCLE
  // One code update per cycle. A load or firmware write wins, then the whole
  // estimate, then the loop's F update, then a one-tap move. The whole
  // estimate runs over four cycles (capture, sum, fit, move), and F and S
  // wait for it.
  wire dt_ref_idle = ~dt_need_ref_q & ~dt_ref_out_q;
  wire dt_accrue = dt_valid_q & dt_tracked_q;
  wire dt_do_load = ld_valid;
  wire dt_do_set = ld_valid & ~ld_shift;
  wire dt_do_shift = ld_valid & ld_shift;
  wire dt_do_fw = ~dt_do_load & fw_we;
  wire dt_reload = dt_do_load | dt_do_fw;
  wire dt_set_reload = dt_do_set | dt_do_fw;  // codes replaced, references start again
  wire dt_apply_busy = dt_apply_cap_q | dt_apply_sum_q | dt_apply_fit_q | dt_apply_go_q;
  wire dt_do_apply = ~dt_reload & dt_apply_go_q;
  wire dt_do_capture = ~dt_reload & ~dt_apply_busy & dt_apply_q & dt_ref_idle;
  wire dt_hold = dt_reload | dt_apply_busy | dt_do_capture;

  // UPDATES
  // A move is made only in the cycle of an update, while every CS# of the
  // channel is high: a burst boundary, a result of another probe, or the end
  // of this CS's reading in an idle slot. The CS's own result is left to the
  // loop, so the move sees the new F.
  wire dt_own_result = res_done & ~res_stale & ~dt_reload;
  wire dt_own_reading = dt_own_result & ~res_bad;
  wire dt_update = boundary | (res_any & ~dt_own_reading) | (lp_done & idle_slot);

  // Outcome with Pend active and with it off, picked by pd_en
  wire dt_strobe_top = (dt_strobe_q == CODE_MAX);
  wire dt_strobe_bottom = (dt_strobe_q == CODE_MIN);
  wire dt_up_on = dt_x_up_on & ~dt_strobe_top;
  wire dt_down_on = dt_x_down_on & ~dt_strobe_bottom;
  wire dt_up_off = dt_cut_up & ~dt_strobe_top;
  wire dt_down_off = dt_cut_down & ~dt_strobe_bottom;
  wire dt_pass_fwd_on = ~dt_up_on & ~dt_down_on & dt_pend_up_on & dt_offset_down;
  wire dt_pass_back_on = ~dt_up_on & ~dt_down_on & dt_pend_down_on & dt_offset_up;
  wire dt_up = pd_en ? dt_up_on : dt_up_off;
  wire dt_down = pd_en ? dt_down_on : dt_down_off;
  wire dt_pend_up = pd_en & dt_pend_up_on;
  wire dt_pend_down = pd_en & dt_pend_down_on;
  wire dt_pass_fwd = pd_en & dt_pass_fwd_on;
  wire dt_pass_back = pd_en & dt_pass_back_on;
  wire dt_step_work = dt_up | dt_down | dt_pass_fwd | dt_pass_back;
  wire dt_do_step = dt_update & ~dt_hold & ~lp_add_valid & dt_step_work;
  wire dt_move_up = dt_do_step & dt_up;
  wire dt_move_down = dt_do_step & dt_down;
  wire dt_pend_move_up = dt_move_up & dt_pend_up;
  wire dt_pend_move_down = dt_move_down & dt_pend_down;
  wire dt_loop_up = dt_move_up & ~dt_pend_up;  // tap taken from F
  wire dt_loop_down = dt_move_down & ~dt_pend_down;
  wire dt_pass_up = dt_do_step & dt_pass_fwd;  // tap from Pend into F
  wire dt_pass_down = dt_do_step & dt_pass_back;
  wire dt_ref_up = dt_pend_move_up | dt_pass_up;
  wire dt_ref_down = dt_pend_move_down | dt_pass_down;
  wire dt_offset_minus = dt_loop_up | dt_pass_down;  // F loses a tap and R gains one
  wire dt_offset_plus = dt_loop_down | dt_pass_up;

  // Clamp a moved code to the tap range
  function [STROBE_W-1:0] clamp_code;
    input signed [POS_W-1:0] position;
    begin
      if (position < 0) begin
        clamp_code = CODE_MIN;
      end else if (position > $signed({{(POS_W - STROBE_W) {1'b0}}, CODE_MAX})) begin
        clamp_code = CODE_MAX;
      end else begin
        clamp_code = position[STROBE_W-1:0];
      end
    end
  endfunction

  // Add to the drift term, held to its range
  /* verilator lint_off UNUSEDSIGNAL */
  function [DRIFT_W-1:0] drift_sum;
    input signed [DRIFT_W-1:0] drift;
    input signed [DRIFT_SUM_W-1:0] amount;
    reg signed [DRIFT_SUM_W-1:0] sum;
    reg [SAT_W-1:0] held;
    begin
      sum = $signed({{(DRIFT_SUM_W - DRIFT_W) {drift[DRIFT_W-1]}}, drift}) + amount;
      held = sat_fit({{(SAT_W - DRIFT_SUM_W) {sum[DRIFT_SUM_W-1]}}, sum}, DRIFT_W);
      drift_sum = held[DRIFT_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // WHOLE ESTIMATE
  wire signed [POS_W-1:0] dt_apply_pend_ext = $signed(
      {{(POS_W - PEND_W) {dt_apply_pend_q[PEND_W-1]}}, dt_apply_pend_q}
  );
  wire signed [WHOLE_W-1:0] dt_apply_pend_whole = $signed(
      {{(WHOLE_W - PEND_W) {dt_apply_pend_q[PEND_W-1]}}, dt_apply_pend_q}
  );
  wire signed [POS_W-1:0] dt_apply_whole_ext = $signed(
      {dt_apply_whole_q[WHOLE_W-1], dt_apply_whole_q}
  );
  wire signed [POS_W-1:0] dt_strobe_pos = $signed({{(POS_W - STROBE_W) {1'b0}}, dt_strobe_q});
  wire signed [POS_W-1:0] dt_base_pos = $signed({{(POS_W - STROBE_W) {1'b0}}, dt_apply_base_q});
  wire signed [POS_W-1:0] dt_fit_pos = dt_base_pos + dt_apply_whole_ext;
  wire dt_fit_low = dt_fit_pos < 0;
  wire dt_fit_high = dt_fit_pos > $signed({{(POS_W - STROBE_W) {1'b0}}, CODE_MAX});
  wire signed [REF_W-1:0] dt_ref_whole = dt_ref_q + ($signed(
      {{(REF_W - PEND_W) {dt_apply_pend_q[PEND_W-1]}}, dt_apply_pend_q}
  ) <<< PRED_FRAC);
  wire signed [REF_W-1:0] dt_ref_tap_up = dt_ref_q + REF_TAP;
  wire signed [REF_W-1:0] dt_ref_tap_down = dt_ref_q - REF_TAP;
  wire signed [REF_W-1:0] dt_ref_moved = dt_do_apply ? dt_ref_whole :
      dt_ref_down ? dt_ref_tap_down : dt_ref_tap_up;
  wire signed [DRIFT_SUM_W-1:0] dt_whole_ext = $signed(
      {{(DRIFT_SUM_W - MOVED_W) {dt_apply_moved_q[MOVED_W-1]}}, dt_apply_moved_q}
  );
  wire signed [DRIFT_SUM_W-1:0] dt_ld_drift_ext = $signed(
      {{(DRIFT_SUM_W - DRIFT_W) {ld_drift_add[DRIFT_W-1]}}, ld_drift_add}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_apply_cap_q <= 1'b0;
      dt_apply_sum_q <= 1'b0;
      dt_apply_fit_q <= 1'b0;
      dt_apply_go_q <= 1'b0;
      dt_apply_tail_q <= 2'd0;
      dt_apply_pend_q <= {PEND_W{1'b0}};
      dt_apply_mix_q <= {WHOLE_W{1'b0}};
      dt_apply_whole_q <= {WHOLE_W{1'b0}};
      dt_apply_base_q <= CODE_MIN;
      dt_apply_strobe_q <= CODE_MIN;
      dt_apply_moved_q <= {MOVED_W{1'b0}};
    end else begin
      dt_apply_cap_q <= dt_do_capture;
      dt_apply_sum_q <= dt_apply_cap_q & ~dt_reload;
      dt_apply_fit_q <= dt_apply_sum_q & ~dt_reload;
      dt_apply_go_q  <= dt_apply_fit_q & ~dt_reload;
      if (dt_do_apply) begin
        dt_apply_tail_q <= 2'd3;
      end else if (dt_apply_tail_q != 2'd0) begin
        dt_apply_tail_q <= dt_apply_tail_q - 1'b1;
      end
      if (dt_do_capture) begin
        dt_apply_pend_q <= dt_pend_whole;
        dt_apply_mix_q  <= dt_mix_whole;
      end
      if (dt_apply_cap_q) begin
        dt_apply_base_q  <= clamp_code(dt_strobe_pos + dt_apply_pend_ext);
        dt_apply_whole_q <= dt_accrue ? dt_apply_mix_q - dt_apply_pend_whole : {WHOLE_W{1'b0}};
      end
      // Only the part of F's taps that fits the code range moves S and leaves F
      if (dt_apply_fit_q) begin
        if (dt_fit_low) begin
          dt_apply_strobe_q <= CODE_MIN;
          dt_apply_moved_q  <= -$signed({2'b00, dt_apply_base_q});
        end else if (dt_fit_high) begin
          dt_apply_strobe_q <= CODE_MAX;
          dt_apply_moved_q  <= $signed({2'b00, ~dt_apply_base_q});
        end else begin
          dt_apply_strobe_q <= dt_fit_pos[STROBE_W-1:0];
          dt_apply_moved_q  <= dt_apply_whole_q[MOVED_W-1:0];
        end
      end
    end
  end

  // SLEEP CAP
  // V stops once |V|, summed over the blocked cycles that added it, reaches SLEEP_CAP taps.
  // The block and the compare are registered to keep the power manager and the registers
  // off the path into F, so a block is seen one cycle late.
  reg dt_block_q;
  reg dt_sleep_full_q;
  reg [SLEEP_SUM_W-1:0] dt_sleep_sum_q;
  wire [SLEEP_SUM_W-1:0] dt_rate_size = {
    {(SLEEP_SUM_W - TRK_RATE_W) {1'b0}}, lp_rate ^ {TRK_RATE_W{lp_rate[TRK_RATE_W-1]}}
  };
  wire [SLEEP_SUM_W-1:0] dt_sleep_next = !dt_block_q ? {SLEEP_SUM_W{1'b0}} :
      (dt_accrue & ~dt_sleep_full_q) ? dt_sleep_sum_q + dt_rate_size + lp_rate[TRK_RATE_W-1] :
      dt_sleep_sum_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_block_q <= 1'b0;
      dt_sleep_full_q <= 1'b0;
      dt_sleep_sum_q <= {SLEEP_SUM_W{1'b0}};
    end else begin
      dt_block_q <= pm_block;
      dt_sleep_full_q <= pm_block &
          (dt_sleep_next[SLEEP_SUM_W-1:TRK_LOOP_FRAC] >= {1'b0, cfg_trk_sleep_cap});
      dt_sleep_sum_q <= dt_sleep_next;
    end
  end

  // LOOP OFFSET
  // V runs into F every cycle while the codes are VALID and TRACKED, outside
  // the sleep cap, and at most one other change of F comes with it.
  wire signed [SUM_W-1:0] dt_rate_ext = $signed(
      {{(SUM_W - TRK_RATE_W) {lp_rate[TRK_RATE_W-1]}}, lp_rate}
  );
  wire signed [SUM_W-1:0] dt_add_ext = $signed(
      {{(SUM_W - TRK_LOOP_W) {lp_add[TRK_LOOP_W-1]}}, lp_add}
  );
  wire signed [SUM_W-1:0] dt_move_ext = $signed(
      {
        {(SUM_W - EDGE_FX_W - TRK_LOOP_FRAC + EDGE_FRAC) {ld_move[EDGE_FX_W-1]}},
        ld_move,
        {(TRK_LOOP_FRAC - EDGE_FRAC) {1'b0}}
      }
  );
  wire signed [SUM_W-1:0] dt_whole_loop = $signed(
      {
        {(SUM_W - MOVED_W - TRK_LOOP_FRAC) {dt_apply_moved_q[MOVED_W-1]}},
        dt_apply_moved_q,
        {TRK_LOOP_FRAC{1'b0}}
      }
  );
  wire [TRK_LOOP_W-1:0] dt_frac_loop = {
    {(TRK_LOOP_W - FRAC_W - TRK_LOOP_FRAC + EDGE_FRAC) {ld_frac[FRAC_W-1]}},
    ld_frac,
    {(TRK_LOOP_FRAC - EDGE_FRAC) {1'b0}}
  };

  // CANDIDATE SUMS
  // Each candidate adds F, V and one more term in carry-save form ahead of a
  // carry-select adder, and is held to the range of F on its own. The load,
  // apply and loop terms are picked by decodes of registers before the adder,
  // and only the tap moves select late, after it. The adders are written as
  // gates on purpose: synthesis shares sum operators under a select, which
  // puts the tap-move decision in front of a carry chain.

  // Carry chain from a carry in to the top bit
  function [SUM_W-SPLIT_W-1:0] chain;
    input [SUM_W-SPLIT_W-1:0] first;
    input [SUM_W-SPLIT_W-1:0] second;
    input carry_in;
    integer bit_index;
    reg carry;
    begin
      carry = carry_in;
      for (bit_index = 0; bit_index < SUM_W - SPLIT_W; bit_index = bit_index + 1) begin
        chain[bit_index] = first[bit_index] ^ second[bit_index] ^ carry;
        carry = (first[bit_index] & second[bit_index]) | (first[bit_index] & carry) |
            (second[bit_index] & carry);
      end
    end
  endfunction

  // Carry out of the low part
  function chain_out;
    input [SPLIT_W-1:0] first;
    input [SPLIT_W-1:0] second;
    input carry_in;
    integer bit_index;
    reg carry;
    begin
      carry = carry_in;
      for (bit_index = 0; bit_index < SPLIT_W; bit_index = bit_index + 1) begin
        carry = (first[bit_index] & second[bit_index]) | (first[bit_index] & carry) |
            (second[bit_index] & carry);
      end
      chain_out = carry;
    end
  endfunction

  function [SUM_W-1:0] sum3;
    input [SUM_W-1:0] first;
    input [SUM_W-1:0] second;
    input [SUM_W-1:0] third;
    input carry_in;
    reg [SUM_W-2:0] carries;
    reg [SUM_W-1:0] bits;
    reg [SUM_W-1:0] shifted;
    reg low_carry;
    begin
      carries = (first[SUM_W-2:0] & second[SUM_W-2:0]) | (first[SUM_W-2:0] & third[SUM_W-2:0]) |
          (second[SUM_W-2:0] & third[SUM_W-2:0]);
      bits = first ^ second ^ third;
      shifted = {carries, carry_in};
      low_carry = chain_out(bits[SPLIT_W-1:0], shifted[SPLIT_W-1:0], 1'b0);
      sum3 = {
        low_carry ? chain(
            bits[SUM_W-1:SPLIT_W], shifted[SUM_W-1:SPLIT_W], 1'b1
        ) : chain(
            bits[SUM_W-1:SPLIT_W], shifted[SUM_W-1:SPLIT_W], 1'b0
        ),
        chain(bits[SPLIT_W-1:0], shifted[SPLIT_W-1:0], 1'b0)
      };
    end
  endfunction

  // The limits are the range of F, so its guard bits tell an overflow without a compare
  function [TRK_LOOP_W-1:0] loop_held;
    input [SUM_W-1:0] sum;
    reg [SUM_W-TRK_LOOP_W:0] top;
    begin
      top = sum[SUM_W-1:TRK_LOOP_W-1];
      if (~top[SUM_W-TRK_LOOP_W] & (|top)) begin
        loop_held = LOOP_MAX[TRK_LOOP_W-1:0];
      end else if (top[SUM_W-TRK_LOOP_W] & ~(&top)) begin
        loop_held = LOOP_MIN[TRK_LOOP_W-1:0];
      end else begin
        loop_held = sum[TRK_LOOP_W-1:0];
      end
    end
  endfunction

  wire [SUM_W-1:0] dt_offset_ext = {
    {(SUM_W - TRK_LOOP_W) {dt_offset_q[TRK_LOOP_W-1]}}, dt_offset_q
  };
  wire [SUM_W-1:0] dt_accrual = (dt_accrue & ~dt_sleep_full_q) ? dt_rate_ext : {SUM_W{1'b0}};
  reg [SUM_W-1:0] dt_early_term;

  // The picks leave out the reload terms of the action decode: a set load or
  // firmware write replaces F whatever the sum, and a verify move wins here.
  wire dt_term_move = dt_do_shift;
  wire dt_term_whole = dt_apply_go_q;
  wire dt_term_add = lp_add_due & ~dt_apply_busy & ~(dt_apply_q & dt_ref_idle);

  // The apply subtracts its taps as the complement plus a carry in
  always @(*) begin
    if (dt_term_move) begin
      dt_early_term = dt_move_ext;
    end else if (dt_term_whole) begin
      dt_early_term = ~dt_whole_loop;
    end else if (dt_term_add) begin
      dt_early_term = dt_add_ext;
    end else begin
      dt_early_term = {SUM_W{1'b0}};
    end
  end

  wire dt_early_carry = ~dt_term_move & dt_term_whole;
  wire [SUM_W-1:0] dt_sum_early = sum3(dt_offset_ext, dt_accrual, dt_early_term, dt_early_carry);
  wire [SUM_W-1:0] dt_sum_minus = sum3(dt_offset_ext, dt_accrual, -LOOP_TAP, 1'b0);
  wire [SUM_W-1:0] dt_sum_plus = sum3(dt_offset_ext, dt_accrual, LOOP_TAP, 1'b0);
  wire [TRK_LOOP_W-1:0] dt_held_early = loop_held(dt_sum_early);
  wire [TRK_LOOP_W-1:0] dt_held_minus = loop_held(dt_sum_minus);
  wire [TRK_LOOP_W-1:0] dt_held_plus = loop_held(dt_sum_plus);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_offset_q <= {TRK_LOOP_W{1'b0}};
    end else if (dt_do_set) begin
      dt_offset_q <= dt_frac_loop;
    end else if (dt_do_fw) begin
      dt_offset_q <= {TRK_LOOP_W{1'b0}};
    end else if (dt_offset_minus) begin
      dt_offset_q <= dt_held_minus;
    end else if (dt_offset_plus) begin
      dt_offset_q <= dt_held_plus;
    end else begin
      dt_offset_q <= dt_held_early;
    end
  end

  // LIVE CODES, REQUESTS AND EYE ERRORS
  wire dt_new_err = lp_done & lp_eye_small & ~dt_err_state_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_strobe_q <= CODE_MIN;
      dt_strobe_d_q <= CODE_MIN;
      dt_deskew_q <= DESKEW_RESET;
      dt_valid_q <= 1'b0;
      dt_tracked_q <= 1'b0;
      dt_align_q <= {TEMP_W{1'b0}};
      dt_drift_q <= {DRIFT_W{1'b0}};
      dt_apply_q <= 1'b0;
      dt_err_state_q <= 1'b0;
      dt_err_q <= 1'b0;
      dt_retrain_q <= 1'b0;
    end else begin
      dt_strobe_d_q <= dt_strobe_q;
      if (dt_do_set) begin
        dt_strobe_q  <= ld_strobe;
        dt_deskew_q  <= ld_deskew;
        dt_valid_q   <= 1'b1;
        dt_tracked_q <= 1'b1;
        dt_align_q   <= ld_align;
        dt_drift_q   <= drift_sum(dt_drift_q, dt_ld_drift_ext);
      end else if (dt_do_fw) begin
        dt_strobe_q  <= fw_strobe;
        dt_deskew_q  <= fw_deskew;
        dt_valid_q   <= fw_valid;
        dt_tracked_q <= 1'b0;
        dt_align_q   <= (pd_en & pred_valid) ? pred_code : pd_last_code;
      end else if (!dt_do_shift) begin
        if (dt_do_apply) begin
          dt_strobe_q <= dt_apply_strobe_q;
          dt_drift_q  <= drift_sum(dt_drift_q, dt_whole_ext);
        end
        if (dt_move_up) begin
          dt_strobe_q <= dt_strobe_q + 1'b1;
        end
        if (dt_move_down) begin
          dt_strobe_q <= dt_strobe_q - 1'b1;
        end
        if (dt_offset_minus) begin
          dt_drift_q <= drift_sum(dt_drift_q, {{(DRIFT_SUM_W - 1) {1'b0}}, 1'b1});
        end
        if (dt_offset_plus) begin
          dt_drift_q <= drift_sum(dt_drift_q, {DRIFT_SUM_W{1'b1}});
        end
        // The alignment code advances once a prediction rounds to no whole tap
        if (pd_en && dt_pend_ready && dt_pend_zero) begin
          dt_align_q <= pred_code;
        end
      end
      dt_err_q <= dt_new_err;
      dt_retrain_q <= dt_new_err & cfg_trk_auto;
      // A reload that cancels a taken estimate asks for it again
      if (pm_apply || dt_do_shift || (dt_reload && dt_apply_busy)) begin
        dt_apply_q <= 1'b1;
      end else if (dt_do_capture) begin
        dt_apply_q <= 1'b0;
      end
      if (dt_do_set) begin
        dt_err_state_q <= 1'b0;
      end else if (lp_done) begin
        dt_err_state_q <= lp_eye_small;
      end
    end
  end

  // EYE ESTIMATE AND LOOP UPDATE
  els_trk_loop u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_pos_shift    (cfg_trk_pos_shift),
      .cfg_rate_shift   (cfg_trk_rate_shift),
      .cfg_width_shift  (cfg_trk_width_shift),
      .cfg_min_eye      (cfg_trk_min_eye),
      .cfg_acq_len      (cfg_trk_acq_len),
      .cfg_acq_pos_shift(cfg_trk_acq_pos_shift),
      .cfg_acq_thresh   (cfg_trk_acq_thresh),
      .cfg_acq_run      (cfg_trk_acq_run),
      .cfg_acq_settle   (cfg_trk_acq_settle),
      .ld_set           (dt_do_set),
      .ld_width         (ld_width),
      .ld_kref_e        (ld_kref_e),
      .ld_kref_l        (ld_kref_l),
      .ld_kref_ok       (ld_kref_ok),
      .fw_we            (dt_do_fw),
      .reload           (dt_reload),
      .strobe_d         (dt_strobe_d_q),
      .pending_d        (dt_pend_q),
      .offset           (dt_offset_q),
      .hold             (dt_hold),
      .accrue           (dt_accrue),
      .res_valid        (dt_own_reading),
      .res_side         (res_side),
      .res_reading      (res_reading),
      .lp_add_valid     (lp_add_valid),
      .lp_add_due       (lp_add_due),
      .lp_add           (lp_add),
      .lp_rate          (lp_rate),
      .lp_width         (lp_width),
      .lp_early_fx      (cs_early_fx),
      .lp_late_fx       (cs_late_fx),
      .lp_early_code    (cs_early),
      .lp_late_code     (cs_late),
      .lp_early_probe   (cs_probe_early),
      .lp_late_probe    (cs_probe_late),
      .lp_kref_e        (cs_kref_e),
      .lp_kref_l        (cs_kref_l),
      .lp_kref_ok       (cs_kref_ok),
      .lp_busy          (lp_busy),
      .lp_done          (lp_done),
      .lp_eye_small     (lp_eye_small),
      .lp_acquiring     (lp_acquiring),
      .lp_acq_start     (lp_acq_start),
      .lp_acq_up        (lp_acq_up),
      .lp_window        (lp_window),
      .lp_window_end    (lp_window_end),
      .lp_lead          (lp_lead),
      .lp_rate_step     (lp_rate_step),
      .lp_centre        (lp_centre)
  );

  // REFERENCE PREDICTION
  // A set load asks for the reference of its alignment code. A firmware write
  // takes the latest prediction as reference, or asks for the reference of
  // the last sensor code when there is no prediction yet. The answer to a
  // request that was out at a reload, or that a firmware write cancelled
  // while it waited for the predictor, is stale and dropped.
  wire dt_ref_ask = dt_do_set | (dt_do_fw & ~pred_valid) | (pd_reload & dt_valid_q);
  wire dt_ref_take = ref_answer & dt_ref_out_q & ~dt_ref_stale_q & ~dt_set_reload;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_ref_q <= {REF_W{1'b0}};
      dt_ref_valid_q <= 1'b0;
      dt_need_ref_q <= 1'b0;
      dt_ref_out_q <= 1'b0;
      dt_ref_stale_q <= 1'b0;
    end else if (!pd_en) begin
      dt_ref_valid_q <= 1'b0;
      dt_need_ref_q  <= 1'b0;
      dt_ref_out_q   <= 1'b0;
      dt_ref_stale_q <= 1'b0;
    end else begin
      if (dt_ref_take) begin
        dt_ref_q <= {{(REF_W - PRED_W) {ref_value[PRED_W-1]}}, ref_value};
      end else if (dt_do_fw) begin
        dt_ref_q <= {{(REF_W - PRED_W) {pred_value[PRED_W-1]}}, pred_value};
      end else if (dt_do_apply | dt_ref_up | dt_ref_down) begin
        dt_ref_q <= dt_ref_moved;
      end
      if (dt_ref_ask) begin
        dt_ref_valid_q <= 1'b0;
      end else if (dt_ref_take | dt_do_fw) begin
        dt_ref_valid_q <= 1'b1;
      end
      if (dt_ref_ask) begin
        dt_need_ref_q <= 1'b1;
      end else if (ref_grant | dt_do_fw) begin
        dt_need_ref_q <= 1'b0;
      end
      if (ref_grant) begin
        dt_ref_out_q <= 1'b1;
      end else if (ref_answer) begin
        dt_ref_out_q <= 1'b0;
      end
      if (dt_set_reload) begin
        dt_ref_stale_q <= ref_grant | (dt_ref_out_q & ~ref_answer);
      end else if (ref_grant) begin
        dt_ref_stale_q <= ~dt_need_ref_q;
      end else if (ref_answer) begin
        dt_ref_stale_q <= 1'b0;
      end
    end
  end

  // REPORTED ESTIMATE
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low bits of a held value are kept
  wire [SAT_W-1:0] dt_offset_held = sat_fit(
      {{(SAT_W - MIX_W) {dt_est_q[MIX_W-1]}}, dt_est_q}, OFFSET_W
  );
  wire [SAT_W-1:0] dt_frac_held = sat_fit(
      {{(SAT_W - MIX_W) {dt_est_q[MIX_W-1]}}, dt_est_q}, FRAC_W
  );
  /* verilator lint_on UNUSEDSIGNAL */

  // PROBE TIMING
  // Due points sit on a grid of PERIOD cycles that runs on through sleep, so
  // neither a late probe nor a blocked one shifts the next. A point that
  // falls while a probe is still due is absorbed by it. A set load or an
  // acquisition started by a persistent error restarts the grid at the
  // acquisition period, which holds until the acquisition ends.
  reg [TRK_PERIOD_W-1:0] dt_period_count_q;
  reg [TRK_PERIOD_W-1:0] dt_acq_period_q;
  reg [TRK_STARVE_W-1:0] dt_wait_q;
  reg dt_due_q;
  reg dt_side_q;
  wire [TRK_STARVE_W-1:0] dt_starve_limit = lp_acquiring ?
      {{(TRK_STARVE_W - TRK_ACQ_STARVE_W) {1'b0}}, cfg_trk_acq_starve} : cfg_trk_starve;
  wire dt_grid_restart = dt_do_set | lp_acq_start;
  wire [TRK_PERIOD_W-1:0] dt_acq_period = cfg_trk_period >> cfg_trk_acq_shift;
  wire [TRK_PERIOD_W-1:0] dt_period = lp_acquiring ? dt_acq_period_q : cfg_trk_period;
  wire dt_grid_run = cfg_en & dt_valid_q & dt_tracked_q & cfg_trk_en &
      (cfg_trk_period != {TRK_PERIOD_W{1'b0}});
  wire dt_tracking = dt_grid_run & ~pm_block & (&cs_kref_ok);  // no probes without both references
  wire dt_period_end = (dt_period_count_q == {TRK_PERIOD_W{1'b0}});
  // A count left from a longer period restarts the grid at the new one
  wire dt_period_cut = (dt_period_count_q >= dt_period);

  // COUNTERS
  // Events are registered before the 32-bit increments, which keeps the
  // increments off the paths from the channel's handshakes.
  reg [TRK_CNT_W-1:0] dt_probes_q;
  reg [TRK_CNT_W-1:0] dt_fails_q;
  reg [TRK_CNT_W-1:0] dt_starve_count_q;
  reg dt_count_probe_q;
  reg dt_count_fail_q;
  reg dt_count_starve_q;
  reg dt_starved_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_pending_q <= {PRED_W{1'b0}};
      dt_pend_q <= {PEND_FX_W{1'b0}};
      dt_est_q <= {MIX_W{1'b0}};
      dt_period_count_q <= {TRK_PERIOD_W{1'b0}};
      dt_acq_period_q <= {{(TRK_PERIOD_W - 1) {1'b0}}, 1'b1};
      dt_due_q <= 1'b0;
      dt_wait_q <= {TRK_STARVE_W{1'b0}};
      dt_side_q <= 1'b0;
      dt_count_probe_q <= 1'b0;
      dt_count_fail_q <= 1'b0;
      dt_count_starve_q <= 1'b0;
      dt_starved_q <= 1'b0;
      dt_probes_q <= {TRK_CNT_W{1'b0}};
      dt_fails_q <= {TRK_CNT_W{1'b0}};
      dt_starve_count_q <= {TRK_CNT_W{1'b0}};
    end else begin
      dt_pending_q <= {{(PRED_W - PEND_W) {dt_pend_whole[PEND_W-1]}}, dt_pend_whole};
      dt_pend_q <= dt_pend_fx[PEND_FX_W-1:0];
      dt_est_q <= dt_mix;
      dt_acq_period_q <= (dt_acq_period == {TRK_PERIOD_W{1'b0}}) ?
          {{(TRK_PERIOD_W - 1) {1'b0}}, 1'b1} : dt_acq_period;
      if (dt_grid_restart) begin
        dt_period_count_q <= dt_acq_period_q - 1'b1;
      end else if (!dt_grid_run || dt_period_end || dt_period_cut) begin
        dt_period_count_q <= dt_period - 1'b1;
      end else begin
        dt_period_count_q <= dt_period_count_q - 1'b1;
      end
      if (!dt_tracking || dt_do_set) begin
        dt_due_q <= 1'b0;
      end else if (dt_period_end) begin
        dt_due_q <= 1'b1;
      end else if (probe_take) begin
        dt_due_q <= 1'b0;
      end
      if (!dt_due_q || probe_take) begin
        dt_wait_q <= {TRK_STARVE_W{1'b0}};
      end else if (dt_wait_q != {TRK_STARVE_W{1'b1}}) begin
        dt_wait_q <= dt_wait_q + 1'b1;
      end
      if (probe_issue) begin
        dt_side_q <= ~dt_side_q;
      end
      dt_count_probe_q <= probe_issue;
      dt_count_fail_q <= dt_own_result & (res_bad | res_saturated);
      dt_count_starve_q <= probe_issue & probe_starved;
      dt_starved_q <= dt_due_q & ~probe_take & (dt_wait_q >= dt_starve_limit);
      if (dt_count_probe_q) begin
        dt_probes_q <= dt_probes_q + 1'b1;
      end
      if (dt_count_fail_q) begin
        dt_fails_q <= dt_fails_q + 1'b1;
      end
      if (dt_count_starve_q) begin
        dt_starve_count_q <= dt_starve_count_q + 1'b1;
      end
    end
  end

  // OUTPUTS
  assign cs_due = dt_due_q & dt_tracking;
  assign cs_starved = dt_starved_q;
  assign cs_side = dt_side_q;
  assign cs_need_ref = dt_need_ref_q & ~dt_ref_out_q;
  assign cs_busy = lp_busy;
  assign cs_run = dt_grid_run;
  assign cs_strobe = dt_strobe_q;
  assign cs_deskew = dt_deskew_q;
  assign cs_valid = dt_valid_q;
  assign cs_tracked = dt_tracked_q;
  assign cs_rate = lp_rate;
  assign cs_align = dt_align_q;
  assign cs_pending = dt_pending_q;
  // The apply is reported once the pending offset and the edge estimates show it
  assign cs_applied = ~dt_apply_q & ~dt_apply_busy & (dt_apply_tail_q == 2'd0);
  assign cs_moving = ld_valid | fw_we | dt_apply_busy;
  assign cs_drift = dt_drift_q;
  assign cs_offset = dt_offset_held[OFFSET_W-1:0];
  assign cs_acq = lp_acquiring;
  assign cs_frac = dt_frac_held[FRAC_W-1:0];
  assign cs_width = lp_width;
  assign cs_probes = dt_probes_q;
  assign cs_fails = dt_fails_q;
  assign cs_starve_count = dt_starve_count_q;
  assign cs_err = dt_err_q;
  assign cs_retrain = dt_retrain_q;

endmodule
