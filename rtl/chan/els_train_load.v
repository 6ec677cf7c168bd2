// Tracker side of the training engine: code loads, offset applies, stored-set writes and the waits on the tracker.
module els_train_load (
    clk,
    rst_n,
    ld_store_prep,
    ld_store,
    ld_write_back,
    ld_set_read,
    ld_set_move,
    ld_set_load,
    ld_verify,
    ld_invalidate,
    ld_apply,
    ld_apply_wait,
    ld_settle,
    ld_cs,
    ld_ratio,
    ld_old_ratio,
    ld_replace,
    ld_set_loaded,
    ld_measured,
    sw_ck_done,
    pd_last_code,
    pd_en,
    dt_pending,
    dt_ref_busy,
    dt_applied,
    dt_ref_answer,
    ld_live_valid,
    ld_live_strobe,
    ld_live_deskew,
    ld_live_early,
    ld_live_late,
    ld_live_align,
    ld_live_drift,
    ld_live_kref_e,
    ld_live_kref_l,
    ld_live_kref_ok,
    ld_live_frac,
    ld_live_width,
    sw_strobe,
    sw_deskew,
    sw_com_early,
    sw_com_late,
    sw_taps_ck,
    tw_strobe,
    tw_frac,
    tw_width,
    tw_kref_e,
    tw_kref_l,
    tw_early,
    tw_late,
    vf_move,
    ts_rdata,
    ld_set_valid,
    ld_applied,
    ld_settled,
    tr_ts_we,
    tr_ts_idx,
    tr_ts_wdata,
    tr_ld_valid,
    tr_ld_strobe,
    tr_ld_deskew,
    tr_ld_align,
    tr_ld_drift_add,
    tr_ld_shift,
    tr_ld_frac,
    tr_ld_width,
    tr_ld_kref_e,
    tr_ld_kref_l,
    tr_ld_kref_ok,
    tr_ld_move,
    tr_apply,
    tr_taps_ck,
    tr_early,
    tr_late,
    tr_centre
);

  `include "els_defs.vh"
  `include "els_sat.vh"

  localparam integer MOVE_W = DRIFT_W + 1;
  localparam integer WIDE_W = MOVE_W + 1;
  localparam signed [MOVE_W-1:0] DRIFT_TOP = 10'sd255;
  localparam signed [MOVE_W-1:0] DRIFT_BOTTOM = -10'sd256;

  // An apply reaches the tracker one cycle after the step, is taken into its offset register
  // in the next, moves the codes in the one after, and the pending offset is registered once
  // more before it is seen here. Every wait on the tracker lasts at least WAIT_MIN cycles, one
  // more than that path, and ends after WAIT_MAX cycles whatever the tracker shows.
  localparam integer WAIT_W = 6;
  localparam [WAIT_W-1:0] WAIT_MIN = 6'd5;
  localparam [WAIT_W-1:0] WAIT_MAX = 6'd63;

  input wire clk;
  input wire rst_n;

  // STEPS OF THE RUNNING JOB, ONE AT A TIME
  input wire ld_store_prep;  // drift move of a successful training
  input wire ld_store;  // training results into the tracker and the set
  input wire ld_write_back;  // live codes into the set of the old ratio
  input wire ld_set_read;
  input wire ld_set_move;
  input wire ld_set_load;  // moved set into the tracker
  input wire ld_verify;  // move of a verify round into the tracker
  input wire ld_invalidate;  // clear VALID of the loaded set
  input wire ld_apply;  // whole pending offset
  input wire ld_apply_wait;
  input wire ld_settle;  // wait for the reference of a loaded set

  // JOB
  input wire ld_cs;
  input wire ld_ratio;
  input wire ld_old_ratio;
  input wire ld_replace;  // the training replaces VALID codes of its own ratio
  input wire ld_set_loaded;
  input wire ld_measured;  // the window ran at the live codes, no training
  input wire sw_ck_done;
  input wire [TEMP_W-1:0] pd_last_code;

  // TRACKER OF THE CS
  input wire pd_en;
  input wire [CS_PER_CH*PRED_W-1:0] dt_pending;
  input wire [CS_PER_CH-1:0] dt_ref_busy;  // reference request of the CS not yet answered
  input wire [CS_PER_CH-1:0] dt_applied;  // no whole offset owed to an apply
  input wire [CS_PER_CH-1:0] dt_ref_answer;

  // LIVE CODES OF THE CS
  input wire ld_live_valid;
  input wire [STROBE_W-1:0] ld_live_strobe;
  input wire [DESKEW_BUS_W-1:0] ld_live_deskew;
  input wire [EYE_W-1:0] ld_live_early;
  input wire [EYE_W-1:0] ld_live_late;
  input wire [TEMP_W-1:0] ld_live_align;
  input wire [DRIFT_W-1:0] ld_live_drift;
  input wire [EDGE_FX_W-1:0] ld_live_kref_e;
  input wire [EDGE_FX_W-1:0] ld_live_kref_l;
  input wire [1:0] ld_live_kref_ok;  // late, early
  input wire [FRAC_W-1:0] ld_live_frac;
  input wire [TRK_WIDTH_W-1:0] ld_live_width;

  // RESULTS OF THE SWEEPS, THE WINDOW AND THE VERIFY
  input wire [STROBE_W-1:0] sw_strobe;  // centre of the common window of step 3
  input wire [DESKEW_BUS_W-1:0] sw_deskew;
  input wire [EYE_W-1:0] sw_com_early;
  input wire [EYE_W-1:0] sw_com_late;
  input wire [TAPS_CK_W-1:0] sw_taps_ck;
  input wire [STROBE_W-1:0] tw_strobe;
  input wire [FRAC_W-1:0] tw_frac;
  input wire [TRK_WIDTH_W-1:0] tw_width;
  input wire [KREF_W-1:0] tw_kref_e;
  input wire [KREF_W-1:0] tw_kref_l;
  input wire [EYE_W-1:0] tw_early;
  input wire [EYE_W-1:0] tw_late;
  input wire [EDGE_FX_W-1:0] vf_move;  // signed taps, EDGE_FRAC fraction bits

  // STORED SETS
  input wire [TSET_W-1:0] ts_rdata;
  output wire ld_set_valid;
  output wire ld_applied;
  output wire ld_settled;
  output wire tr_ts_we;
  output wire [1:0] tr_ts_idx;
  output wire [TSET_W-1:0] tr_ts_wdata;

  // TRACKER LOAD
  output wire tr_ld_valid;
  output wire [STROBE_W-1:0] tr_ld_strobe;
  output wire [DESKEW_BUS_W-1:0] tr_ld_deskew;
  output wire [TEMP_W-1:0] tr_ld_align;
  output wire [DRIFT_W-1:0] tr_ld_drift_add;
  output wire tr_ld_shift;  // only the move counts, S, F, V, W and the references stay
  output wire [FRAC_W-1:0] tr_ld_frac;
  output wire [TRK_WIDTH_W-1:0] tr_ld_width;
  output wire [KREF_W-1:0] tr_ld_kref_e;
  output wire [KREF_W-1:0] tr_ld_kref_l;
  output wire tr_ld_kref_ok;
  output wire [EDGE_FX_W-1:0] tr_ld_move;
  output wire [CS_PER_CH-1:0] tr_apply;

  // LAST TRAINING
  output wire [TAPS_CK_W-1:0] tr_taps_ck;
  output wire [EYE_W-1:0] tr_early;
  output wire [EYE_W-1:0] tr_late;
  output wire [EYE_W-1:0] tr_centre;

  reg ld_ts_we_q;
  reg [1:0] ld_ts_idx_q;
  reg [TSET_W-1:0] ld_ts_wdata_q;
  reg ld_valid_q;
  reg [STROBE_W-1:0] ld_strobe_q;
  reg [DESKEW_BUS_W-1:0] ld_deskew_q;
  reg [TEMP_W-1:0] ld_align_q;
  reg [FRAC_W-1:0] ld_frac_q;
  reg [TRK_WIDTH_W-1:0] ld_width_q;
  reg [KREF_W-1:0] ld_kref_e_q;
  reg [KREF_W-1:0] ld_kref_l_q;
  reg ld_kref_ok_q;
  reg [EDGE_FX_W-1:0] ld_vf_move_q;
  reg signed [DRIFT_W-1:0] ld_drift_add_q;
  reg ld_shift_q;
  reg [TAPS_CK_W-1:0] ld_taps_ck_q;
  reg [EYE_W-1:0] ld_eye_early_q;
  reg [EYE_W-1:0] ld_eye_late_q;
  reg [EYE_W-1:0] ld_eye_centre_q;
  reg [TEMP_W-1:0] ld_train_align_q;  // alignment code of the training
  reg ld_apply_q;
  reg [WAIT_W-1:0] ld_wait_q;
  reg ld_answer_q;

  // stored set being loaded
  reg [TSET_W-1:0] ld_set_q;
  reg signed [MOVE_W-1:0] ld_move_q;
  reg signed [WIDE_W-1:0] ld_set_strobe_q;

  // STORED SET FIELDS
  wire [STROBE_W-1:0] set_strobe = ld_set_q[TS_STROBE_LSB+:STROBE_W];
  wire [DESKEW_BUS_W-1:0] set_deskew = ld_set_q[TS_DESKEW_LSB+:DESKEW_BUS_W];
  wire [TEMP_W-1:0] set_align = ld_set_q[TS_ALIGN_LSB+:TEMP_W];
  wire [FRAC_W-1:0] set_frac = ld_set_q[TS_FRAC_LSB+:FRAC_W];
  wire [TRK_WIDTH_W-1:0] set_width = ld_set_q[TS_WIDTH_LSB+:TRK_WIDTH_W];
  wire [KREF_W-1:0] set_kref_e = ld_set_q[TS_KREF_E_LSB+:KREF_W];
  wire [KREF_W-1:0] set_kref_l = ld_set_q[TS_KREF_L_LSB+:KREF_W];
  wire set_ref_ok = ld_set_q[TS_REF_OK];

  // DRIFT TERM AFTER A TRAINING LOAD
  // The tracker adds the strobe move of a training into R, so the stored set takes R after
  // that move and a later load of the set does not count it twice.
  wire signed [MOVE_W-1:0] drift_sum = $signed(
      {ld_live_drift[DRIFT_W-1], ld_live_drift}
  ) + $signed(
      {ld_drift_add_q[DRIFT_W-1], ld_drift_add_q}
  );
  wire [DRIFT_W-1:0] drift_new = (drift_sum > DRIFT_TOP) ? DRIFT_TOP[DRIFT_W-1:0] :
      (drift_sum < DRIFT_BOTTOM) ? DRIFT_BOTTOM[DRIFT_W-1:0] : drift_sum[DRIFT_W-1:0];
  wire signed [DRIFT_W-1:0] strobe_move = $signed(
      {1'b0, tw_strobe}
  ) - $signed(
      {1'b0, ld_live_strobe}
  );

  function automatic [EYE_W-1:0] clamp;
    input signed [WIDE_W-1:0] value;
    begin
      if (value < 0) begin
        clamp = {EYE_W{1'b0}};
      end else if (value > 255) begin
        clamp = {EYE_W{1'b1}};
      end else begin
        clamp = value[EYE_W-1:0];
      end
    end
  endfunction

  // A reference of the tracker is held to the set's field, KREF_W bits
  // Only the low bits of the held value are kept
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [KREF_W-1:0] kref_held;
    input [EDGE_FX_W-1:0] value;
    reg [SAT_W-1:0] held;
    begin
      held = sat_fit({{(SAT_W - EDGE_FX_W) {value[EDGE_FX_W-1]}}, value}, KREF_W);
      kref_held = held[KREF_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SET RECORDS, REF_OK DOWN TO STROBE
  wire [TSET_W-1:0] train_record = {
    1'b1,
    tw_width,
    tw_frac,
    tw_kref_l,
    tw_kref_e,
    1'b1,
    drift_new,
    ld_train_align_q,
    tw_late,
    tw_early,
    sw_deskew,
    tw_strobe
  };
  wire [TSET_W-1:0] live_record = {
    &ld_live_kref_ok,
    ld_live_width,
    ld_live_frac,
    kref_held(ld_live_kref_l),
    kref_held(ld_live_kref_e),
    ld_live_valid,
    ld_live_drift,
    pd_last_code,
    ld_live_late,
    ld_live_early,
    ld_live_deskew,
    ld_live_strobe
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_ts_we_q <= 1'b0;
      ld_ts_idx_q <= 2'd0;
      ld_ts_wdata_q <= {TSET_W{1'b0}};
      ld_valid_q <= 1'b0;
      ld_strobe_q <= {STROBE_W{1'b0}};
      ld_deskew_q <= {DQ_BITS{DESKEW_HOME}};
      ld_align_q <= {TEMP_W{1'b0}};
      ld_frac_q <= {FRAC_W{1'b0}};
      ld_width_q <= {TRK_WIDTH_W{1'b0}};
      ld_kref_e_q <= {KREF_W{1'b0}};
      ld_kref_l_q <= {KREF_W{1'b0}};
      ld_kref_ok_q <= 1'b0;
      ld_vf_move_q <= {EDGE_FX_W{1'b0}};
      ld_drift_add_q <= {DRIFT_W{1'b0}};
      ld_shift_q <= 1'b0;
      ld_taps_ck_q <= {TAPS_CK_W{1'b0}};
      ld_eye_early_q <= {EYE_W{1'b0}};
      ld_eye_late_q <= {EYE_W{1'b0}};
      ld_eye_centre_q <= {EYE_W{1'b0}};
      ld_set_q <= {TSET_W{1'b0}};
      ld_move_q <= {MOVE_W{1'b0}};
      ld_set_strobe_q <= {WIDE_W{1'b0}};
      ld_train_align_q <= {TEMP_W{1'b0}};
      ld_apply_q <= 1'b0;
      ld_wait_q <= {WAIT_W{1'b0}};
      ld_answer_q <= 1'b0;
    end else begin
      ld_ts_we_q <= 1'b0;
      ld_valid_q <= 1'b0;
      ld_shift_q <= ld_verify;
      ld_apply_q <= ld_apply;

      // Step 3 starts on the cycle step 1 ends, and its sensor code becomes ALIGN. A measurement
      // takes the code seen as its window starts, because the offset predicted up to then is in S.
      if (sw_ck_done) begin
        ld_train_align_q <= pd_last_code;
      end

      // WAITS ON THE TRACKER
      if (ld_apply || ld_set_load) begin
        ld_wait_q <= {WAIT_W{1'b0}};
      end else if (ld_apply_wait || ld_settle) begin
        ld_wait_q <= ld_wait_q + 1'b1;
      end
      if (ld_set_load) begin
        ld_answer_q <= 1'b0;
      end else if (ld_settle && dt_ref_answer[ld_cs]) begin
        ld_answer_q <= 1'b1;
      end

      // TRAINING RESULTS
      if (ld_store_prep) begin
        ld_drift_add_q <= ld_replace ? strobe_move : {DRIFT_W{1'b0}};
      end
      // A measurement keeps the live deskew codes and writes no set
      if (ld_store) begin
        ld_ts_we_q <= !ld_measured;
        ld_ts_idx_q <= {ld_cs, ld_ratio};
        ld_ts_wdata_q <= train_record;
        ld_valid_q <= 1'b1;
        ld_strobe_q <= tw_strobe;
        ld_deskew_q <= ld_measured ? ld_live_deskew : sw_deskew;
        ld_align_q <= ld_train_align_q;
        ld_frac_q <= tw_frac;
        ld_width_q <= tw_width;
        ld_kref_e_q <= tw_kref_e;
        ld_kref_l_q <= tw_kref_l;
        ld_kref_ok_q <= 1'b1;
      end
      if (ld_store && !ld_measured) begin
        ld_taps_ck_q <= sw_taps_ck;
        ld_eye_early_q <= sw_com_early;
        ld_eye_late_q <= sw_com_late;
        ld_eye_centre_q <= sw_strobe;
      end

      // RATIO SWITCH, WRITE-BACK AND SET LOAD
      // Live codes that are not VALID leave the set alone, as firmware may have restored it.
      if (ld_write_back) begin
        ld_ts_we_q <= ld_live_valid;
        ld_ts_idx_q <= {ld_cs, ld_old_ratio};
        ld_ts_wdata_q <= live_record;
      end
      if (ld_set_read) begin
        ld_set_q <= ts_rdata;
        ld_move_q <= $signed(
            {ld_live_drift[DRIFT_W-1], ld_live_drift}
        ) - $signed(
            {ts_rdata[TS_DRIFT_LSB+DRIFT_W-1], ts_rdata[TS_DRIFT_LSB+:DRIFT_W]}
        );
      end
      if (ld_set_move) begin
        ld_set_strobe_q <= $signed({3'b000, set_strobe}) + ld_move_q;
      end
      // The set's fraction, width and references go to the tracker as stored, so a switch away
      // and back leaves the centre estimate where it was.
      if (ld_set_load) begin
        ld_valid_q <= 1'b1;
        ld_strobe_q <= clamp(ld_set_strobe_q);
        ld_deskew_q <= set_deskew;
        ld_align_q <= set_align;
        ld_frac_q <= set_frac;
        ld_width_q <= set_width;
        ld_kref_e_q <= set_kref_e;
        ld_kref_l_q <= set_kref_l;
        ld_kref_ok_q <= set_ref_ok;
        ld_drift_add_q <= {DRIFT_W{1'b0}};
      end

      // VERIFY MOVE
      // The tracker counts the move into R itself, so a shift load adds nothing to the drift.
      if (ld_verify) begin
        ld_valid_q <= 1'b1;
        ld_strobe_q <= ld_live_strobe;
        ld_deskew_q <= ld_live_deskew;
        ld_align_q <= ld_live_align;
        ld_vf_move_q <= vf_move;
        ld_drift_add_q <= {DRIFT_W{1'b0}};
      end

      // The retraining after a failed verify, or after a switch found no set, also failed,
      // so the loaded set does not hold for the ratio either.
      if (ld_invalidate) begin
        ld_ts_we_q <= ld_set_loaded;
        ld_ts_idx_q <= {ld_cs, ld_ratio};
        ld_ts_wdata_q <= ld_set_q;
        ld_ts_wdata_q[TS_VALID] <= 1'b0;
      end
    end
  end

  // OUTPUTS
  // The apply also moves whole taps of F, which the pending offset does not show, so the
  // tracker's own report ends the wait as well.
  wire cs_settled = (dt_pending[ld_cs*PRED_W+:PRED_W] == {PRED_W{1'b0}}) && !dt_ref_busy[ld_cs] &&
      dt_applied[ld_cs];
  wire waited = (ld_wait_q >= WAIT_MIN);

  assign ld_applied = (waited && cs_settled) || (ld_wait_q == WAIT_MAX);
  assign ld_settled = (waited && !dt_ref_busy[ld_cs] && (ld_answer_q || !pd_en)) ||
      (ld_wait_q == WAIT_MAX);
  assign tr_apply = ld_apply_q ? (ld_cs ? 2'b10 : 2'b01) : {CS_PER_CH{1'b0}};
  assign ld_set_valid = ld_set_q[TS_VALID];
  assign tr_ts_we = ld_ts_we_q;
  assign tr_ts_idx = ld_ts_idx_q;
  assign tr_ts_wdata = ld_ts_wdata_q;
  assign tr_ld_valid = ld_valid_q;
  assign tr_ld_strobe = ld_strobe_q;
  assign tr_ld_deskew = ld_deskew_q;
  assign tr_ld_align = ld_align_q;
  assign tr_ld_drift_add = ld_drift_add_q;
  assign tr_ld_shift = ld_shift_q;
  assign tr_ld_frac = ld_frac_q;
  assign tr_ld_width = ld_width_q;
  assign tr_ld_kref_e = ld_kref_e_q;
  assign tr_ld_kref_l = ld_kref_l_q;
  assign tr_ld_kref_ok = ld_kref_ok_q;
  assign tr_ld_move = ld_vf_move_q;
  assign tr_taps_ck = ld_taps_ck_q;
  assign tr_early = ld_eye_early_q;
  assign tr_late = ld_eye_late_q;
  assign tr_centre = ld_eye_centre_q;

endmodule
