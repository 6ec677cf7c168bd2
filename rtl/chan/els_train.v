// Training engine of one channel: request queue, training, ratio switch, verify and measurement.
module els_train (
    clk,
    rst_n,
    cfg_en,
    cfg_ck_div,
    rg_tr_start,
    rg_code_we,
    rg_code_valid,
    dt_retrain_req,
    cm_sw_req,
    cm_sw_cs,
    cm_sw_old_ratio,
    cm_sw_new_ratio,
    tr_sw_done,
    pm_vf_req,
    tr_vf_done,
    tr_vf_fail,
    tr_vf_bad,
    pm_block,
    pm_hold,
    pm_close,
    pd_en,
    pd_last_code,
    dt_ref_busy,
    dt_applied,
    dt_ref_answer,
    dt_strobe,
    dt_deskew,
    dt_valid,
    dt_early,
    dt_late,
    dt_probe_code_e,
    dt_probe_code_l,
    dt_early_fx,
    dt_late_fx,
    dt_kref_e,
    dt_kref_l,
    dt_kref_ok,
    dt_frac,
    dt_width,
    dt_align,
    dt_drift,
    dt_pending,
    tr_ts_we,
    tr_ts_idx,
    tr_ts_wdata,
    tr_ts_ridx,
    ts_rdata,
    tr_ld_valid,
    tr_ld_cs,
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
    tr_invalidate,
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
    tr_res_fail,
    tr_res_pass,
    tr_res_timeout,
    tr_res_bad,
    sq_pat_start,
    phy_ck_en,
    phy_rx_valid,
    tr_hold,
    tr_lock,
    tr_block,
    tr_busy,
    tr_done,
    tr_fail,
    tr_cs,
    tr_reason,
    tr_verified,
    tr_retrained,
    tr_taps_ck,
    tr_early,
    tr_late,
    tr_centre,
    tr_rxdly_we,
    tr_rxdly
);

  `include "els_defs.vh"

  localparam integer JOB_W = 5;
  localparam [4:0] JB_IDLE = 5'd0;
  localparam [4:0] JB_CHECK = 5'd1;  // training request taken
  localparam [4:0] JB_TRAIN = 5'd2;
  localparam [4:0] JB_STORE_PREP = 5'd3;
  localparam [4:0] JB_STORE = 5'd4;
  localparam [4:0] JB_APPLY = 5'd5;
  localparam [4:0] JB_APPLY_WAIT = 5'd6;
  localparam [4:0] JB_WRITE_BACK = 5'd7;
  localparam [4:0] JB_SET_READ = 5'd8;
  localparam [4:0] JB_SET_MOVE = 5'd9;
  localparam [4:0] JB_SET_CLAMP = 5'd10;
  localparam [4:0] JB_SETTLE = 5'd11;
  localparam [4:0] JB_VERIFY_START = 5'd12;
  localparam [4:0] JB_VERIFY = 5'd13;
  localparam [4:0] JB_INVALIDATE = 5'd14;
  localparam [4:0] JB_END = 5'd15;
  localparam [4:0] JB_GAP = 5'd16;
  localparam [4:0] JB_WINDOW = 5'd17;  // window measurement after the sweeps or at the live codes
  localparam [4:0] JB_MEASURE = 5'd18;  // wait for the tracker to take a firmware write
  localparam [4:0] JB_INVAL_WAIT = 5'd19;  // a switch waits for its VALID clear to land

  localparam integer KIND_W = 2;
  localparam [1:0] KIND_TRAIN = 2'd0;
  localparam [1:0] KIND_SWITCH = 2'd1;
  localparam [1:0] KIND_WAKE = 2'd2;
  localparam [1:0] KIND_MEASURE = 2'd3;  // measurement after a firmware write of the codes

  input wire clk;
  input wire rst_n;
  input wire [CS_PER_CH-1:0] cfg_en;
  input wire [CS_PER_CH-1:0] cfg_ck_div;

  // REQUESTS
  input wire [CS_PER_CH-1:0] rg_tr_start;
  input wire [CS_PER_CH-1:0] rg_code_we;  // firmware write of the live codes
  input wire rg_code_valid;  // VALID after that write
  input wire [CS_PER_CH-1:0] dt_retrain_req;
  input wire cm_sw_req;
  input wire cm_sw_cs;
  input wire cm_sw_old_ratio;
  input wire cm_sw_new_ratio;
  output wire tr_sw_done;
  input wire [CS_PER_CH-1:0] pm_vf_req;
  output wire [CS_PER_CH-1:0] tr_vf_done;
  output wire tr_vf_fail;
  output wire tr_vf_bad;
  input wire [CS_PER_CH-1:0] pm_block;
  input wire pm_hold;
  input wire pm_close;  // sleep cycle from the request to the end of the wake
  input wire pd_en;
  input wire [TEMP_W-1:0] pd_last_code;
  input wire [CS_PER_CH-1:0] dt_ref_busy;  // reference request of the CS not yet answered
  input wire [CS_PER_CH-1:0] dt_applied;
  input wire [CS_PER_CH-1:0] dt_ref_answer;

  // LIVE CODES FROM THE TRACKER
  input wire [CS_PER_CH*STROBE_W-1:0] dt_strobe;
  input wire [CS_PER_CH*DESKEW_BUS_W-1:0] dt_deskew;
  input wire [CS_PER_CH-1:0] dt_valid;
  input wire [CS_PER_CH*EYE_W-1:0] dt_early;
  input wire [CS_PER_CH*EYE_W-1:0] dt_late;
  input wire [CS_PER_CH*STROBE_W-1:0] dt_probe_code_e;  // tracker probe codes
  input wire [CS_PER_CH*STROBE_W-1:0] dt_probe_code_l;
  input wire [CS_PER_CH*EDGE_FX_W-1:0] dt_early_fx;
  input wire [CS_PER_CH*EDGE_FX_W-1:0] dt_late_fx;
  input wire [CS_PER_CH*EDGE_FX_W-1:0] dt_kref_e;
  input wire [CS_PER_CH*EDGE_FX_W-1:0] dt_kref_l;
  input wire [CS_PER_CH*2-1:0] dt_kref_ok;
  input wire [CS_PER_CH*FRAC_W-1:0] dt_frac;
  input wire [CS_PER_CH*TRK_WIDTH_W-1:0] dt_width;
  input wire [CS_PER_CH*TEMP_W-1:0] dt_align;
  input wire [CS_PER_CH*DRIFT_W-1:0] dt_drift;
  input wire [CS_PER_CH*PRED_W-1:0] dt_pending;

  // STORED SETS
  output wire tr_ts_we;
  output wire [1:0] tr_ts_idx;
  output wire [TSET_W-1:0] tr_ts_wdata;
  output wire [1:0] tr_ts_ridx;
  input wire [TSET_W-1:0] ts_rdata;

  // TRACKER LOAD
  output wire tr_ld_valid;
  output wire tr_ld_cs;
  output wire [STROBE_W-1:0] tr_ld_strobe;
  output wire [DESKEW_BUS_W-1:0] tr_ld_deskew;
  output wire [TEMP_W-1:0] tr_ld_align;
  output wire [DRIFT_W-1:0] tr_ld_drift_add;
  output wire tr_ld_shift;
  output wire [FRAC_W-1:0] tr_ld_frac;
  output wire [TRK_WIDTH_W-1:0] tr_ld_width;
  output wire [KREF_W-1:0] tr_ld_kref_e;
  output wire [KREF_W-1:0] tr_ld_kref_l;
  output wire tr_ld_kref_ok;
  output wire [EDGE_FX_W-1:0] tr_ld_move;

  output wire [CS_PER_CH-1:0] tr_apply;
  output wire [CS_PER_CH-1:0] tr_invalidate;  // clear the live VALID of the CS

  // PATTERN READS
  output wire tr_op_valid;
  input wire tr_op_ready;
  output wire tr_op_cs;
  output wire tr_op_short;
  output wire [STROBE_W-1:0] tr_op_strobe;
  output wire [DESKEW_BUS_W-1:0] tr_op_deskew;
  output wire [CMP_SHIFT_W-1:0] tr_cmp_shift;
  output wire [CS_PER_CH-1:0] tr_ck_force;  // this CS runs at the ratio in tr_ck_ratio
  output wire [CS_PER_CH-1:0] tr_ck_ratio;
  input wire tr_res_valid;
  input wire [DQ_BITS-1:0] tr_res_fail;
  input wire [DQ_BITS*PASS_CNT_W-1:0] tr_res_pass;
  input wire tr_res_timeout;
  input wire tr_res_bad;

  // ROUND TRIP
  input wire sq_pat_start;
  input wire phy_ck_en;
  input wire phy_rx_valid;

  // CHANNEL CONTROL
  output wire tr_hold;
  output wire tr_lock;
  output wire [CS_PER_CH-1:0] tr_block;

  // STATUS
  output wire [CS_PER_CH-1:0] tr_busy;
  output wire tr_done;
  output wire tr_fail;
  output wire tr_cs;
  output wire [REASON_W-1:0] tr_reason;
  output wire tr_verified;
  output wire tr_retrained;
  output wire [TAPS_CK_W-1:0] tr_taps_ck;
  output wire [EYE_W-1:0] tr_early;
  output wire [EYE_W-1:0] tr_late;
  output wire [EYE_W-1:0] tr_centre;
  output wire tr_rxdly_we;
  output wire [RXDLY_W-1:0] tr_rxdly;

  reg [JOB_W-1:0] tr_job_q;
  reg [JOB_W-1:0] tr_next_q;  // job after an apply
  reg [KIND_W-1:0] tr_kind_q;
  reg tr_cs_q;
  reg tr_ratio_q;  // ratio the job runs at, taken when it starts
  reg tr_old_ratio_q;
  reg [CS_PER_CH-1:0] tr_pend_q;
  reg [CS_PER_CH-1:0] tr_defer_q;  // requests taken during a sleep cycle
  reg tr_retrain_q;  // the training runs because a verify failed or no set was valid
  reg tr_foreign_q;  // the live codes belong to the other ratio
  reg tr_loaded_q;  // a stored set was loaded before the training
  reg tr_report_q;
  reg tr_ok_q;
  reg [REASON_W-1:0] tr_reason_q;
  reg tr_verified_q;
  reg tr_done_q;
  reg tr_fail_q;
  reg tr_sw_done_q;
  reg [CS_PER_CH-1:0] tr_vf_done_q;
  reg tr_sw_start_q;
  reg tr_vf_start_q;
  reg tr_window_start_q;
  reg tr_invalidate_q;
  reg [CS_PER_CH-1:0] tr_mpend_q;  // measurements after firmware writes
  reg tr_meas_q;  // the window runs at the live codes
  reg tr_stale_q;  // firmware wrote the codes of the CS during the job
  reg [2:0] tr_wait_q;
  reg [DESKEW_BUS_W-1:0] tr_deskew_q;  // live deskew as the window started

  // SELECTED CS
  wire [STROBE_W-1:0] cs_strobe = dt_strobe[tr_cs_q*STROBE_W+:STROBE_W];
  wire [DESKEW_BUS_W-1:0] cs_deskew = dt_deskew[tr_cs_q*DESKEW_BUS_W+:DESKEW_BUS_W];
  wire [EYE_W-1:0] cs_early = dt_early[tr_cs_q*EYE_W+:EYE_W];
  wire [EYE_W-1:0] cs_late = dt_late[tr_cs_q*EYE_W+:EYE_W];
  wire [STROBE_W-1:0] cs_probe_early = dt_probe_code_e[tr_cs_q*STROBE_W+:STROBE_W];
  wire [STROBE_W-1:0] cs_probe_late = dt_probe_code_l[tr_cs_q*STROBE_W+:STROBE_W];
  wire [TEMP_W-1:0] cs_align = dt_align[tr_cs_q*TEMP_W+:TEMP_W];
  wire [DRIFT_W-1:0] cs_drift = dt_drift[tr_cs_q*DRIFT_W+:DRIFT_W];
  wire [EDGE_FX_W-1:0] cs_early_fx = dt_early_fx[tr_cs_q*EDGE_FX_W+:EDGE_FX_W];
  wire [EDGE_FX_W-1:0] cs_late_fx = dt_late_fx[tr_cs_q*EDGE_FX_W+:EDGE_FX_W];
  wire [EDGE_FX_W-1:0] cs_kref_e = dt_kref_e[tr_cs_q*EDGE_FX_W+:EDGE_FX_W];
  wire [EDGE_FX_W-1:0] cs_kref_l = dt_kref_l[tr_cs_q*EDGE_FX_W+:EDGE_FX_W];
  wire [1:0] cs_kref_ok = dt_kref_ok[tr_cs_q*2+:2];
  wire [FRAC_W-1:0] cs_frac = dt_frac[tr_cs_q*FRAC_W+:FRAC_W];
  wire [TRK_WIDTH_W-1:0] cs_width = dt_width[tr_cs_q*TRK_WIDTH_W+:TRK_WIDTH_W];

  // SWEEPS AND VERIFY
  wire sw_step1;
  wire sw_ck_done;
  wire sw_done;
  wire sw_ok;
  wire [REASON_W-1:0] sw_reason;
  wire [STROBE_W-1:0] sw_strobe;
  wire [DESKEW_BUS_W-1:0] sw_deskew;
  wire [EYE_W-1:0] sw_early;
  wire [EYE_W-1:0] sw_late;
  wire [EYE_W-1:0] sw_com_early;
  wire [EYE_W-1:0] sw_com_late;
  wire [TAPS_CK_W-1:0] sw_taps_ck;

  wire vf_done;
  wire vf_pass;
  wire vf_shift;  // shift load of one round
  wire [EDGE_FX_W-1:0] vf_move;

  wire verifying = (tr_job_q == JB_VERIFY);
  wire windowing = (tr_job_q == JB_WINDOW);

  wire meas_op_valid;
  wire meas_op_short;
  wire [STROBE_W-1:0] meas_op_strobe;
  wire [DESKEW_BUS_W-1:0] meas_op_deskew;
  wire [CMP_SHIFT_W-1:0] meas_cmp_shift;

  els_train_meas u_meas (
      .clk(clk),
      .rst_n(rst_n),
      .sw_start(tr_sw_start_q),
      .vf_start(tr_vf_start_q),
      .rd_train(tr_job_q == JB_TRAIN),
      .rd_verify(verifying),
      .vf_strobe(cs_strobe),
      .vf_deskew(cs_deskew),
      .vf_early_fx(cs_early_fx),
      .vf_late_fx(cs_late_fx),
      .vf_kref_e(cs_kref_e),
      .vf_kref_l(cs_kref_l),
      .vf_probe_early(cs_probe_early),
      .vf_probe_late(cs_probe_late),
      .tr_op_valid(meas_op_valid),
      .tr_op_ready(tr_op_ready),
      .tr_op_short(meas_op_short),
      .tr_op_strobe(meas_op_strobe),
      .tr_op_deskew(meas_op_deskew),
      .tr_cmp_shift(meas_cmp_shift),
      .tr_res_valid(tr_res_valid && !windowing),
      .tr_res_fail(tr_res_fail),
      .tr_res_pass(tr_res_pass),
      .tr_res_timeout(tr_res_timeout),
      .tr_res_bad(tr_res_bad),
      .sq_pat_start(sq_pat_start),
      .phy_ck_en(phy_ck_en),
      .phy_rx_valid(phy_rx_valid),
      .tr_rxdly_we(tr_rxdly_we),
      .tr_rxdly(tr_rxdly),
      .sw_step1(sw_step1),
      .sw_ck_done(sw_ck_done),
      .sw_done(sw_done),
      .sw_ok(sw_ok),
      .sw_reason(sw_reason),
      .sw_strobe(sw_strobe),
      .sw_deskew(sw_deskew),
      .sw_early(sw_early),
      .sw_late(sw_late),
      .sw_com_early(sw_com_early),
      .sw_com_late(sw_com_late),
      .sw_taps_ck(sw_taps_ck),
      .vf_done(vf_done),
      .vf_pass(vf_pass),
      .vf_shift(vf_shift),
      .vf_move(vf_move)
  );

  // WINDOW MEASUREMENT
  // At the live codes the zones are placed on TRK_CODES.EARLY and LATE. Each then reaches a tap
  // further out than inwards, where the edges of the other DQs lie.
  wire tw_op_valid;
  wire [STROBE_W-1:0] tw_op_strobe;
  wire tw_done;
  wire tw_fail;
  wire [REASON_W-1:0] tw_reason;
  wire [STROBE_W-1:0] tw_strobe;
  wire [FRAC_W-1:0] tw_frac;
  wire [TRK_WIDTH_W-1:0] tw_width;
  wire [KREF_W-1:0] tw_kref_e;
  wire [KREF_W-1:0] tw_kref_l;
  wire [EYE_W-1:0] tw_early;
  wire [EYE_W-1:0] tw_late;

  els_train_window u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .tw_start      (tr_window_start_q),
      .sw_early      (tr_meas_q ? cs_early : sw_early),
      .sw_late       (tr_meas_q ? cs_late : sw_late),
      .tw_op_valid   (tw_op_valid),
      .tr_op_ready   (tr_op_ready),
      .tw_op_strobe  (tw_op_strobe),
      .tr_res_valid  (tr_res_valid),
      .tr_res_pass   (tr_res_pass),
      .tr_res_timeout(tr_res_timeout),
      .tw_done       (tw_done),
      .tw_fail       (tw_fail),
      .tw_reason     (tw_reason),
      .tw_strobe     (tw_strobe),
      .tw_frac       (tw_frac),
      .tw_width      (tw_width),
      .tw_kref_e     (tw_kref_e),
      .tw_kref_l     (tw_kref_l),
      .tw_early      (tw_early),
      .tw_late       (tw_late)
  );

  // PATTERN READS
  // The window reads are the tracker's 8-byte probe read, flat at the final deskew codes.
  assign tr_op_valid  = windowing ? tw_op_valid : meas_op_valid;
  assign tr_op_short  = windowing || meas_op_short;
  assign tr_op_strobe = windowing ? tw_op_strobe : meas_op_strobe;
  assign tr_op_deskew = windowing ? (tr_meas_q ? tr_deskew_q : sw_deskew) : meas_op_deskew;
  assign tr_cmp_shift = windowing ? CMP_SHIFT_NONE : meas_cmp_shift;

  wire set_valid;
  wire applied;
  wire settled;

  els_train_load u_load (
      .clk            (clk),
      .rst_n          (rst_n),
      .ld_store_prep  (tr_job_q == JB_STORE_PREP),
      .ld_store       (tr_job_q == JB_STORE),
      .ld_write_back  (tr_job_q == JB_WRITE_BACK),
      .ld_set_read    (tr_job_q == JB_SET_READ),
      .ld_set_move    (tr_job_q == JB_SET_MOVE),
      .ld_set_load    (tr_job_q == JB_SET_CLAMP),
      .ld_verify      (vf_shift),
      .ld_invalidate  (tr_job_q == JB_INVALIDATE),
      .ld_apply       (tr_job_q == JB_APPLY),
      .ld_apply_wait  (tr_job_q == JB_APPLY_WAIT),
      .ld_settle      (tr_job_q == JB_SETTLE),
      .ld_cs          (tr_cs_q),
      .ld_ratio       (tr_ratio_q),
      .ld_old_ratio   (tr_old_ratio_q),
      .ld_replace     (dt_valid[tr_cs_q] && !tr_foreign_q),
      .ld_set_loaded  (tr_loaded_q),
      .ld_measured    (tr_meas_q),
      .sw_ck_done     (sw_ck_done || (tr_window_start_q && tr_meas_q)),
      .pd_last_code   (pd_last_code),
      .pd_en          (pd_en),
      .dt_pending     (dt_pending),
      .dt_ref_busy    (dt_ref_busy),
      .dt_applied     (dt_applied),
      .dt_ref_answer  (dt_ref_answer),
      .ld_live_valid  (dt_valid[tr_cs_q]),
      .ld_live_strobe (cs_strobe),
      .ld_live_deskew (cs_deskew),
      .ld_live_early  (cs_early),
      .ld_live_late   (cs_late),
      .ld_live_align  (cs_align),
      .ld_live_drift  (cs_drift),
      .ld_live_kref_e (cs_kref_e),
      .ld_live_kref_l (cs_kref_l),
      .ld_live_kref_ok(cs_kref_ok),
      .ld_live_frac   (cs_frac),
      .ld_live_width  (cs_width),
      .sw_strobe      (sw_strobe),
      .sw_deskew      (sw_deskew),
      .sw_com_early   (sw_com_early),
      .sw_com_late    (sw_com_late),
      .sw_taps_ck     (sw_taps_ck),
      .tw_strobe      (tw_strobe),
      .tw_frac        (tw_frac),
      .tw_width       (tw_width),
      .tw_kref_e      (tw_kref_e),
      .tw_kref_l      (tw_kref_l),
      .tw_early       (tw_early),
      .tw_late        (tw_late),
      .vf_move        (vf_move),
      .ts_rdata       (ts_rdata),
      .ld_set_valid   (set_valid),
      .ld_applied     (applied),
      .ld_settled     (settled),
      .tr_ts_we       (tr_ts_we),
      .tr_ts_idx      (tr_ts_idx),
      .tr_ts_wdata    (tr_ts_wdata),
      .tr_ld_valid    (tr_ld_valid),
      .tr_ld_strobe   (tr_ld_strobe),
      .tr_ld_deskew   (tr_ld_deskew),
      .tr_ld_align    (tr_ld_align),
      .tr_ld_drift_add(tr_ld_drift_add),
      .tr_ld_shift    (tr_ld_shift),
      .tr_ld_frac     (tr_ld_frac),
      .tr_ld_width    (tr_ld_width),
      .tr_ld_kref_e   (tr_ld_kref_e),
      .tr_ld_kref_l   (tr_ld_kref_l),
      .tr_ld_kref_ok  (tr_ld_kref_ok),
      .tr_ld_move     (tr_ld_move),
      .tr_apply       (tr_apply),
      .tr_taps_ck     (tr_taps_ck),
      .tr_early       (tr_early),
      .tr_late        (tr_late),
      .tr_centre      (tr_centre)
  );

  // REQUEST PICK
  // Wake verifies go first, then a ratio switch, then queued trainings in CS order. A queued
  // training of an enabled CS waits while the CS is asleep or a sleep cycle holds the channel,
  // and one of a disabled CS is taken at once to end with NOT_READY.
  // Measurements after firmware writes come last, and a sleep cycle holds every one of them back.
  wire [CS_PER_CH-1:0] cs_free = ~cfg_en | (~pm_block & {CS_PER_CH{!pm_hold}});
  wire [CS_PER_CH-1:0] pend_ready = tr_pend_q & cs_free;
  wire [CS_PER_CH-1:0] meas_due = tr_mpend_q & {CS_PER_CH{!pm_close}};
  wire [CS_PER_CH-1:0] meas_ready = meas_due & cs_free;
  // Codes written without an eye width (after reset) have no zones to measure and stay untracked
  wire [CS_PER_CH-1:0] eye_known;
  genvar gi;
  generate
    for (gi = 0; gi < CS_PER_CH; gi = gi + 1) begin : g_eye
      assign eye_known[gi] = |dt_width[gi*TRK_WIDTH_W+:TRK_WIDTH_W];
    end
  endgenerate
  // The tracker drops a firmware write that meets a load of the same CS
  wire [CS_PER_CH-1:0] cs_onehot = tr_cs_q ? 2'b10 : 2'b01;
  wire [CS_PER_CH-1:0] code_kept = rg_code_we & ~({CS_PER_CH{tr_ld_valid}} & cs_onehot);
  wire [CS_PER_CH-1:0] code_write = code_kept & cfg_en & eye_known & {CS_PER_CH{rg_code_valid}};
  wire pick_vf = |pm_vf_req;
  wire pick_sw = !pick_vf && cm_sw_req;
  wire pick_tr = !pick_vf && !cm_sw_req && (|pend_ready);
  wire vf_cs = !pm_vf_req[0];
  wire tr_pick_cs = !pend_ready[0];
  wire ms_cs = !meas_ready[0];
  wire idle = (tr_job_q == JB_IDLE);

  // JOBS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_job_q <= JB_IDLE;
      tr_next_q <= JB_IDLE;
      tr_kind_q <= KIND_TRAIN;
      tr_cs_q <= 1'b0;
      tr_ratio_q <= 1'b0;
      tr_old_ratio_q <= 1'b0;
      tr_pend_q <= {CS_PER_CH{1'b0}};
      tr_defer_q <= {CS_PER_CH{1'b0}};
      tr_retrain_q <= 1'b0;
      tr_foreign_q <= 1'b0;
      tr_loaded_q <= 1'b0;
      tr_report_q <= 1'b0;
      tr_ok_q <= 1'b0;
      tr_reason_q <= TR_OK;
      tr_verified_q <= 1'b0;
      tr_done_q <= 1'b0;
      tr_fail_q <= 1'b0;
      tr_sw_done_q <= 1'b0;
      tr_vf_done_q <= {CS_PER_CH{1'b0}};
      tr_sw_start_q <= 1'b0;
      tr_vf_start_q <= 1'b0;
      tr_window_start_q <= 1'b0;
      tr_invalidate_q <= 1'b0;
      tr_mpend_q <= {CS_PER_CH{1'b0}};
      tr_meas_q <= 1'b0;
      tr_stale_q <= 1'b0;
      tr_wait_q <= 3'd0;
      tr_deskew_q <= {DQ_BITS{DESKEW_HOME}};
    end else begin
      tr_done_q <= 1'b0;
      tr_fail_q <= 1'b0;
      tr_sw_done_q <= 1'b0;
      tr_vf_done_q <= {CS_PER_CH{1'b0}};
      tr_sw_start_q <= 1'b0;
      tr_vf_start_q <= 1'b0;
      tr_window_start_q <= 1'b0;
      tr_invalidate_q <= 1'b0;
      // A request made during a sleep cycle is held back until the wake has ended, so the
      // entry does not wait for it. Trainings queued before the request still run first.
      if (pm_close) begin
        tr_defer_q <= tr_defer_q | rg_tr_start | dt_retrain_req;
      end else begin
        tr_defer_q <= {CS_PER_CH{1'b0}};
        tr_pend_q  <= tr_pend_q | tr_defer_q | rg_tr_start | dt_retrain_req;
      end
      tr_mpend_q <= tr_mpend_q | code_write;
      if (code_kept[tr_cs_q] && !idle) begin
        tr_stale_q <= 1'b1;
      end
      if (!windowing) begin
        tr_deskew_q <= cs_deskew;
      end

      case (tr_job_q)
        JB_IDLE: begin
          tr_retrain_q  <= 1'b0;
          tr_foreign_q  <= 1'b0;
          tr_loaded_q   <= 1'b0;
          tr_report_q   <= 1'b1;
          tr_verified_q <= 1'b0;
          tr_meas_q     <= 1'b0;
          tr_stale_q    <= 1'b0;
          tr_wait_q     <= 3'd0;
          if (pick_vf) begin
            tr_kind_q  <= KIND_WAKE;
            tr_cs_q    <= vf_cs;
            tr_ratio_q <= cfg_ck_div[vf_cs];
            tr_job_q   <= JB_VERIFY_START;
          end else if (pick_sw) begin
            tr_kind_q <= KIND_SWITCH;
            tr_cs_q <= cm_sw_cs;
            tr_ratio_q <= cm_sw_new_ratio;
            tr_old_ratio_q <= cm_sw_old_ratio;
            tr_next_q <= JB_WRITE_BACK;
            tr_job_q <= JB_APPLY;
          end else if (pick_tr) begin
            tr_kind_q  <= KIND_TRAIN;
            tr_cs_q    <= tr_pick_cs;
            tr_ratio_q <= cfg_ck_div[tr_pick_cs];
            tr_job_q   <= JB_CHECK;
          end else if (|meas_ready) begin
            tr_kind_q <= KIND_MEASURE;
            tr_cs_q <= ms_cs;
            tr_ratio_q <= cfg_ck_div[ms_cs];
            tr_mpend_q[ms_cs] <= 1'b0;
            tr_job_q <= JB_MEASURE;
          end
        end

        // FULL TRAINING
        JB_CHECK: begin
          tr_pend_q[tr_cs_q] <= 1'b0;
          tr_meas_q <= 1'b0;
          if (!cfg_en[tr_cs_q]) begin
            tr_ok_q <= 1'b0;
            tr_reason_q <= TR_NOT_READY;
            tr_job_q <= JB_END;
          end else begin
            tr_sw_start_q <= 1'b1;
            tr_job_q <= JB_TRAIN;
          end
        end
        JB_TRAIN: begin
          if (sw_done) begin
            tr_ok_q <= sw_ok;
            tr_reason_q <= sw_reason;
            if (sw_ok) begin
              tr_window_start_q <= 1'b1;
              tr_job_q <= JB_WINDOW;
            end else begin
              tr_job_q <= tr_retrain_q ? JB_INVALIDATE : JB_END;
            end
          end
        end
        // A measurement at the live codes that fails retrains like a failed verify, unless it
        // followed a firmware write. Codes written while it ran are left to their own measurement.
        JB_WINDOW: begin
          if (tw_done) begin
            tr_ok_q <= !tw_fail;
            tr_reason_q <= tw_reason;
            if (tr_meas_q && tr_stale_q) begin
              tr_ok_q <= 1'b1;
              tr_report_q <= 1'b0;
              tr_job_q <= JB_END;
            end else if (!tw_fail) begin
              tr_job_q <= JB_STORE_PREP;
            end else if (tr_meas_q && (tr_kind_q != KIND_MEASURE)) begin
              tr_retrain_q <= 1'b1;
              tr_job_q <= JB_CHECK;
            end else begin
              tr_job_q <= tr_retrain_q ? JB_INVALIDATE : JB_END;
            end
          end
        end
        JB_STORE_PREP: begin
          tr_job_q <= JB_STORE;
        end
        JB_STORE: begin
          tr_verified_q <= tr_meas_q;
          tr_job_q <= JB_END;
        end

        // WHOLE PENDING OFFSET
        JB_APPLY: begin
          tr_job_q <= JB_APPLY_WAIT;
        end
        JB_APPLY_WAIT: begin
          if (applied) begin
            tr_job_q <= tr_next_q;
          end
        end

        // RATIO SWITCH, WRITE-BACK AND SET LOAD
        JB_WRITE_BACK: begin
          tr_job_q <= JB_SET_READ;
        end
        JB_SET_READ: begin
          tr_job_q <= JB_SET_MOVE;
        end
        JB_SET_MOVE: begin
          if (!set_valid) begin
            tr_retrain_q <= 1'b1;
            tr_foreign_q <= 1'b1;
            tr_job_q <= JB_CHECK;
          end else begin
            tr_job_q <= JB_SET_CLAMP;
          end
        end
        JB_SET_CLAMP: begin
          tr_loaded_q <= 1'b1;
          tr_job_q <= JB_SETTLE;
        end
        // The load asks the predictor for the reference of ALIGN. The offset it leaves pending
        // is applied once that answer is in.
        JB_SETTLE: begin
          if (settled) begin
            tr_next_q <= JB_VERIFY_START;
            tr_job_q  <= JB_APPLY;
          end
        end

        // SHORT VERIFY OR MEASUREMENT
        // The zones come from the tracker's edge estimates, which show a firmware write a few
        // cycles after it.
        JB_MEASURE: begin
          tr_wait_q <= tr_wait_q + 1'b1;
          if (&tr_wait_q) begin
            tr_job_q <= JB_VERIFY_START;
          end
        end
        // A wake or switch of a CS without valid codes has nothing to verify and reports no
        // result, and neither does a firmware write whose codes have been trained or loaded
        // since. Codes without both references are measured instead of verified, but codes
        // with no eye width give the window no zones and are kept untracked as they are.
        JB_VERIFY_START: begin
          if (!dt_valid[tr_cs_q] || ((tr_kind_q == KIND_MEASURE) && (&cs_kref_ok)) ||
              (!(&cs_kref_ok) && !eye_known[tr_cs_q])) begin
            tr_ok_q <= 1'b1;
            tr_reason_q <= TR_OK;
            tr_report_q <= 1'b0;
            tr_job_q <= JB_END;
          end else if (!(&cs_kref_ok)) begin
            tr_meas_q <= 1'b1;
            tr_window_start_q <= 1'b1;
            tr_job_q <= JB_WINDOW;
          end else begin
            tr_vf_start_q <= 1'b1;
            tr_job_q <= JB_VERIFY;
          end
        end
        JB_VERIFY: begin
          if (vf_done) begin
            if (vf_pass) begin
              tr_ok_q <= 1'b1;
              tr_reason_q <= TR_OK;
              tr_verified_q <= 1'b1;
              tr_job_q <= JB_END;
            end else begin
              tr_retrain_q <= 1'b1;
              tr_job_q <= JB_CHECK;
            end
          end
        end

        // UNUSABLE CS
        // The retraining after a failed verify, or after a switch found no set, also failed.
        // The live codes are not valid for the ratio any more, and neither is a set loaded.
        JB_INVALIDATE: begin
          tr_invalidate_q <= 1'b1;
          tr_job_q <= (tr_kind_q == KIND_SWITCH) ? JB_INVAL_WAIT : JB_END;
        end
        // The clear reaches VALID a few cycles later, through the tracker. The commit lets go
        // of its hold when the switch ends, so the switch ends only once the decoder sees the
        // clear, or a firmware write of the CS's codes has replaced it.
        JB_INVAL_WAIT: begin
          if (!dt_valid[tr_cs_q] || rg_code_we[tr_cs_q]) begin
            tr_job_q <= JB_END;
          end
        end

        // END OF A JOB
        JB_END: begin
          tr_done_q <= tr_report_q && tr_ok_q;
          tr_fail_q <= tr_report_q && !tr_ok_q;
          tr_sw_done_q <= (tr_kind_q == KIND_SWITCH);
          if (tr_kind_q == KIND_WAKE) begin
            tr_vf_done_q[tr_cs_q] <= 1'b1;
          end
          tr_job_q <= JB_GAP;
        end
        // The requester drops its level one cycle after the done pulse
        JB_GAP: begin
          tr_job_q <= JB_IDLE;
        end
        default: tr_job_q <= JB_IDLE;
      endcase
    end
  end

  // OUTPUTS
  wire active = !idle && (tr_job_q != JB_GAP);

  assign tr_op_cs = tr_cs_q;
  assign tr_ck_force = active ? cs_onehot : {CS_PER_CH{1'b0}};
  assign tr_ck_ratio = {CS_PER_CH{tr_ratio_q && !sw_step1}};

  assign tr_hold = active;
  assign tr_lock = active;
  assign tr_block = cm_sw_req ? (cm_sw_cs ? 2'b10 : 2'b01) : {CS_PER_CH{1'b0}};
  assign tr_busy = tr_pend_q | meas_due | pm_vf_req | tr_block |
      (active ? cs_onehot : {CS_PER_CH{1'b0}});

  assign tr_ts_ridx = {tr_cs_q, tr_ratio_q};
  assign tr_ld_cs = tr_cs_q;
  assign tr_invalidate = tr_invalidate_q ? cs_onehot : {CS_PER_CH{1'b0}};

  assign tr_sw_done = tr_sw_done_q;
  assign tr_vf_done = tr_vf_done_q;
  assign tr_vf_fail = tr_retrain_q;
  assign tr_vf_bad = !tr_ok_q;

  assign tr_done = tr_done_q;
  assign tr_fail = tr_fail_q;
  assign tr_cs = tr_cs_q;
  assign tr_reason = tr_reason_q;
  assign tr_verified = tr_verified_q;
  // A switch that found no set trains plainly and reports neither path bit
  assign tr_retrained = tr_retrain_q && !tr_foreign_q;

endmodule
