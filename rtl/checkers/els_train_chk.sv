// Assertions for the training engine.
module els_train_chk (
    clk,
    rst_n,
    tr_op_valid,
    tr_op_ready,
    tr_op_cs,
    tr_op_short,
    tr_op_strobe,
    tr_op_deskew,
    tr_cmp_shift,
    tr_ck_force,
    tr_ck_ratio,
    tr_res_valid,
    tr_hold,
    tr_done,
    tr_fail,
    tr_reason,
    tr_ld_valid,
    tr_ld_strobe,
    tr_ld_deskew,
    tr_ld_align,
    tr_ld_frac,
    tr_ld_width,
    tr_ld_kref_e,
    tr_ld_kref_l,
    tr_ld_kref_ok,
    tr_ld_move,
    tr_ld_shift,
    tr_ld_drift_add,
    tr_ts_we,
    tr_ts_wdata,
    tw_done,
    tw_fail,
    tw_strobe,
    tw_frac,
    tw_width,
    tw_kref_e,
    tw_kref_l,
    tr_vf_done,
    tr_sw_done,
    tr_verified,
    tr_taps_ck,
    tr_early,
    tr_late,
    tr_centre,
    dt_valid,
    tr_cs_q,
    tr_busy,
    tr_invalidate,
    tr_job_q,
    tr_kind_q,
    tr_meas_q,
    tr_window_start_q,
    tr_vf_start_q,
    tr_sw_start_q,
    cs_kref_ok,
    eye_known,
    rg_code_we,
    tr_mpend_q,
    tr_stale_q
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic tr_op_valid;
  input logic tr_op_ready;
  input logic tr_op_cs;
  input logic tr_op_short;
  input logic [STROBE_W-1:0] tr_op_strobe;
  input logic [DESKEW_BUS_W-1:0] tr_op_deskew;
  input logic [CMP_SHIFT_W-1:0] tr_cmp_shift;
  input logic [CS_PER_CH-1:0] tr_ck_force;
  input logic [CS_PER_CH-1:0] tr_ck_ratio;
  input logic tr_res_valid;
  input logic tr_hold;
  input logic tr_done;
  input logic tr_fail;
  input logic [REASON_W-1:0] tr_reason;
  input logic tr_ld_valid;
  input logic [STROBE_W-1:0] tr_ld_strobe;
  input logic [DESKEW_BUS_W-1:0] tr_ld_deskew;
  input logic [TEMP_W-1:0] tr_ld_align;
  input logic [FRAC_W-1:0] tr_ld_frac;
  input logic [TRK_WIDTH_W-1:0] tr_ld_width;
  input logic [KREF_W-1:0] tr_ld_kref_e;
  input logic [KREF_W-1:0] tr_ld_kref_l;
  input logic tr_ld_kref_ok;
  input logic [EDGE_FX_W-1:0] tr_ld_move;
  input logic tr_ld_shift;
  input logic [DRIFT_W-1:0] tr_ld_drift_add;
  input logic tr_ts_we;
  input logic [TSET_W-1:0] tr_ts_wdata;
  input logic tw_done;
  input logic tw_fail;
  input logic [STROBE_W-1:0] tw_strobe;
  input logic [FRAC_W-1:0] tw_frac;
  input logic [TRK_WIDTH_W-1:0] tw_width;
  input logic [KREF_W-1:0] tw_kref_e;
  input logic [KREF_W-1:0] tw_kref_l;
  input logic [CS_PER_CH-1:0] tr_vf_done;
  input logic tr_sw_done;
  input logic tr_verified;
  input logic [TAPS_CK_W-1:0] tr_taps_ck;
  input logic [EYE_W-1:0] tr_early;
  input logic [EYE_W-1:0] tr_late;
  input logic [EYE_W-1:0] tr_centre;
  input logic [CS_PER_CH-1:0] dt_valid;
  input logic tr_cs_q;
  input logic [CS_PER_CH-1:0] tr_busy;
  input logic [CS_PER_CH-1:0] tr_invalidate;
  input logic [4:0] tr_job_q;
  input logic [1:0] tr_kind_q;
  input logic tr_meas_q;
  input logic tr_window_start_q;
  input logic tr_vf_start_q;
  input logic tr_sw_start_q;
  input logic [1:0] cs_kref_ok;
  input logic [CS_PER_CH-1:0] eye_known;
  input logic [CS_PER_CH-1:0] rg_code_we;
  input logic [CS_PER_CH-1:0] tr_mpend_q;
  input logic tr_stale_q;

  localparam [4:0] JB_VERIFY = 5'd13;  // values of els_train
  localparam [4:0] JB_WINDOW = 5'd17;
  localparam [4:0] JB_IDLE = 5'd0;
  localparam [4:0] JB_STORE = 5'd4;
  localparam [4:0] JB_CHECK = 5'd1;
  localparam [4:0] JB_VERIFY_START = 5'd12;
  localparam [1:0] KIND_SWITCH = 2'd1;
  localparam [1:0] KIND_MEASURE = 2'd3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // READ IN FLIGHT
  logic in_flight_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= 1'b0;
    end else if (tr_op_valid && tr_op_ready) begin
      in_flight_q <= 1'b1;
    end else if (tr_res_valid) begin
      in_flight_q <= 1'b0;
    end
  end

  // READ REQUESTS
  a_request_held :
  assert property (tr_op_valid && !tr_op_ready |=> tr_op_valid && $stable(
      {tr_op_cs, tr_op_short, tr_op_strobe, tr_op_deskew, tr_cmp_shift, tr_ck_force, tr_ck_ratio}
  ));
  a_one_read :
  assert property (tr_op_valid |-> !in_flight_q);
  a_result_expected :
  assert property (tr_res_valid |-> in_flight_q);
  a_read_setup_stable :
  assert property (in_flight_q |-> $stable(
      tr_cmp_shift
  ) && $stable(
      tr_ck_force
  ) && $stable(
      tr_ck_ratio
  ));
  a_read_cs_forced :
  assert property (tr_op_valid |-> tr_ck_force[tr_op_cs]);
  a_read_cs_busy :
  assert property (tr_op_valid |-> tr_busy[tr_op_cs]);
  a_reads_hold_traffic :
  assert property (tr_op_valid || in_flight_q |-> tr_hold);
  a_force_one_cs :
  assert property ($onehot0(tr_ck_force));

  // OUTCOMES
  a_done_or_fail :
  assert property (!(tr_done && tr_fail));
  a_done_reason :
  assert property (tr_done |-> tr_reason == TR_OK);
  a_fail_reason :
  assert property (tr_fail |-> tr_reason != TR_OK);
  // The tracker takes a load's fields only with its valid, so they change only then
  a_load_fields_with_valid :
  assert property (!$stable(
      {
        tr_ld_strobe,
        tr_ld_deskew,
        tr_ld_align,
        tr_ld_frac,
        tr_ld_width,
        tr_ld_kref_e,
        tr_ld_kref_l,
        tr_ld_kref_ok,
        tr_ld_move
      }
  ) |-> tr_ld_valid);
  a_no_load_in_flight :
  assert property (tr_ld_valid || tr_ts_we |-> !in_flight_q);

  // SHORT READS
  // Verify and window reads are the short ones, and only a verify round moves the codes by a
  // shift load.
  wire verifying = (tr_job_q == JB_VERIFY);
  wire windowing = (tr_job_q == JB_WINDOW);
  a_short_in_verify :
  assert property (tr_op_valid |-> tr_op_short == (verifying || windowing));
  a_window_flat :
  assert property (tr_op_valid && windowing |-> tr_cmp_shift == CMP_SHIFT_NONE);
  a_shift_in_verify :
  assert property (tr_ld_valid && tr_ld_shift |-> verifying && tr_ld_drift_add == '0);
  c_shift_load :
  cover property (tr_ld_valid && tr_ld_shift);

  a_one_wake_done :
  assert property ($onehot0(tr_vf_done));
  // A job whose CS has no VALID codes at its decision state has nothing to verify, and codes
  // without references and without an eye width are kept as they are
  logic no_codes_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_codes_q <= 1'b0;
    end else if (tr_job_q == JB_IDLE) begin
      no_codes_q <= 1'b0;
    end else if ((tr_job_q == JB_VERIFY_START) &&
                 (!dt_valid[tr_cs_q] || (!(&cs_kref_ok) && !eye_known[tr_cs_q]))) begin
      no_codes_q <= 1'b1;
    end
  end

  a_switch_done_ends :
  assert property (tr_sw_done && !no_codes_q |-> tr_done || tr_fail);
  a_no_codes_no_report :
  assert property (no_codes_q |-> !tr_done && !tr_fail);
  c_switch_no_codes :
  cover property (tr_sw_done && no_codes_q);
  a_invalidate_one_cs :
  assert property ($onehot0(tr_invalidate));
  // A switch ends only once its VALID clear has landed, a few cycles later
  a_invalidate_fails :
  assert property (|tr_invalidate |-> ##[1:16] tr_fail);
  a_invalidate_no_load :
  assert property (|tr_invalidate |-> !tr_ld_valid);

  // WINDOW RESULTS
  // A failed window, a truncated one among them, loads nothing and writes no VALID set before
  // its job ends or the retraining after a failed measurement starts. A training load carries
  // the window's strobe.
  logic window_failed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_failed_q <= 1'b0;
    end else if (tw_done && tw_fail) begin
      window_failed_q <= 1'b1;
    end else if ((tr_job_q == JB_IDLE) || (tr_job_q == JB_CHECK)) begin
      window_failed_q <= 1'b0;
    end
  end

  a_window_in_job :
  assert property (tw_done |-> windowing);
  a_failed_window_no_load :
  assert property (window_failed_q |-> !tr_ld_valid && !(tr_ts_we && tr_ts_wdata[TS_VALID]));
  wire [STROBE_W-1:0] set_strobe = tr_ts_wdata[TS_STROBE_LSB+:STROBE_W];
  wire [EYE_W-1:0] set_early = tr_ts_wdata[TS_EARLY_LSB+:EYE_W];
  wire [EYE_W-1:0] set_late = tr_ts_wdata[TS_LATE_LSB+:EYE_W];
  a_training_load_window :
  assert property ((tr_job_q == JB_STORE) |=> tr_ld_valid && !tr_ld_shift && tr_ld_kref_ok &&
      (tr_ld_strobe == tw_strobe) && (tr_ld_frac == tw_frac) && (tr_ld_width == tw_width) &&
      (tr_ld_kref_e == tw_kref_e) && (tr_ld_kref_l == tw_kref_l));
  a_training_set_window :
  assert property ((tr_job_q == JB_STORE) && !tr_meas_q |=> tr_ts_we && tr_ts_wdata[TS_REF_OK] &&
      (set_strobe == tw_strobe) && (set_early <= set_strobe) && (set_strobe <= set_late) &&
      (tr_ts_wdata[TS_FRAC_LSB+:FRAC_W] == tw_frac));

  // TR_CK AND TR_EYE
  // The register block copies the window into TR_CK and TR_EYE of the CS at DONE without
  // VERIFIED. That report must end a full training of the job's CS, and the copies change only
  // at the store of such a training.
  logic trained_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trained_q <= 1'b0;
    end else if (tr_job_q == JB_IDLE) begin
      trained_q <= 1'b0;
    end else if ((tr_job_q == JB_STORE) && !tr_meas_q) begin
      trained_q <= 1'b1;
    end
  end

  a_eye_report_trained :
  assert property (tr_done && !tr_verified |-> trained_q);
  a_eye_copies_at_store :
  assert property (!$stable(
      {tr_taps_ck, tr_early, tr_late, tr_centre}
  ) |-> $past(
      (tr_job_q == JB_STORE) && !tr_meas_q
  ));

  // MEASUREMENT AT THE LIVE CODES
  // Codes with both references are verified and codes without them measured. A measurement
  // writes no set, and one after a firmware write never retrains.
  a_verify_with_references :
  assert property (tr_vf_start_q |-> &cs_kref_ok);
  a_measure_without_references :
  assert property (tr_window_start_q && tr_meas_q |-> !(&cs_kref_ok) && eye_known[tr_cs_q]);
  a_measure_no_set :
  assert property (tr_meas_q |-> !tr_ts_we);
  a_measure_load_tracks :
  assert property (tr_ld_valid && tr_meas_q |-> tr_ld_kref_ok && !tr_ld_shift);
  // The tracker drops a firmware write that meets a load of the same CS, so the engine neither
  // queues a measurement for it nor takes the running job's codes as changed
  a_lost_write_ignored :
  assert property (tr_ld_valid && rg_code_we[tr_cs_q] |=> $stable(
      tr_mpend_q
  ) && $stable(
      tr_stale_q
  ));
  a_write_measure_no_training :
  assert property (tr_kind_q == KIND_MEASURE |-> (tr_job_q != JB_CHECK) && !tr_sw_start_q &&
      !(|tr_invalidate));

  // The channel stays held from a set load to the end of its switch, measurement included
  logic set_loaded_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_loaded_q <= 1'b0;
    end else if (tr_sw_done) begin
      set_loaded_q <= 1'b0;
    end else if (tr_ld_valid && !tr_ld_shift && (tr_kind_q == KIND_SWITCH)) begin
      set_loaded_q <= 1'b1;
    end
  end
  a_set_load_holds :
  assert property (set_loaded_q && !tr_sw_done |-> tr_hold);

  c_measure_load :
  cover property (tr_ld_valid && tr_meas_q);
  c_write_measure_fail :
  cover property (tr_fail && (tr_kind_q == KIND_MEASURE));
  c_fail :
  cover property (tr_fail);
  c_window_fail :
  cover property (tw_done && tw_fail);
  c_switch :
  cover property (tr_sw_done);
  c_invalidate :
  cover property (|tr_invalidate);

endmodule

bind els_train els_train_chk u_chk (.*);
