// Eye estimate of one chip select, with its edge references, the loop update of each probe reading and the rate acquisition.
module els_trk_loop (
    clk,
    rst_n,
    cfg_pos_shift,
    cfg_rate_shift,
    cfg_width_shift,
    cfg_min_eye,
    cfg_acq_len,
    cfg_acq_pos_shift,
    cfg_acq_thresh,
    cfg_acq_run,
    cfg_acq_settle,
    ld_set,
    ld_width,
    ld_kref_e,
    ld_kref_l,
    ld_kref_ok,
    fw_we,
    reload,
    strobe_d,
    pending_d,
    offset,
    hold,
    accrue,
    res_valid,
    res_side,
    res_reading,
    lp_add_valid,
    lp_add_due,
    lp_add,
    lp_rate,
    lp_width,
    lp_early_fx,
    lp_late_fx,
    lp_early_code,
    lp_late_code,
    lp_early_probe,
    lp_late_probe,
    lp_kref_e,
    lp_kref_l,
    lp_kref_ok,
    lp_busy,
    lp_done,
    lp_eye_small,
    lp_acquiring,
    lp_acq_start,
    lp_acq_up,
    lp_window,
    lp_window_end,
    lp_lead,
    lp_rate_step,
    lp_centre
);

  `include "els_defs.vh"
  `include "els_sat.vh"

  localparam integer PEND_FX_W = PRED_W + 3;  // P - REF with the reference's guard bits
  localparam integer CENTRE_W = EDGE_FX_W + 2;  // guard bits before the estimates are held
  localparam integer DIFF_W = CENTRE_W + 1;
  localparam integer RATE_SUM_W = EDGE_FX_W + 1;
  localparam integer WIDTH_SUM_W = EDGE_FX_W + 1;
  localparam integer SHIFT_W = 6;
  localparam integer ACQ_SUM_W = 32;
  localparam integer WINDOW_W = 32;
  localparam integer THRESH_FX_W = TRK_ACQ_THRESH_W + EDGE_FRAC - 4;
  localparam integer RATE_MAX_I = TRK_RATE_MAX;
  localparam integer WIDTH_MAX_I = (1 << TRK_WIDTH_W) - 1;
  localparam signed [RATE_SUM_W-1:0] RATE_MAX = RATE_MAX_I[RATE_SUM_W-1:0];
  localparam signed [RATE_SUM_W-1:0] RATE_MIN = -RATE_MAX;
  localparam signed [ACQ_SUM_W:0] WINDOW_RATE_MAX = {1'b0, RATE_MAX_I[ACQ_SUM_W-1:0]};
  localparam signed [ACQ_SUM_W:0] WINDOW_RATE_MIN = -WINDOW_RATE_MAX;
  localparam signed [WIDTH_SUM_W-1:0] WIDTH_MAX = WIDTH_MAX_I[WIDTH_SUM_W-1:0];
  localparam [SHIFT_W-1:0] RATE_SHIFT_MIN = TRK_RATE_SHIFT_MIN[SHIFT_W-1:0];
  localparam integer SHIFT_TOP_I = EDGE_FX_W - 1;  // every larger shift gives the sign
  localparam [SHIFT_W-1:0] SHIFT_TOP = SHIFT_TOP_I[SHIFT_W-1:0];
  localparam signed [CENTRE_W-1:0] ROUND_HALF = 1 <<< (EDGE_FRAC - 1);
  localparam [EYE_W-1:0] CODE_MAX = {EYE_W{1'b1}};
  localparam [WINDOW_W-1:0] WINDOW_ONES = {WINDOW_W{1'b1}};

  // UPDATE STEPS
  localparam [2:0] UPD_IDLE = 3'd0;
  localparam [2:0] UPD_DIFF = 3'd1;
  localparam [2:0] UPD_ERROR = 3'd2;
  localparam [2:0] UPD_SHIFT = 3'd3;
  localparam [2:0] UPD_ADD = 3'd4;
  localparam [2:0] UPD_SETTLE = 3'd5;
  localparam [2:0] UPD_CHECK = 3'd6;

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  input wire [TRK_POS_SHIFT_W-1:0] cfg_pos_shift;
  input wire [TRK_RATE_SHIFT_W-1:0] cfg_rate_shift;
  input wire [TRK_WIDTH_SHIFT_W-1:0] cfg_width_shift;
  input wire [EYE_W-1:0] cfg_min_eye;
  input wire [TRK_ACQ_LEN_W-1:0] cfg_acq_len;
  input wire [TRK_POS_SHIFT_W-1:0] cfg_acq_pos_shift;
  input wire [TRK_ACQ_THRESH_W-1:0] cfg_acq_thresh;
  input wire [TRK_ACQ_RUN_W-1:0] cfg_acq_run;
  input wire [TRK_ACQ_SETTLE_W-1:0] cfg_acq_settle;

  // LOADS
  input wire ld_set;  // training result or set load
  input wire [TRK_WIDTH_W-1:0] ld_width;
  input wire [KREF_W-1:0] ld_kref_e;
  input wire [KREF_W-1:0] ld_kref_l;
  input wire ld_kref_ok;
  input wire fw_we;
  input wire reload;  // any load or firmware write of the codes

  // ESTIMATE PARTS, strobe and pending offset one cycle late
  input wire [STROBE_W-1:0] strobe_d;
  input wire [PEND_FX_W-1:0] pending_d;
  /* verilator lint_off UNUSEDSIGNAL */
  // F below 2^-8 tap does not reach the edges
  input wire [TRK_LOOP_W-1:0] offset;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire hold;
  input wire accrue;  // V runs into F, the CS is VALID and TRACKED

  // READING
  input wire res_valid;
  input wire res_side;  // 0 early probe, 1 late probe
  input wire [READ_W-1:0] res_reading;

  // LOOP STATE
  output wire lp_add_valid;
  output wire lp_add_due;  // a step waits to change F
  output wire [TRK_LOOP_W-1:0] lp_add;
  output wire [TRK_RATE_W-1:0] lp_rate;
  output wire [TRK_WIDTH_W-1:0] lp_width;
  output wire [EDGE_FX_W-1:0] lp_early_fx;
  output wire [EDGE_FX_W-1:0] lp_late_fx;
  output wire [EYE_W-1:0] lp_early_code;
  output wire [EYE_W-1:0] lp_late_code;
  output wire [EYE_W-1:0] lp_early_probe;
  output wire [EYE_W-1:0] lp_late_probe;
  output wire [EDGE_FX_W-1:0] lp_kref_e;
  output wire [EDGE_FX_W-1:0] lp_kref_l;
  output wire [1:0] lp_kref_ok;
  output wire lp_busy;
  output wire lp_done;  // the reading's work ends and its W is checked
  output wire lp_eye_small;
  output wire lp_acquiring;
  output wire lp_acq_start;  // an acquisition started by a persistent error
  output wire lp_acq_up;  // sign of the run that started it, 1 for errors above +THRESH
  output wire lp_window;  // the rate window is open
  output wire lp_window_end;  // V takes the window's sum
  output wire [1:0] lp_lead;  // S leads C while the window is open, {on, up}
  output wire lp_rate_step;  // V takes a tracking reading
  output wire [EDGE_FX_W+1:0] lp_centre;  // C as the edges see it

  // Edge held to the edge format, by its top bits alone
  function [EDGE_FX_W-1:0] edge_fx;
    input [CENTRE_W-1:0] value;
    begin
      if (value[CENTRE_W-1:EDGE_FX_W-1] == {(CENTRE_W - EDGE_FX_W + 1) {value[CENTRE_W-1]}}) begin
        edge_fx = value[EDGE_FX_W-1:0];
      end else begin
        edge_fx = {value[CENTRE_W-1], {(EDGE_FX_W - 1) {~value[CENTRE_W-1]}}};
      end
    end
  endfunction

  // Code of an edge already offset by half a tap, held to the tap range
  function [EYE_W-1:0] edge_code;
    input [CENTRE_W-1:0] rounded;
    begin
      if (rounded[CENTRE_W-1]) begin
        edge_code = {EYE_W{1'b0}};
      end else if (rounded[CENTRE_W-2:EDGE_FRAC+EYE_W] != 0) begin
        edge_code = CODE_MAX;
      end else begin
        edge_code = rounded[EDGE_FRAC+:EYE_W];
      end
    end
  endfunction

  reg signed [TRK_RATE_W-1:0] dt_rate_q;
  reg [TRK_WIDTH_W-1:0] dt_width_q;
  reg signed [EDGE_FX_W-1:0] dt_kref_e_q;
  reg signed [EDGE_FX_W-1:0] dt_kref_l_q;
  reg [1:0] dt_kref_ok_q;

  // ESTIMATE PIPELINE
  // C, E and L are rebuilt every cycle from registered parts, so a move that
  // changes S and F together is seen in a single step.
  reg signed [EDGE_FX_W-1:0] dt_offset_fx_q;
  reg signed [CENTRE_W-1:0] dt_centre_q;
  reg signed [CENTRE_W-1:0] dt_early_q;
  reg signed [CENTRE_W-1:0] dt_late_q;
  reg signed [CENTRE_W-1:0] dt_early_round_q;
  reg signed [CENTRE_W-1:0] dt_late_round_q;
  reg signed [CENTRE_W-1:0] dt_down_round_q;  // half a tap less half the width
  reg signed [CENTRE_W-1:0] dt_up_round_q;  // half a tap plus half the width
  reg signed [CENTRE_W-1:0] dt_early_ref_round_q;  // E + K plus half a tap
  reg signed [CENTRE_W-1:0] dt_late_ref_round_q;
  reg signed [CENTRE_W-1:0] dt_down_ref_round_q;
  reg signed [CENTRE_W-1:0] dt_up_ref_round_q;
  reg [EYE_W-1:0] dt_early_probe_q;
  reg [EYE_W-1:0] dt_late_probe_q;

  wire signed [CENTRE_W-1:0] dt_strobe_fx = $signed(
      {{(CENTRE_W - STROBE_W - EDGE_FRAC) {1'b0}}, strobe_d, {EDGE_FRAC{1'b0}}}
  );
  wire signed [CENTRE_W-1:0] dt_pending_fx = $signed(
      {{(CENTRE_W - PEND_FX_W) {pending_d[PEND_FX_W-1]}}, pending_d}
  );
  wire signed [CENTRE_W-1:0] dt_offset_ext = $signed(
      {{(CENTRE_W - EDGE_FX_W) {dt_offset_fx_q[EDGE_FX_W-1]}}, dt_offset_fx_q}
  );
  wire signed [CENTRE_W-1:0] dt_half_width = $signed(
      {{(CENTRE_W - TRK_WIDTH_W + 1) {1'b0}}, dt_width_q[TRK_WIDTH_W-1:1]}
  );
  wire signed [CENTRE_W-1:0] dt_kref_e_ext = $signed(
      {{(CENTRE_W - EDGE_FX_W) {dt_kref_e_q[EDGE_FX_W-1]}}, dt_kref_e_q}
  );
  wire signed [CENTRE_W-1:0] dt_kref_l_ext = $signed(
      {{(CENTRE_W - EDGE_FX_W) {dt_kref_l_q[EDGE_FX_W-1]}}, dt_kref_l_q}
  );

  // PROBE CODES
  wire [EYE_W-1:0] dt_early_code = edge_code(dt_early_round_q);
  wire [EYE_W-1:0] dt_late_code = edge_code(dt_late_round_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_offset_fx_q <= {EDGE_FX_W{1'b0}};
      dt_centre_q <= {CENTRE_W{1'b0}};
      dt_early_q <= {CENTRE_W{1'b0}};
      dt_late_q <= {CENTRE_W{1'b0}};
      dt_early_round_q <= {CENTRE_W{1'b0}};
      dt_late_round_q <= {CENTRE_W{1'b0}};
      dt_down_round_q <= {CENTRE_W{1'b0}};
      dt_up_round_q <= {CENTRE_W{1'b0}};
      dt_early_ref_round_q <= {CENTRE_W{1'b0}};
      dt_late_ref_round_q <= {CENTRE_W{1'b0}};
      dt_down_ref_round_q <= {CENTRE_W{1'b0}};
      dt_up_ref_round_q <= {CENTRE_W{1'b0}};
      dt_early_probe_q <= {EYE_W{1'b0}};
      dt_late_probe_q <= {EYE_W{1'b0}};
    end else begin
      dt_offset_fx_q <= offset[TRK_LOOP_W-1:TRK_LOOP_FRAC-EDGE_FRAC];
      dt_centre_q <= dt_strobe_fx + dt_pending_fx + dt_offset_ext;
      dt_early_q <= dt_centre_q - dt_half_width;
      dt_late_q <= dt_centre_q + dt_half_width;
      dt_early_round_q <= dt_centre_q + dt_down_round_q;
      dt_late_round_q <= dt_centre_q + dt_up_round_q;
      dt_down_round_q <= ROUND_HALF - dt_half_width;
      dt_up_round_q <= ROUND_HALF + dt_half_width;
      dt_early_ref_round_q <= dt_centre_q + dt_down_ref_round_q;
      dt_late_ref_round_q <= dt_centre_q + dt_up_ref_round_q;
      dt_down_ref_round_q <= ROUND_HALF - dt_half_width + dt_kref_e_ext;
      dt_up_ref_round_q <= ROUND_HALF + dt_half_width + dt_kref_l_ext;
      dt_early_probe_q <= edge_code(dt_early_ref_round_q);
      dt_late_probe_q <= edge_code(dt_late_ref_round_q);
    end
  end

  // UPDATE SEQUENCE
  // A reading runs through the steps below, one register stage each. The
  // step that changes F waits while the CS applies a whole offset.
  reg [2:0] dt_upd_q;
  reg dt_side_q;
  reg dt_acq_q;  // the reading arrived while the CS acquired
  reg [READ_W-1:0] dt_reading_q;
  reg signed [DIFF_W-1:0] dt_diff_q;
  reg signed [EDGE_FX_W-1:0] dt_error_q;
  reg [SHIFT_W-1:0] dt_rate_amount_q;
  reg signed [TRK_LOOP_W-1:0] dt_pos_step_q;
  reg signed [EDGE_FX_W-1:0] dt_rate_step_q;
  reg signed [EDGE_FX_W-1:0] dt_width_step_q;
  reg signed [EDGE_FX_W-1:0] dt_mean_q;  // run value m of the reading
  reg signed [RATE_SUM_W-1:0] dt_rate_sum_q;
  reg signed [WIDTH_SUM_W-1:0] dt_width_sum_q;

  reg dt_acquiring_q;
  reg dt_window_q;

  wire signed [EDGE_FX_W-1:0] dt_kref = dt_side_q ? dt_kref_l_q : dt_kref_e_q;
  wire [EDGE_FX_W-1:0] dt_early_fx = edge_fx(dt_early_q);
  wire [EDGE_FX_W-1:0] dt_late_fx = edge_fx(dt_late_q);
  wire signed [EDGE_FX_W-1:0] dt_edge_fx = dt_side_q ? dt_late_fx : dt_early_fx;
  wire signed [DIFF_W-1:0] dt_reading_fx = $signed(
      {{(DIFF_W - READ_W - 5) {dt_reading_q[READ_W-1]}}, dt_reading_q, 5'b00000}
  );
  wire signed [DIFF_W-1:0] dt_error_wide = dt_diff_q - $signed(
      {{(DIFF_W - EDGE_FX_W) {dt_kref[EDGE_FX_W-1]}}, dt_kref}
  );
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low bits of a held value are kept
  wire [SAT_W-1:0] dt_error_held = sat_fit(
      {{(SAT_W - DIFF_W) {dt_error_wide[DIFF_W-1]}}, dt_error_wide}, EDGE_FX_W
  );
  /* verilator lint_on UNUSEDSIGNAL */

  // Shift amounts, the rate one reduced by the 12 bits that e << 12 adds
  wire [SHIFT_W-1:0] dt_rate_total = (cfg_rate_shift < RATE_SHIFT_MIN[TRK_RATE_SHIFT_W-1:0]) ?
      {SHIFT_W{1'b0}} : {1'b0, cfg_rate_shift} - RATE_SHIFT_MIN;
  wire [TRK_POS_SHIFT_W-1:0] dt_pos_amount = dt_acq_q ? cfg_acq_pos_shift : cfg_pos_shift;

  // Threshold in the error's format, 1/256 tap
  wire signed [EDGE_FX_W-1:0] dt_thresh_fx = $signed(
      {{(EDGE_FX_W - THRESH_FX_W) {1'b0}}, cfg_acq_thresh, {(EDGE_FRAC - 4) {1'b0}}}
  );

  wire signed [RATE_SUM_W-1:0] dt_rate_ext = $signed(
      {{(RATE_SUM_W - TRK_RATE_W) {dt_rate_q[TRK_RATE_W-1]}}, dt_rate_q}
  );
  wire signed [WIDTH_SUM_W-1:0] dt_width_ext = $signed(
      {{(WIDTH_SUM_W - TRK_WIDTH_W) {1'b0}}, dt_width_q}
  );
  wire signed [WIDTH_SUM_W-1:0] dt_width_step_ext = $signed(
      {{(WIDTH_SUM_W - EDGE_FX_W) {dt_width_step_q[EDGE_FX_W-1]}}, dt_width_step_q}
  );
  wire signed [RATE_SUM_W-1:0] dt_rate_step_ext = $signed(
      {{(RATE_SUM_W - EDGE_FX_W) {dt_rate_step_q[EDGE_FX_W-1]}}, dt_rate_step_q}
  );
  wire dt_add_go = (dt_upd_q == UPD_ADD) & ~hold;

  // A load or firmware write drops a reading that is being worked in. Once its
  // F step is made, only a set load or a firmware write, which replace what
  // the rest would change, drop it: after a verify move it finishes whole.
  wire dt_past_add = (dt_upd_q == UPD_SETTLE) | (dt_upd_q == UPD_CHECK);
  wire dt_drop = dt_past_add ? (ld_set | fw_we) : reload;

  wire signed [TRK_LOOP_W-1:0] dt_error_loop = $signed(
      {dt_error_q, {(TRK_LOOP_W - EDGE_FX_W) {1'b0}}}
  );

  // The run takes the mean with the other side's latest error, so the references' offset cancels
  reg [2*EDGE_FX_W-1:0] dt_last_q;  // latest error of each side, the late one above
  reg [1:0] dt_last_ok_q;
  wire signed [EDGE_FX_W-1:0] dt_other = dt_last_q[!dt_side_q*EDGE_FX_W+:EDGE_FX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_upd_q <= UPD_IDLE;
      dt_side_q <= 1'b0;
      dt_acq_q <= 1'b0;
      dt_reading_q <= {READ_W{1'b0}};
      dt_diff_q <= {DIFF_W{1'b0}};
      dt_error_q <= {EDGE_FX_W{1'b0}};
      dt_rate_amount_q <= {SHIFT_W{1'b0}};
      dt_pos_step_q <= {TRK_LOOP_W{1'b0}};
      dt_rate_step_q <= {EDGE_FX_W{1'b0}};
      dt_width_step_q <= {EDGE_FX_W{1'b0}};
      dt_mean_q <= {EDGE_FX_W{1'b0}};
      dt_rate_sum_q <= {RATE_SUM_W{1'b0}};
      dt_width_sum_q <= {WIDTH_SUM_W{1'b0}};
    end else if (dt_drop) begin
      dt_upd_q <= UPD_IDLE;
    end else begin
      case (dt_upd_q)
        UPD_IDLE: begin
          if (res_valid) begin
            dt_upd_q <= UPD_DIFF;
            dt_side_q <= res_side;
            dt_acq_q <= dt_acquiring_q;
            dt_reading_q <= res_reading;
          end
        end
        UPD_DIFF: begin
          dt_upd_q <= UPD_ERROR;
          dt_diff_q <= dt_reading_fx - $signed(
              {{(DIFF_W - EDGE_FX_W) {dt_edge_fx[EDGE_FX_W-1]}}, dt_edge_fx}
          );
          dt_rate_amount_q <= (dt_rate_total > SHIFT_TOP) ? SHIFT_TOP : dt_rate_total;
        end
        UPD_ERROR: begin
          dt_upd_q   <= UPD_SHIFT;
          dt_error_q <= dt_error_held[EDGE_FX_W-1:0];
        end
        UPD_SHIFT: begin
          dt_upd_q <= UPD_ADD;
          dt_pos_step_q <= dt_error_loop >>> dt_pos_amount;
          dt_rate_step_q <= dt_error_q >>> dt_rate_amount_q;
          dt_width_step_q <= dt_error_q >>> cfg_width_shift;
          // floor((e + e_other) / 2) without a wider sum
          dt_mean_q <= dt_last_ok_q[!dt_side_q] ? (dt_error_q >>> 1) + (dt_other >>> 1) + $signed(
              {{(EDGE_FX_W - 1) {1'b0}}, dt_error_q[0] & dt_other[0]}
          ) : dt_error_q;
        end
        UPD_ADD: begin
          if (!hold) begin
            dt_upd_q <= UPD_SETTLE;
            dt_rate_sum_q <= dt_rate_ext + dt_rate_step_ext;
            dt_width_sum_q <= dt_side_q ? dt_width_ext + dt_width_step_ext :
                dt_width_ext - dt_width_step_ext;
          end
        end
        UPD_SETTLE: begin
          dt_upd_q <= UPD_CHECK;
        end
        default: begin
          dt_upd_q <= UPD_IDLE;
        end
      endcase
    end
  end

  // REFERENCES AND LATEST ERRORS
  wire signed [EDGE_FX_W-1:0] dt_ld_kref_e_ext = $signed(
      {{(EDGE_FX_W - KREF_W) {ld_kref_e[KREF_W-1]}}, ld_kref_e}
  );
  wire signed [EDGE_FX_W-1:0] dt_ld_kref_l_ext = $signed(
      {{(EDGE_FX_W - KREF_W) {ld_kref_l[KREF_W-1]}}, ld_kref_l}
  );
  wire dt_ld_refs = ld_set & ld_kref_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_kref_e_q <= {EDGE_FX_W{1'b0}};
      dt_kref_l_q <= {EDGE_FX_W{1'b0}};
      dt_kref_ok_q <= 2'b00;
      dt_last_q <= {(2 * EDGE_FX_W) {1'b0}};
      dt_last_ok_q <= 2'b00;
    end else if (ld_set || fw_we) begin
      dt_kref_e_q  <= dt_ld_refs ? dt_ld_kref_e_ext : {EDGE_FX_W{1'b0}};
      dt_kref_l_q  <= dt_ld_refs ? dt_ld_kref_l_ext : {EDGE_FX_W{1'b0}};
      dt_kref_ok_q <= {dt_ld_refs, dt_ld_refs};
      dt_last_ok_q <= 2'b00;
    end else if (dt_add_go && !reload) begin
      dt_last_q[dt_side_q*EDGE_FX_W+:EDGE_FX_W] <= dt_error_q;
      dt_last_ok_q[dt_side_q] <= 1'b1;
    end
  end

  // ACQUISITION
  // A persistent error counts readings of one sign over THRESH. While the
  // CS acquires, the F steps of the readings in the rate window add up in A,
  // and at the window's end A scaled by 2^-LEN goes into V.
  reg [TRK_ACQ_RUN_W-1:0] dt_run_q;
  reg dt_run_up_q;  // sign of the run, 1 for errors above +THRESH
  reg dt_start_q;  // the reading in CHECK starts an acquisition
  reg [TRK_ACQ_SETTLE_W-1:0] dt_settle_q;
  reg signed [ACQ_SUM_W-1:0] dt_acc_q;
  reg [WINDOW_W-1:0] dt_window_count_q;
  reg dt_window_end_q;
  reg signed [ACQ_SUM_W-1:0] dt_window_rate_q;
  reg dt_window_add_q;
  reg dt_window_shut_q;  // the window of this acquisition has closed
  reg [1:0] dt_lead_q;

  wire dt_over_up = (dt_mean_q > dt_thresh_fx);  // |m| above THRESH, by sign
  wire dt_over_down = (dt_mean_q < -dt_thresh_fx);
  wire dt_run_over = dt_over_up | dt_over_down;
  wire dt_run_same = (dt_run_q != {TRK_ACQ_RUN_W{1'b0}}) & (dt_run_up_q == dt_over_up);
  wire [TRK_ACQ_RUN_W-1:0] dt_run_next = !dt_run_over ? {TRK_ACQ_RUN_W{1'b0}} :
      dt_run_same ? dt_run_q + 1'b1 : {{(TRK_ACQ_RUN_W - 1) {1'b0}}, 1'b1};
  wire dt_run_full = (cfg_acq_run != {TRK_ACQ_RUN_W{1'b0}}) & (dt_run_next >= cfg_acq_run);
  wire dt_run_step = dt_add_go & ~dt_acq_q & ~reload;
  wire dt_persist_start = (dt_upd_q == UPD_CHECK) & dt_start_q & ~dt_drop;
  wire dt_acq_begin = ld_set | fw_we | dt_persist_start;
  wire dt_settle_zero = (cfg_acq_settle == {TRK_ACQ_SETTLE_W{1'b0}});
  wire [WINDOW_W-1:0] dt_window_len = ~(WINDOW_ONES << cfg_acq_len);
  wire dt_acq_step = dt_add_go & dt_acq_q & dt_acquiring_q & ~reload;
  // A reading worked in after the window closed, while V still waits for A,
  // must not open it again
  wire dt_open = dt_acq_step & ~dt_window_q & ~dt_window_shut_q &
      ({1'b0, dt_settle_q} + 1'b1 >= {1'b0, cfg_acq_settle});
  wire dt_window_done = dt_window_q & accrue & (dt_window_count_q == {WINDOW_W{1'b0}});
  wire dt_acc_up = ~dt_acc_q[ACQ_SUM_W-1] & (|dt_acc_q[ACQ_SUM_W-2:TRK_LOOP_FRAC]);  // A >= 1 tap
  wire dt_acc_down = dt_acc_q[ACQ_SUM_W-1] & ~(&dt_acc_q[ACQ_SUM_W-2:TRK_LOOP_FRAC]);  // A < -1 tap
  wire signed [ACQ_SUM_W:0] dt_acc_sum = $signed(
      {dt_acc_q[ACQ_SUM_W-1], dt_acc_q}
  ) + $signed(
      {{(ACQ_SUM_W + 1 - TRK_LOOP_W) {dt_pos_step_q[TRK_LOOP_W-1]}}, dt_pos_step_q}
  );
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low bits of a held value are kept
  wire [SAT_W-1:0] dt_acc_held = sat_fit(
      {{(SAT_W - ACQ_SUM_W - 1) {dt_acc_sum[ACQ_SUM_W]}}, dt_acc_sum}, ACQ_SUM_W
  );
  /* verilator lint_on UNUSEDSIGNAL */

  // RATE AND WIDTH
  wire dt_settle = (dt_upd_q == UPD_SETTLE) & ~dt_drop;
  wire dt_rate_take = dt_settle & ~dt_acq_q;
  wire dt_reversal = dt_persist_start & (dt_run_up_q ? dt_rate_q[TRK_RATE_W-1] :
      ~dt_rate_q[TRK_RATE_W-1] & (|dt_rate_q));  // a run against the sign of V clears V
  wire signed [ACQ_SUM_W:0] dt_window_sum = $signed(
      {{(ACQ_SUM_W + 1 - TRK_RATE_W) {dt_rate_q[TRK_RATE_W-1]}}, dt_rate_q}
  ) + $signed(
      {dt_window_rate_q[ACQ_SUM_W-1], dt_window_rate_q}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_run_q <= {TRK_ACQ_RUN_W{1'b0}};
      dt_run_up_q <= 1'b0;
      dt_start_q <= 1'b0;
      dt_acquiring_q <= 1'b0;
      dt_window_q <= 1'b0;
      dt_settle_q <= {TRK_ACQ_SETTLE_W{1'b0}};
      dt_acc_q <= {ACQ_SUM_W{1'b0}};
      dt_window_count_q <= {WINDOW_W{1'b0}};
      dt_window_end_q <= 1'b0;
      dt_window_rate_q <= {ACQ_SUM_W{1'b0}};
      dt_window_add_q <= 1'b0;
      dt_window_shut_q <= 1'b0;
      dt_lead_q <= 2'b00;
      dt_rate_q <= {TRK_RATE_W{1'b0}};
      dt_width_q <= {TRK_WIDTH_W{1'b0}};
    end else begin
      // The window's end takes two stages: the shift by LEN, then the add to V
      dt_window_end_q <= dt_window_done & ~dt_acq_begin;
      dt_window_add_q <= dt_window_end_q & ~dt_acq_begin;
      if (dt_window_end_q) begin
        dt_window_rate_q <= dt_acc_q >>> cfg_acq_len;
      end

      // The lead keeps its sign while |A| is under a tap, and ends with the window
      if (dt_acq_begin || !dt_window_q || dt_window_done) begin
        dt_lead_q <= 2'b00;
      end else if (dt_acc_up || dt_acc_down) begin
        dt_lead_q <= {1'b1, dt_acc_up};
      end

      if (dt_acq_begin) begin
        dt_run_q   <= {TRK_ACQ_RUN_W{1'b0}};
        dt_start_q <= 1'b0;
      end else if (dt_run_step) begin
        dt_run_q <= dt_run_full ? {TRK_ACQ_RUN_W{1'b0}} : dt_run_next;
        dt_run_up_q <= dt_over_up;
        dt_start_q <= dt_run_full;
      end else if (dt_drop) begin
        dt_start_q <= 1'b0;
      end

      if (dt_acq_begin) begin
        dt_acquiring_q <= 1'b1;
        dt_window_q <= dt_settle_zero;
        dt_window_shut_q <= 1'b0;
        dt_settle_q <= {TRK_ACQ_SETTLE_W{1'b0}};
        dt_acc_q <= {ACQ_SUM_W{1'b0}};
        dt_window_count_q <= dt_window_len;
      end else begin
        if (dt_window_add_q) begin
          dt_acquiring_q <= 1'b0;
        end
        // The window counts only the cycles in which V runs into F
        if (dt_window_done) begin
          dt_window_q <= 1'b0;
          dt_window_shut_q <= 1'b1;
        end else if (dt_open) begin
          dt_window_q <= 1'b1;
          dt_window_count_q <= dt_window_len;
        end else if (dt_window_q && accrue) begin
          dt_window_count_q <= dt_window_count_q - 1'b1;
        end
        if (dt_acq_step && !dt_window_q) begin
          dt_settle_q <= dt_settle_q + 1'b1;
        end
        if (dt_acq_step && dt_window_q && !dt_window_done) begin
          dt_acc_q <= dt_acc_held[ACQ_SUM_W-1:0];
        end
      end
      if (fw_we || dt_reversal) begin
        dt_rate_q <= {TRK_RATE_W{1'b0}};
      end else if (dt_window_add_q) begin
        if (dt_window_sum > WINDOW_RATE_MAX) begin
          dt_rate_q <= RATE_MAX[TRK_RATE_W-1:0];
        end else if (dt_window_sum < WINDOW_RATE_MIN) begin
          dt_rate_q <= RATE_MIN[TRK_RATE_W-1:0];
        end else begin
          dt_rate_q <= dt_window_sum[TRK_RATE_W-1:0];
        end
      end else if (dt_rate_take) begin
        if (dt_rate_sum_q > RATE_MAX) begin
          dt_rate_q <= RATE_MAX[TRK_RATE_W-1:0];
        end else if (dt_rate_sum_q < RATE_MIN) begin
          dt_rate_q <= RATE_MIN[TRK_RATE_W-1:0];
        end else begin
          dt_rate_q <= dt_rate_sum_q[TRK_RATE_W-1:0];
        end
      end
      if (ld_set) begin
        dt_width_q <= ld_width;
      end else if (dt_settle) begin
        if (dt_width_sum_q[WIDTH_SUM_W-1]) begin
          dt_width_q <= {TRK_WIDTH_W{1'b0}};
        end else if (dt_width_sum_q > WIDTH_MAX) begin
          dt_width_q <= WIDTH_MAX[TRK_WIDTH_W-1:0];
        end else begin
          dt_width_q <= dt_width_sum_q[TRK_WIDTH_W-1:0];
        end
      end
    end
  end

  // OUTPUTS
  assign lp_add_valid = dt_add_go & ~reload;
  assign lp_add_due = (dt_upd_q == UPD_ADD);
  assign lp_add = dt_pos_step_q;
  assign lp_rate = dt_rate_q;
  assign lp_width = dt_width_q;
  assign lp_early_fx = dt_early_fx;
  assign lp_late_fx = dt_late_fx;
  assign lp_early_code = dt_early_code;
  assign lp_late_code = dt_late_code;
  assign lp_early_probe = dt_early_probe_q;
  assign lp_late_probe = dt_late_probe_q;
  assign lp_kref_e = dt_kref_e_q;
  assign lp_kref_l = dt_kref_l_q;
  assign lp_kref_ok = dt_kref_ok_q;
  assign lp_busy = (dt_upd_q != UPD_IDLE);
  assign lp_done = (dt_upd_q == UPD_CHECK) & ~dt_drop;
  assign lp_eye_small = (dt_width_q[EDGE_FRAC+:EYE_W] < cfg_min_eye);
  assign lp_acquiring = dt_acquiring_q;
  assign lp_acq_start = dt_persist_start;
  assign lp_acq_up = dt_run_up_q;
  assign lp_window = dt_window_q;
  assign lp_window_end = dt_window_add_q;
  assign lp_lead = dt_lead_q;
  assign lp_rate_step = dt_rate_take;
  assign lp_centre = dt_centre_q;

endmodule
