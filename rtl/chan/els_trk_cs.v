// Drift tracker state of one chip select, with its edge loops, predicted offset and probe timer.
module els_trk_cs (
    clk,
    rst_n,
    cfg_en,
    cfg_trk_en,
    cfg_trk_auto,
    cfg_trk_period,
    cfg_trk_starve,
    cfg_trk_min_eye,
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
    ld_strobe,
    ld_deskew,
    ld_early,
    ld_late,
    ld_align,
    ld_drift_add,
    fw_we,
    fw_strobe,
    fw_deskew,
    fw_valid,
    boundary,
    res_any,
    probe_take,
    probe_starved,
    probe_issue,
    res_done,
    res_stale,
    res_side,
    res_fail,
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
    cs_align,
    cs_pending,
    cs_applied,
    cs_drift,
    cs_probes,
    cs_fails,
    cs_starve_count,
    cs_err,
    cs_retrain
);

  `include "els_defs.vh"

  localparam integer REF_W = PRED_W + 2;  // guard bits for a reference moved by a whole offset
  localparam integer DIFF_W = REF_W + 1;
  localparam integer PEND_W = DIFF_W - PRED_FRAC;
  localparam integer POS_W = PEND_W + 1;  // code plus offset before clamping
  localparam signed [DIFF_W-1:0] HALF_TAP = 1 <<< (PRED_FRAC - 1);
  localparam signed [REF_W-1:0] REF_TAP = 1 <<< PRED_FRAC;
  localparam signed [DRIFT_W-1:0] DRIFT_MAX = (1 <<< (DRIFT_W - 1)) - 1;
  localparam signed [DRIFT_W-1:0] DRIFT_MIN = -(1 <<< (DRIFT_W - 1));
  localparam [STROBE_W-1:0] CODE_MAX = {STROBE_W{1'b1}};
  localparam [STROBE_W-1:0] CODE_MIN = {STROBE_W{1'b0}};
  localparam [DESKEW_BUS_W-1:0] DESKEW_RESET = {DQ_BITS{DESKEW_HOME}};
  localparam integer EDGE_FRAC_W = 3;  // edge positions in eighth taps
  localparam integer EDGE_RATE_W = 5;
  localparam integer EDGE_POS_W = EYE_W + EDGE_FRAC_W + 2;
  localparam integer MID_W = EYE_W + EDGE_FRAC_W + 2;
  localparam signed [EDGE_RATE_W:0] RATE_STEP = 1;
  localparam signed [EDGE_RATE_W:0] RATE_MAX = 10;  // 1.25 taps per result
  localparam signed [EDGE_RATE_W:0] RATE_MIN = -10;
  localparam [EDGE_FRAC_W-1:0] FRAC_HALF = 1 << (EDGE_FRAC_W - 1);  // position on the code itself
  localparam signed [EDGE_POS_W-1:0] ONE_TAP = 1 <<< EDGE_FRAC_W;
  localparam signed [EDGE_POS_W-1:0] POS_MAX = {2'b00, CODE_MAX, {EDGE_FRAC_W{1'b1}}};

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  input wire cfg_en;
  input wire cfg_trk_en;
  input wire cfg_trk_auto;
  input wire [TRK_PERIOD_W-1:0] cfg_trk_period;
  input wire [TRK_STARVE_W-1:0] cfg_trk_starve;
  input wire [EYE_W-1:0] cfg_trk_min_eye;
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
  input wire [STROBE_W-1:0] ld_strobe;
  input wire [DESKEW_BUS_W-1:0] ld_deskew;
  input wire [EYE_W-1:0] ld_early;
  input wire [EYE_W-1:0] ld_late;
  input wire [TEMP_W-1:0] ld_align;
  input wire [DRIFT_W-1:0] ld_drift_add;  // signed taps counted into R
  input wire fw_we;
  input wire [STROBE_W-1:0] fw_strobe;
  input wire [DESKEW_BUS_W-1:0] fw_deskew;
  input wire fw_valid;

  // PROBES
  input wire boundary;
  input wire res_any;  // probe result of any CS of the channel
  input wire probe_take;
  input wire probe_starved;  // the issued probe was taken without an idle slot
  input wire probe_issue;
  input wire res_done;
  input wire res_stale;
  input wire res_side;  // 0 early probe, 1 late probe
  input wire res_fail;

  // STATE
  output wire cs_due;
  output wire cs_starved;
  output wire cs_side;
  output wire cs_need_ref;
  output wire cs_busy;  // an edge move or strobe follow is still to come
  output wire cs_run;  // tracking on, sleep aside
  output wire [STROBE_W-1:0] cs_strobe;
  output wire [DESKEW_BUS_W-1:0] cs_deskew;
  output wire cs_valid;
  output wire cs_tracked;
  output wire [EYE_W-1:0] cs_early;
  output wire [EYE_W-1:0] cs_late;
  output wire [TEMP_W-1:0] cs_align;
  output wire [PRED_W-1:0] cs_pending;
  output wire cs_applied;  // no whole offset owed to an apply
  output wire [DRIFT_W-1:0] cs_drift;
  output wire [TRK_CNT_W-1:0] cs_probes;
  output wire [TRK_CNT_W-1:0] cs_fails;
  output wire [TRK_CNT_W-1:0] cs_starve_count;
  output wire cs_err;
  output wire cs_retrain;

  reg [STROBE_W-1:0] dt_strobe_q;
  reg [DESKEW_BUS_W-1:0] dt_deskew_q;
  reg dt_valid_q;
  reg dt_tracked_q;
  reg [EYE_W-1:0] dt_early_q;
  reg [EYE_W-1:0] dt_late_q;
  reg [TEMP_W-1:0] dt_align_q;
  reg signed [DRIFT_W-1:0] dt_drift_q;
  reg signed [REF_W-1:0] dt_ref_q;
  reg dt_ref_valid_q;
  reg dt_need_ref_q;
  reg dt_ref_out_q;
  reg dt_ref_stale_q;
  reg dt_edge_q;  // a probe result waits to move its edge
  reg dt_edge_side_q;
  reg dt_edge_fail_q;
  reg dt_follow_q;  // the result update of the moved edge comes next
  reg [1:0] dt_step_q;  // updates not yet used for a predicted tap
  reg dt_apply_q;  // whole offset requested, taken once the reference is known
  reg dt_apply_go_q;  // whole offset taken, moved in this cycle
  reg signed [PEND_W-1:0] dt_apply_amount_q;
  reg dt_err_state_q;
  reg dt_err_q;
  reg dt_retrain_q;
  reg [PRED_W-1:0] dt_pending_q;

  // PENDING OFFSET
  // Rounds half up to whole taps, by adding half a tap before the shift. The
  // reference is invalid from every request until its answer, which holds the
  // offset at zero meanwhile.
  wire dt_pend_active = pd_en & pred_valid & dt_ref_valid_q & dt_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction bits below a tap are dropped by the rounding
  wire signed [DIFF_W-1:0] dt_diff = $signed(
      {{(DIFF_W - PRED_W) {pred_value[PRED_W-1]}}, pred_value}
  ) - $signed(
      {dt_ref_q[REF_W-1], dt_ref_q}
  ) + HALF_TAP;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PEND_W-1:0] dt_pend_raw = dt_diff[DIFF_W-1:PRED_FRAC];
  wire signed [PEND_W-1:0] dt_pend = dt_pend_active ? dt_pend_raw : {PEND_W{1'b0}};
  wire dt_pend_zero = (dt_pend == {PEND_W{1'b0}});
  wire dt_pend_neg = dt_pend[PEND_W-1];

  // ACTION OF THIS CYCLE
  // One code update per cycle. A load or firmware write wins, then the whole
  // offset, then the edge loop, the result update and a predicted tap. The
  // whole offset is taken into a register first and moved in the next cycle,
  // which keeps its add off the pending offset's subtractor.
  wire dt_ref_idle = ~dt_need_ref_q & ~dt_ref_out_q;
  wire dt_do_load = ld_valid;
  wire dt_do_fw = ~dt_do_load & fw_we;
  wire dt_reload = dt_do_load | dt_do_fw;
  wire dt_do_apply = ~dt_reload & dt_apply_go_q;
  wire dt_do_capture = ~dt_reload & ~dt_apply_go_q & dt_apply_q & dt_ref_idle;
  wire dt_hold = dt_reload | dt_do_apply | dt_do_capture;
  wire dt_do_edge = ~dt_hold & dt_edge_q;
  wire dt_do_follow = ~dt_hold & ~dt_do_edge & dt_follow_q;
  wire dt_do_step = ~dt_hold & ~dt_do_edge & ~dt_do_follow & (dt_step_q != 2'd0) & ~dt_pend_zero;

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

  // EDGE LOOPS
  // Each edge is a second-order loop. A result adds its direction to the rate
  // of that edge, then moves the edge one tap that way plus the rate. The rate
  // removes the lag that a plain one-tap loop builds up against a steady drift
  // of about one tap per probe of that edge.
  reg [EDGE_FRAC_W-1:0] dt_early_frac_q;
  reg [EDGE_FRAC_W-1:0] dt_late_frac_q;
  reg [EDGE_RATE_W-1:0] dt_early_rate_q;  // signed
  reg [EDGE_RATE_W-1:0] dt_late_rate_q;  // signed

  wire dt_edge_up = dt_edge_side_q ? ~dt_edge_fail_q : dt_edge_fail_q;
  wire [EYE_W-1:0] dt_edge_code = dt_edge_side_q ? dt_late_q : dt_early_q;
  wire [EDGE_FRAC_W-1:0] dt_edge_frac = dt_edge_side_q ? dt_late_frac_q : dt_early_frac_q;
  wire signed [EDGE_RATE_W-1:0] dt_edge_rate = dt_edge_side_q ? dt_late_rate_q : dt_early_rate_q;
  wire signed [EDGE_RATE_W:0] dt_rate_sum = $signed(
      {dt_edge_rate[EDGE_RATE_W-1], dt_edge_rate}
  ) + (dt_edge_up ? RATE_STEP : -RATE_STEP);
  /* verilator lint_off UNUSEDSIGNAL */
  // The limited rate fits the register, so the guard bit is dropped
  wire signed [EDGE_RATE_W:0] dt_rate_held = (dt_rate_sum > RATE_MAX) ? RATE_MAX :
      (dt_rate_sum < RATE_MIN) ? RATE_MIN : dt_rate_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [EDGE_RATE_W-1:0] dt_rate_next = dt_rate_held[EDGE_RATE_W-1:0];
  wire signed [EDGE_POS_W-1:0] dt_edge_pos = $signed(
      {2'b00, dt_edge_code, dt_edge_frac}
  ) + (dt_edge_up ? ONE_TAP : -ONE_TAP) + $signed(
      {{(EDGE_POS_W - EDGE_RATE_W) {dt_rate_next[EDGE_RATE_W-1]}}, dt_rate_next}
  );
  wire dt_edge_low = (dt_edge_pos < 0);
  wire dt_edge_high = (dt_edge_pos > POS_MAX);
  wire [EYE_W-1:0] dt_edge_loop = dt_edge_low ? CODE_MIN : dt_edge_high ? CODE_MAX :
      dt_edge_pos[EDGE_FRAC_W+:EYE_W];
  wire [EDGE_FRAC_W-1:0] dt_edge_frac_loop = (dt_edge_low | dt_edge_high) ? FRAC_HALF :
      dt_edge_pos[EDGE_FRAC_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_early_frac_q <= FRAC_HALF;
      dt_late_frac_q  <= FRAC_HALF;
      dt_early_rate_q <= {EDGE_RATE_W{1'b0}};
      dt_late_rate_q  <= {EDGE_RATE_W{1'b0}};
    end else if (dt_reload) begin
      dt_early_frac_q <= FRAC_HALF;
      dt_late_frac_q  <= FRAC_HALF;
      dt_early_rate_q <= {EDGE_RATE_W{1'b0}};
      dt_late_rate_q  <= {EDGE_RATE_W{1'b0}};
    end else if (dt_do_edge && !dt_edge_side_q) begin
      dt_early_frac_q <= dt_edge_frac_loop;
      dt_early_rate_q <= dt_rate_next;
    end else if (dt_do_edge && dt_edge_side_q) begin
      dt_late_frac_q <= dt_edge_frac_loop;
      dt_late_rate_q <= dt_rate_next;
    end
  end

  // RESULT UPDATE AND EYE CHECK
  // A probe result moves the strobe once: towards the edge midpoint when it
  // is off centre, otherwise by a pending tap. The midpoint wins because
  // burst boundaries take pending taps far more often than probes come.
  // The strobe follows the midpoint of the two edge positions, fractions
  // included, and moves only when it is more than half a tap away. Rounding
  // the midpoint to a code first would add up to half a tap of bias.
  wire [MID_W-1:0] dt_edge_sum = {2'b00, dt_early_q, dt_early_frac_q} +
      {2'b00, dt_late_q, dt_late_frac_q};
  wire [MID_W-1:0] dt_strobe_low = {1'b0, dt_strobe_q, {(EDGE_FRAC_W + 1) {1'b0}}};
  wire [MID_W-1:0] dt_strobe_high = dt_strobe_low + (1 << (EDGE_FRAC_W + 1));
  wire dt_follow_up = (dt_edge_sum > dt_strobe_high);
  wire dt_follow_down = (dt_edge_sum < dt_strobe_low);
  wire dt_follow_move = dt_do_follow & (dt_follow_up | dt_follow_down);
  wire dt_follow_step = dt_do_follow & ~dt_follow_up & ~dt_follow_down & ~dt_pend_zero;
  wire dt_tap_step = dt_do_step | dt_follow_step;
  wire signed [EYE_W+1:0] dt_eye = $signed({2'b00, dt_late_q}) - $signed({2'b00, dt_early_q});
  wire dt_eye_small = (dt_eye < $signed({2'b00, cfg_trk_min_eye}));
  wire dt_new_err = dt_do_follow & dt_eye_small & ~dt_err_state_q;

  // One tap up or down, held at the tap range
  function [STROBE_W-1:0] tap_code;
    input [STROBE_W-1:0] code;
    input down;
    begin
      if (down) begin
        tap_code = (code == CODE_MIN) ? CODE_MIN : code - 1'b1;
      end else begin
        tap_code = (code == CODE_MAX) ? CODE_MAX : code + 1'b1;
      end
    end
  endfunction

  // PREDICTED MOVES
  // Every moved value comes from registers alone, so the pending offset only
  // selects among them and no add follows its subtractor.
  wire signed [POS_W-1:0] dt_apply_ext = {dt_apply_amount_q[PEND_W-1], dt_apply_amount_q};
  wire [STROBE_W-1:0] dt_strobe_whole = clamp_code(
      $signed({{(POS_W - STROBE_W) {1'b0}}, dt_strobe_q}) + dt_apply_ext
  );
  wire [EYE_W-1:0] dt_early_whole = clamp_code(
      $signed({{(POS_W - EYE_W) {1'b0}}, dt_early_q}) + dt_apply_ext
  );
  wire [EYE_W-1:0] dt_late_whole = clamp_code(
      $signed({{(POS_W - EYE_W) {1'b0}}, dt_late_q}) + dt_apply_ext
  );
  wire signed [REF_W-1:0] dt_ref_whole = dt_ref_q + ($signed(
      {{(REF_W - PEND_W) {dt_apply_amount_q[PEND_W-1]}}, dt_apply_amount_q}
  ) <<< PRED_FRAC);
  wire signed [REF_W-1:0] dt_ref_tap_up = dt_ref_q + REF_TAP;
  wire signed [REF_W-1:0] dt_ref_tap_down = dt_ref_q - REF_TAP;

  wire [STROBE_W-1:0] dt_strobe_moved = dt_do_apply ? dt_strobe_whole : tap_code(
      dt_strobe_q, dt_pend_neg
  );
  wire [EYE_W-1:0] dt_early_moved = dt_do_apply ? dt_early_whole : tap_code(
      dt_early_q, dt_pend_neg
  );
  wire [EYE_W-1:0] dt_late_moved = dt_do_apply ? dt_late_whole : tap_code(dt_late_q, dt_pend_neg);
  wire signed [REF_W-1:0] dt_ref_moved = dt_do_apply ? dt_ref_whole :
      dt_pend_neg ? dt_ref_tap_down : dt_ref_tap_up;

  // DRIFT TERM OF A LOAD
  wire signed [DRIFT_W:0] dt_drift_sum = $signed(
      {dt_drift_q[DRIFT_W-1], dt_drift_q}
  ) + $signed(
      {ld_drift_add[DRIFT_W-1], ld_drift_add}
  );
  wire dt_drift_over = (dt_drift_sum[DRIFT_W] != dt_drift_sum[DRIFT_W-1]);
  wire signed [DRIFT_W-1:0] dt_drift_loaded = !dt_drift_over ? dt_drift_sum[DRIFT_W-1:0] :
      dt_drift_sum[DRIFT_W] ? DRIFT_MIN : DRIFT_MAX;

  // LIVE CODES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_strobe_q <= CODE_MIN;
      dt_deskew_q <= DESKEW_RESET;
      dt_valid_q <= 1'b0;
      dt_tracked_q <= 1'b0;
      dt_early_q <= CODE_MIN;
      dt_late_q <= CODE_MIN;
      dt_align_q <= {TEMP_W{1'b0}};
      dt_drift_q <= {DRIFT_W{1'b0}};
    end else begin
      if (dt_do_load) begin
        dt_strobe_q <= ld_strobe;
        dt_deskew_q <= ld_deskew;
        dt_valid_q <= 1'b1;
        dt_tracked_q <= 1'b1;
        dt_early_q <= ld_early;
        dt_late_q <= ld_late;
        dt_align_q <= ld_align;
        dt_drift_q <= dt_drift_loaded;
      end else if (dt_do_fw) begin
        dt_strobe_q  <= fw_strobe;
        dt_deskew_q  <= fw_deskew;
        dt_valid_q   <= fw_valid;
        dt_tracked_q <= 1'b0;
        dt_align_q   <= (pd_en & pred_valid) ? pred_code : pd_last_code;
      end else begin
        if (dt_do_apply | dt_tap_step) begin
          dt_strobe_q <= dt_strobe_moved;
          dt_early_q  <= dt_early_moved;
          dt_late_q   <= dt_late_moved;
        end
        if (dt_do_edge && !dt_edge_side_q) begin
          dt_early_q <= dt_edge_loop;
        end
        if (dt_do_edge && dt_edge_side_q) begin
          dt_late_q <= dt_edge_loop;
        end
        if (dt_follow_move && dt_follow_up) begin
          dt_strobe_q <= dt_strobe_q + 1'b1;
          if (dt_drift_q != DRIFT_MAX) begin
            dt_drift_q <= dt_drift_q + 1'b1;
          end
        end
        if (dt_follow_move && dt_follow_down) begin
          dt_strobe_q <= dt_strobe_q - 1'b1;
          if (dt_drift_q != DRIFT_MIN) begin
            dt_drift_q <= dt_drift_q - 1'b1;
          end
        end
        // The alignment code advances once a prediction has nothing left to apply
        if (dt_pend_active && dt_pend_zero) begin
          dt_align_q <= pred_code;
        end
      end
    end
  end

  // UPDATE REQUESTS
  // The CS's own probe result is not an update for pending taps, as the
  // result update already moves the strobe once.
  wire dt_own_result = res_done & ~res_stale;
  wire dt_step_event = boundary | (res_any & ~dt_own_result);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_edge_q <= 1'b0;
      dt_edge_side_q <= 1'b0;
      dt_edge_fail_q <= 1'b0;
      dt_follow_q <= 1'b0;
      dt_step_q <= 2'd0;
      dt_apply_q <= 1'b0;
      dt_apply_go_q <= 1'b0;
      dt_apply_amount_q <= {PEND_W{1'b0}};
      dt_err_state_q <= 1'b0;
      dt_err_q <= 1'b0;
      dt_retrain_q <= 1'b0;
    end else begin
      dt_err_q <= dt_new_err;
      dt_retrain_q <= dt_new_err & cfg_trk_auto;
      if (dt_reload) begin
        dt_edge_q   <= 1'b0;
        dt_follow_q <= 1'b0;
      end else begin
        if (dt_own_result) begin
          dt_edge_q <= 1'b1;
          dt_edge_side_q <= res_side;
          dt_edge_fail_q <= res_fail;
        end else if (dt_do_edge) begin
          dt_edge_q <= 1'b0;
        end
        if (dt_do_edge) begin
          dt_follow_q <= 1'b1;
        end else if (dt_do_follow) begin
          dt_follow_q <= 1'b0;
        end
      end
      if (dt_pend_zero) begin
        dt_step_q <= {1'b0, dt_step_event};
      end else if (dt_step_event && !dt_do_step && dt_step_q != 2'd3) begin
        dt_step_q <= dt_step_q + 1'b1;
      end else if (!dt_step_event && dt_do_step) begin
        dt_step_q <= dt_step_q - 1'b1;
      end
      // A reload that cancels a taken offset asks for it again
      if (pm_apply || (dt_reload && dt_apply_go_q)) begin
        dt_apply_q <= 1'b1;
      end else if (dt_do_capture) begin
        dt_apply_q <= 1'b0;
      end
      dt_apply_go_q <= dt_do_capture;
      if (dt_do_capture) begin
        dt_apply_amount_q <= dt_pend;
      end
      if (dt_do_load) begin
        dt_err_state_q <= 1'b0;
      end else if (dt_do_follow) begin
        dt_err_state_q <= dt_eye_small;
      end
    end
  end

  // REFERENCE PREDICTION
  // A load asks for the reference of its alignment code. A firmware write
  // takes the latest prediction as reference, or asks for the reference of
  // the last sensor code when there is no prediction yet. The answer to a
  // request that was out at a reload, or that a firmware write cancelled
  // while it waited for the predictor, is stale and dropped.
  wire dt_ref_ask = dt_do_load | (dt_do_fw & ~pred_valid) | (pd_reload & dt_valid_q);
  wire dt_ref_take = ref_answer & dt_ref_out_q & ~dt_ref_stale_q & ~dt_reload;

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
      end else if (dt_do_apply | dt_tap_step) begin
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
      if (dt_reload) begin
        dt_ref_stale_q <= ref_grant | (dt_ref_out_q & ~ref_answer);
      end else if (ref_grant) begin
        dt_ref_stale_q <= ~dt_need_ref_q;
      end else if (ref_answer) begin
        dt_ref_stale_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_pending_q <= {PRED_W{1'b0}};
    end else begin
      dt_pending_q <= {{(PRED_W - PEND_W) {dt_pend[PEND_W-1]}}, dt_pend};
    end
  end

  // PROBE TIMING
  // Due points sit on a grid of PERIOD cycles that runs on through sleep, so
  // neither a late probe nor a blocked one shifts the next. A point that
  // falls while a probe is still due is absorbed by it.
  reg [TRK_PERIOD_W-1:0] dt_period_count_q;
  reg [TRK_STARVE_W-1:0] dt_wait_q;
  reg dt_due_q;
  reg dt_side_q;
  wire dt_grid_run = cfg_en & dt_valid_q & dt_tracked_q & cfg_trk_en &
      (cfg_trk_period != {TRK_PERIOD_W{1'b0}});
  wire dt_tracking = dt_grid_run & ~pm_block;
  wire dt_period_end = (dt_period_count_q == {TRK_PERIOD_W{1'b0}});
  // A count left from a longer period restarts the grid at the new one
  wire dt_period_cut = (dt_period_count_q >= cfg_trk_period);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_period_count_q <= {TRK_PERIOD_W{1'b0}};
      dt_due_q <= 1'b0;
      dt_wait_q <= {TRK_STARVE_W{1'b0}};
      dt_side_q <= 1'b0;
    end else begin
      if (!dt_grid_run || dt_period_end || dt_period_cut) begin
        dt_period_count_q <= cfg_trk_period - 1'b1;
      end else begin
        dt_period_count_q <= dt_period_count_q - 1'b1;
      end
      if (!dt_tracking) begin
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
    end
  end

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
      dt_count_probe_q <= 1'b0;
      dt_count_fail_q <= 1'b0;
      dt_count_starve_q <= 1'b0;
      dt_starved_q <= 1'b0;
      dt_probes_q <= {TRK_CNT_W{1'b0}};
      dt_fails_q <= {TRK_CNT_W{1'b0}};
      dt_starve_count_q <= {TRK_CNT_W{1'b0}};
    end else begin
      dt_count_probe_q <= probe_issue;
      dt_count_fail_q <= res_done & res_fail;
      dt_count_starve_q <= probe_issue & probe_starved;
      dt_starved_q <= dt_due_q & ~probe_take & (dt_wait_q >= cfg_trk_starve);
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
  assign cs_busy = dt_edge_q | dt_follow_q;
  assign cs_run = dt_grid_run;
  assign cs_strobe = dt_strobe_q;
  assign cs_deskew = dt_deskew_q;
  assign cs_valid = dt_valid_q;
  assign cs_tracked = dt_tracked_q;
  assign cs_early = dt_early_q;
  assign cs_late = dt_late_q;
  assign cs_align = dt_align_q;
  assign cs_pending = dt_pending_q;
  assign cs_applied = ~dt_apply_q & ~dt_apply_go_q;
  assign cs_drift = dt_drift_q;
  assign cs_probes = dt_probes_q;
  assign cs_fails = dt_fails_q;
  assign cs_starve_count = dt_starve_count_q;
  assign cs_err = dt_err_q;
  assign cs_retrain = dt_retrain_q;

endmodule
