// Training engine of one channel: request queue, full training, ratio switch and short verify.
module els_train (
    clk,
    rst_n,
    cfg_en,
    cfg_ck_div,
    rg_tr_start,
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
    pd_en,
    pd_last_code,
    dt_ref_busy,
    dt_ref_answer,
    dt_strobe,
    dt_deskew,
    dt_valid,
    dt_early,
    dt_late,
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
    tr_ld_early,
    tr_ld_late,
    tr_ld_align,
    tr_ld_drift_add,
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
    tr_res_timeout,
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
  localparam [4:0] JB_VERIFY_LOAD = 5'd14;
  localparam [4:0] JB_INVALIDATE = 5'd15;
  localparam [4:0] JB_END = 5'd16;
  localparam [4:0] JB_GAP = 5'd17;

  localparam integer KIND_W = 2;
  localparam [1:0] KIND_TRAIN = 2'd0;
  localparam [1:0] KIND_SWITCH = 2'd1;
  localparam [1:0] KIND_WAKE = 2'd2;

  // The tracker takes a load or an apply request through two flops, so its pending offset
  // and reference request show up a few cycles later. Every wait on them lasts at least
  // WAIT_MIN cycles and ends after WAIT_MAX cycles whatever the tracker shows.
  localparam integer WAIT_W = 6;
  localparam [WAIT_W-1:0] WAIT_MIN = 6'd4;
  localparam [WAIT_W-1:0] WAIT_MAX = 6'd63;
  localparam integer MOVE_W = DRIFT_W + 1;
  localparam integer WIDE_W = MOVE_W + 1;
  localparam [RXDLY_W-1:0] RXDLY_MAX = {RXDLY_W{1'b1}};
  localparam signed [MOVE_W-1:0] DRIFT_TOP = 10'sd255;
  localparam signed [MOVE_W-1:0] DRIFT_BOTTOM = -10'sd256;

  input wire clk;
  input wire rst_n;
  input wire [CS_PER_CH-1:0] cfg_en;
  input wire [CS_PER_CH-1:0] cfg_ck_div;

  // REQUESTS
  input wire [CS_PER_CH-1:0] rg_tr_start;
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
  input wire pd_en;
  input wire [TEMP_W-1:0] pd_last_code;
  input wire [CS_PER_CH-1:0] dt_ref_busy;  // reference request of the CS not yet answered
  input wire [CS_PER_CH-1:0] dt_ref_answer;

  // LIVE CODES FROM THE TRACKER
  input wire [CS_PER_CH*STROBE_W-1:0] dt_strobe;
  input wire [CS_PER_CH*DESKEW_BUS_W-1:0] dt_deskew;
  input wire [CS_PER_CH-1:0] dt_valid;
  input wire [CS_PER_CH*EYE_W-1:0] dt_early;
  input wire [CS_PER_CH*EYE_W-1:0] dt_late;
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
  output wire [EYE_W-1:0] tr_ld_early;
  output wire [EYE_W-1:0] tr_ld_late;
  output wire [TEMP_W-1:0] tr_ld_align;
  output wire [DRIFT_W-1:0] tr_ld_drift_add;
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
  input wire tr_res_timeout;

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
  reg [WAIT_W-1:0] tr_wait_q;
  reg tr_answer_q;
  reg tr_sw_start_q;
  reg tr_vf_start_q;
  reg [TEMP_W-1:0] tr_align_q;
  reg [TAPS_CK_W-1:0] tr_taps_ck_q;
  reg [EYE_W-1:0] tr_eye_early_q;
  reg [EYE_W-1:0] tr_eye_late_q;
  reg [EYE_W-1:0] tr_eye_centre_q;

  reg tr_ts_we_q;
  reg [1:0] tr_ts_idx_q;
  reg [TSET_W-1:0] tr_ts_wdata_q;
  reg tr_ld_valid_q;
  reg [STROBE_W-1:0] tr_ld_strobe_q;
  reg [DESKEW_BUS_W-1:0] tr_ld_deskew_q;
  reg [EYE_W-1:0] tr_ld_early_q;
  reg [EYE_W-1:0] tr_ld_late_q;
  reg [TEMP_W-1:0] tr_ld_align_q;
  reg signed [DRIFT_W-1:0] tr_ld_drift_add_q;
  reg tr_apply_q;
  reg tr_invalidate_q;

  // stored set being loaded
  reg [TSET_W-1:0] tr_set_q;
  reg signed [MOVE_W-1:0] tr_move_q;
  reg signed [WIDE_W-1:0] tr_set_strobe_q;
  reg signed [WIDE_W-1:0] tr_set_early_q;
  reg signed [WIDE_W-1:0] tr_set_late_q;

  // SELECTED CS
  wire [STROBE_W-1:0] cs_strobe = dt_strobe[tr_cs_q*STROBE_W+:STROBE_W];
  wire [DESKEW_BUS_W-1:0] cs_deskew = dt_deskew[tr_cs_q*DESKEW_BUS_W+:DESKEW_BUS_W];
  wire [EYE_W-1:0] cs_early = dt_early[tr_cs_q*EYE_W+:EYE_W];
  wire [EYE_W-1:0] cs_late = dt_late[tr_cs_q*EYE_W+:EYE_W];
  wire [TEMP_W-1:0] cs_align = dt_align[tr_cs_q*TEMP_W+:TEMP_W];
  wire [DRIFT_W-1:0] cs_drift = dt_drift[tr_cs_q*DRIFT_W+:DRIFT_W];
  wire cs_settled = (dt_pending[tr_cs_q*PRED_W+:PRED_W] == {PRED_W{1'b0}}) && !dt_ref_busy[tr_cs_q];

  // SWEEP AND VERIFY ENGINES
  wire sw_step1;
  wire sw_ck_done;
  wire sw_rd_valid;
  wire [STROBE_W-1:0] sw_rd_strobe;
  wire [DESKEW_BUS_W-1:0] sw_rd_deskew;
  wire [CMP_SHIFT_W-1:0] sw_rd_shift;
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

  wire vf_rd_valid;
  wire [STROBE_W-1:0] vf_rd_strobe;
  wire vf_done;
  wire vf_pass;
  wire vf_moved;
  wire [DRIFT_W-1:0] vf_shift;
  wire [STROBE_W-1:0] vf_new_strobe;
  wire [EYE_W-1:0] vf_new_early;
  wire [EYE_W-1:0] vf_new_late;

  wire verifying = (tr_job_q == JB_VERIFY);

  els_train_sweep u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .sw_start      (tr_sw_start_q),
      .sw_step1      (sw_step1),
      .sw_ck_done    (sw_ck_done),
      .sw_rd_valid   (sw_rd_valid),
      .sw_rd_ready   (tr_op_ready && !verifying),
      .sw_rd_strobe  (sw_rd_strobe),
      .sw_rd_deskew  (sw_rd_deskew),
      .sw_rd_shift   (sw_rd_shift),
      .tr_res_valid  (tr_res_valid && !verifying),
      .tr_res_fail   (tr_res_fail),
      .tr_res_timeout(tr_res_timeout),
      .sw_done       (sw_done),
      .sw_ok         (sw_ok),
      .sw_reason     (sw_reason),
      .sw_strobe     (sw_strobe),
      .sw_deskew     (sw_deskew),
      .sw_early      (sw_early),
      .sw_late       (sw_late),
      .sw_com_early  (sw_com_early),
      .sw_com_late   (sw_com_late),
      .sw_taps_ck    (sw_taps_ck)
  );

  els_train_verify u_verify (
      .clk           (clk),
      .rst_n         (rst_n),
      .vf_start      (tr_vf_start_q),
      .vf_strobe     (cs_strobe),
      .vf_early      (cs_early),
      .vf_late       (cs_late),
      .vf_rd_valid   (vf_rd_valid),
      .vf_rd_ready   (tr_op_ready && verifying),
      .vf_rd_strobe  (vf_rd_strobe),
      .tr_res_valid  (tr_res_valid && verifying),
      .tr_res_fail   (tr_res_fail),
      .tr_res_timeout(tr_res_timeout),
      .vf_done       (vf_done),
      .vf_pass       (vf_pass),
      .vf_moved      (vf_moved),
      .vf_shift      (vf_shift),
      .vf_new_strobe (vf_new_strobe),
      .vf_new_early  (vf_new_early),
      .vf_new_late   (vf_new_late)
  );

  // REQUEST PICK
  // Wake verifies go first, then a ratio switch, then queued trainings in CS order. A queued
  // training of an enabled CS waits while the CS is asleep or a sleep cycle holds the channel,
  // and one of a disabled CS is taken at once to end with NOT_READY.
  wire [CS_PER_CH-1:0] pend_ready = tr_pend_q & (~cfg_en | (~pm_block & {CS_PER_CH{!pm_hold}}));
  wire pick_vf = |pm_vf_req;
  wire pick_sw = !pick_vf && cm_sw_req;
  wire pick_tr = !pick_vf && !cm_sw_req && (|pend_ready);
  wire vf_cs = !pm_vf_req[0];
  wire tr_pick_cs = !pend_ready[0];
  wire idle = (tr_job_q == JB_IDLE);

  // STORED SET FIELDS
  wire [STROBE_W-1:0] set_strobe = tr_set_q[TS_STROBE_LSB+:STROBE_W];
  wire [DESKEW_BUS_W-1:0] set_deskew = tr_set_q[TS_DESKEW_LSB+:DESKEW_BUS_W];
  wire [EYE_W-1:0] set_early = tr_set_q[TS_EARLY_LSB+:EYE_W];
  wire [EYE_W-1:0] set_late = tr_set_q[TS_LATE_LSB+:EYE_W];
  wire [TEMP_W-1:0] set_align = tr_set_q[TS_ALIGN_LSB+:TEMP_W];
  wire set_valid = tr_set_q[TS_VALID];

  // DRIFT TERM AFTER A TRAINING LOAD
  // The tracker adds the strobe move of a training into R, so the stored set takes R after
  // that move and a later load of the set does not count it twice.
  wire signed [MOVE_W-1:0] drift_sum = $signed(
      {cs_drift[DRIFT_W-1], cs_drift}
  ) + $signed(
      {tr_ld_drift_add_q[DRIFT_W-1], tr_ld_drift_add_q}
  );
  wire [DRIFT_W-1:0] drift_new = (drift_sum > DRIFT_TOP) ? DRIFT_TOP[DRIFT_W-1:0] :
      (drift_sum < DRIFT_BOTTOM) ? DRIFT_BOTTOM[DRIFT_W-1:0] : drift_sum[DRIFT_W-1:0];
  wire signed [DRIFT_W-1:0] strobe_move = $signed({1'b0, sw_strobe}) - $signed({1'b0, cs_strobe});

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

  function automatic [TSET_W-1:0] set_record;
    input valid;
    input [DRIFT_W-1:0] drift;
    input [TEMP_W-1:0] align;
    input [EYE_W-1:0] late;
    input [EYE_W-1:0] early;
    input [DESKEW_BUS_W-1:0] deskew;
    input [STROBE_W-1:0] strobe;
    begin
      set_record = {valid, drift, align, late, early, deskew, strobe};
    end
  endfunction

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
      tr_wait_q <= {WAIT_W{1'b0}};
      tr_answer_q <= 1'b0;
      tr_sw_start_q <= 1'b0;
      tr_vf_start_q <= 1'b0;
      tr_align_q <= {TEMP_W{1'b0}};
      tr_taps_ck_q <= {TAPS_CK_W{1'b0}};
      tr_eye_early_q <= {EYE_W{1'b0}};
      tr_eye_late_q <= {EYE_W{1'b0}};
      tr_eye_centre_q <= {EYE_W{1'b0}};
      tr_ts_we_q <= 1'b0;
      tr_ts_idx_q <= 2'd0;
      tr_ts_wdata_q <= {TSET_W{1'b0}};
      tr_ld_valid_q <= 1'b0;
      tr_ld_strobe_q <= {STROBE_W{1'b0}};
      tr_ld_deskew_q <= {DQ_BITS{DESKEW_HOME}};
      tr_ld_early_q <= {EYE_W{1'b0}};
      tr_ld_late_q <= {EYE_W{1'b0}};
      tr_ld_align_q <= {TEMP_W{1'b0}};
      tr_ld_drift_add_q <= {DRIFT_W{1'b0}};
      tr_apply_q <= 1'b0;
      tr_invalidate_q <= 1'b0;
      tr_set_q <= {TSET_W{1'b0}};
      tr_move_q <= {MOVE_W{1'b0}};
      tr_set_strobe_q <= {WIDE_W{1'b0}};
      tr_set_early_q <= {WIDE_W{1'b0}};
      tr_set_late_q <= {WIDE_W{1'b0}};
    end else begin
      tr_done_q <= 1'b0;
      tr_fail_q <= 1'b0;
      tr_sw_done_q <= 1'b0;
      tr_vf_done_q <= {CS_PER_CH{1'b0}};
      tr_sw_start_q <= 1'b0;
      tr_vf_start_q <= 1'b0;
      tr_ts_we_q <= 1'b0;
      tr_ld_valid_q <= 1'b0;
      tr_apply_q <= 1'b0;
      tr_invalidate_q <= 1'b0;
      tr_pend_q <= tr_pend_q | rg_tr_start | dt_retrain_req;

      // Step 3 starts on the cycle step 1 ends, and its sensor code becomes ALIGN
      if (sw_ck_done) begin
        tr_align_q <= pd_last_code;
      end

      case (tr_job_q)
        JB_IDLE: begin
          tr_retrain_q  <= 1'b0;
          tr_foreign_q  <= 1'b0;
          tr_loaded_q   <= 1'b0;
          tr_report_q   <= 1'b1;
          tr_verified_q <= 1'b0;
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
          end
        end

        // FULL TRAINING
        JB_CHECK: begin
          tr_pend_q[tr_cs_q] <= 1'b0;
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
              tr_job_q <= JB_STORE_PREP;
            end else begin
              tr_job_q <= tr_retrain_q ? JB_INVALIDATE : JB_END;
            end
          end
        end
        JB_STORE_PREP: begin
          if (dt_valid[tr_cs_q] && !tr_foreign_q) begin
            tr_ld_drift_add_q <= strobe_move;
          end else begin
            tr_ld_drift_add_q <= {DRIFT_W{1'b0}};
          end
          tr_job_q <= JB_STORE;
        end
        JB_STORE: begin
          tr_ts_we_q <= 1'b1;
          tr_ts_idx_q <= {tr_cs_q, tr_ratio_q};
          tr_ts_wdata_q <= set_record(
              1'b1, drift_new, tr_align_q, sw_late, sw_early, sw_deskew, sw_strobe
          );
          tr_ld_valid_q <= 1'b1;
          tr_ld_strobe_q <= sw_strobe;
          tr_ld_deskew_q <= sw_deskew;
          tr_ld_early_q <= sw_early;
          tr_ld_late_q <= sw_late;
          tr_ld_align_q <= tr_align_q;
          tr_taps_ck_q <= sw_taps_ck;
          tr_eye_early_q <= sw_com_early;
          tr_eye_late_q <= sw_com_late;
          tr_eye_centre_q <= sw_strobe;
          tr_job_q <= JB_END;
        end

        // WHOLE PENDING OFFSET
        JB_APPLY: begin
          tr_apply_q <= 1'b1;
          tr_wait_q  <= {WAIT_W{1'b0}};
          tr_job_q   <= JB_APPLY_WAIT;
        end
        JB_APPLY_WAIT: begin
          tr_wait_q <= tr_wait_q + 1'b1;
          if (((tr_wait_q >= WAIT_MIN) && cs_settled) || (tr_wait_q == WAIT_MAX)) begin
            tr_job_q <= tr_next_q;
          end
        end

        // RATIO SWITCH, WRITE-BACK AND SET LOAD
        JB_WRITE_BACK: begin
          tr_ts_we_q <= 1'b1;
          tr_ts_idx_q <= {tr_cs_q, tr_old_ratio_q};
          tr_ts_wdata_q <= set_record(
              dt_valid[tr_cs_q], cs_drift, pd_last_code, cs_late, cs_early, cs_deskew, cs_strobe
          );
          tr_job_q <= JB_SET_READ;
        end
        JB_SET_READ: begin
          tr_set_q <= ts_rdata;
          tr_move_q <= $signed(
              {cs_drift[DRIFT_W-1], cs_drift}
          ) - $signed(
              {ts_rdata[TS_DRIFT_LSB+DRIFT_W-1], ts_rdata[TS_DRIFT_LSB+:DRIFT_W]}
          );
          tr_job_q <= JB_SET_MOVE;
        end
        JB_SET_MOVE: begin
          tr_set_strobe_q <= $signed({3'b000, set_strobe}) + tr_move_q;
          tr_set_early_q  <= $signed({3'b000, set_early}) + tr_move_q;
          tr_set_late_q   <= $signed({3'b000, set_late}) + tr_move_q;
          if (!set_valid) begin
            tr_retrain_q <= 1'b1;
            tr_foreign_q <= 1'b1;
            tr_job_q <= JB_CHECK;
          end else begin
            tr_job_q <= JB_SET_CLAMP;
          end
        end
        JB_SET_CLAMP: begin
          tr_ld_valid_q <= 1'b1;
          tr_ld_strobe_q <= clamp(tr_set_strobe_q);
          tr_ld_deskew_q <= set_deskew;
          tr_ld_early_q <= clamp(tr_set_early_q);
          tr_ld_late_q <= clamp(tr_set_late_q);
          tr_ld_align_q <= set_align;
          tr_ld_drift_add_q <= {DRIFT_W{1'b0}};
          tr_loaded_q <= 1'b1;
          tr_wait_q <= {WAIT_W{1'b0}};
          tr_answer_q <= 1'b0;
          tr_job_q <= JB_SETTLE;
        end
        // The load asks the predictor for the reference of ALIGN. The offset it leaves pending
        // is applied once that answer is in.
        JB_SETTLE: begin
          tr_wait_q <= tr_wait_q + 1'b1;
          if (dt_ref_answer[tr_cs_q]) begin
            tr_answer_q <= 1'b1;
          end
          if (((tr_wait_q >= WAIT_MIN) && !dt_ref_busy[tr_cs_q] && (tr_answer_q || !pd_en)) ||
              (tr_wait_q == WAIT_MAX)) begin
            tr_next_q <= JB_VERIFY_START;
            tr_job_q  <= JB_APPLY;
          end
        end

        // SHORT VERIFY
        // A wake of a CS without valid codes has nothing to verify and reports no result.
        JB_VERIFY_START: begin
          if (!dt_valid[tr_cs_q]) begin
            tr_ok_q <= 1'b1;
            tr_reason_q <= TR_OK;
            tr_report_q <= (tr_kind_q != KIND_WAKE);
            tr_job_q <= JB_END;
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
              tr_job_q <= vf_moved ? JB_VERIFY_LOAD : JB_END;
            end else begin
              tr_retrain_q <= 1'b1;
              tr_job_q <= JB_CHECK;
            end
          end
        end
        JB_VERIFY_LOAD: begin
          tr_ld_valid_q <= 1'b1;
          tr_ld_strobe_q <= vf_new_strobe;
          tr_ld_deskew_q <= cs_deskew;
          tr_ld_early_q <= vf_new_early;
          tr_ld_late_q <= vf_new_late;
          tr_ld_align_q <= cs_align;
          tr_ld_drift_add_q <= vf_shift;
          tr_job_q <= JB_END;
        end

        // UNUSABLE CS
        // The retraining after a failed verify, or after a switch found no set, also failed.
        // The live codes are not valid for the ratio any more, and neither is a set loaded.
        JB_INVALIDATE: begin
          tr_invalidate_q <= 1'b1;
          tr_ts_we_q <= tr_loaded_q;
          tr_ts_idx_q <= {tr_cs_q, tr_ratio_q};
          tr_ts_wdata_q <= {1'b0, tr_set_q[TSET_W-2:0]};
          tr_job_q <= JB_END;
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

  // ROUND TRIP
  // Measured on every training read from its first CA period to its first returned word.
  localparam [1:0] RT_IDLE = 2'd0;
  localparam [1:0] RT_ARM = 2'd1;
  localparam [1:0] RT_COUNT = 2'd2;

  reg [1:0] tr_rt_state_q;
  reg [RXDLY_W-1:0] tr_rt_count_q;
  reg [RXDLY_W-1:0] tr_rxdly_q;
  reg tr_rt_have_q;
  reg tr_rxdly_we_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_rt_state_q <= RT_IDLE;
      tr_rt_count_q <= {RXDLY_W{1'b0}};
      tr_rxdly_q <= {RXDLY_W{1'b0}};
      tr_rt_have_q <= 1'b0;
      tr_rxdly_we_q <= 1'b0;
    end else begin
      tr_rxdly_we_q <= sw_ck_done && tr_rt_have_q;
      if (tr_sw_start_q) begin
        tr_rt_have_q <= 1'b0;
      end
      case (tr_rt_state_q)
        RT_IDLE: begin
          if (sq_pat_start && (tr_job_q == JB_TRAIN)) begin
            tr_rt_state_q <= RT_ARM;
          end
        end
        RT_ARM: begin
          if (phy_ck_en) begin
            tr_rt_count_q <= {{(RXDLY_W - 1) {1'b0}}, 1'b1};
            tr_rt_state_q <= RT_COUNT;
          end
        end
        RT_COUNT: begin
          if (phy_rx_valid) begin
            tr_rxdly_q <= tr_rt_count_q;
            tr_rt_have_q <= 1'b1;
            tr_rt_state_q <= RT_IDLE;
          end else if (tr_rt_count_q != RXDLY_MAX) begin
            tr_rt_count_q <= tr_rt_count_q + 1'b1;
          end
        end
        default: tr_rt_state_q <= RT_IDLE;
      endcase
    end
  end

  // OUTPUTS
  wire active = !idle && (tr_job_q != JB_GAP);
  wire [CS_PER_CH-1:0] cs_onehot = tr_cs_q ? 2'b10 : 2'b01;

  assign tr_op_valid = verifying ? vf_rd_valid : (sw_rd_valid && (tr_job_q == JB_TRAIN));
  assign tr_op_cs = tr_cs_q;
  assign tr_op_short = verifying;
  assign tr_op_strobe = verifying ? vf_rd_strobe : sw_rd_strobe;
  assign tr_op_deskew = verifying ? cs_deskew : sw_rd_deskew;
  assign tr_cmp_shift = verifying ? CMP_SHIFT_NONE : sw_rd_shift;
  assign tr_ck_force = active ? cs_onehot : {CS_PER_CH{1'b0}};
  assign tr_ck_ratio = {CS_PER_CH{tr_ratio_q && !sw_step1}};

  assign tr_hold = active;
  assign tr_lock = active;
  assign tr_block = cm_sw_req ? (cm_sw_cs ? 2'b10 : 2'b01) : {CS_PER_CH{1'b0}};
  assign tr_busy = tr_pend_q | pm_vf_req | (cm_sw_req ? (cm_sw_cs ? 2'b10 : 2'b01) : 2'b00) |
      (active ? cs_onehot : {CS_PER_CH{1'b0}});

  assign tr_ts_we = tr_ts_we_q;
  assign tr_ts_idx = tr_ts_idx_q;
  assign tr_ts_wdata = tr_ts_wdata_q;
  assign tr_ts_ridx = {tr_cs_q, tr_ratio_q};

  assign tr_ld_valid = tr_ld_valid_q;
  assign tr_ld_cs = tr_cs_q;
  assign tr_ld_strobe = tr_ld_strobe_q;
  assign tr_ld_deskew = tr_ld_deskew_q;
  assign tr_ld_early = tr_ld_early_q;
  assign tr_ld_late = tr_ld_late_q;
  assign tr_ld_align = tr_ld_align_q;
  assign tr_ld_drift_add = tr_ld_drift_add_q;
  assign tr_apply = tr_apply_q ? cs_onehot : {CS_PER_CH{1'b0}};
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
  assign tr_retrained = tr_retrain_q;
  assign tr_taps_ck = tr_taps_ck_q;
  assign tr_early = tr_eye_early_q;
  assign tr_late = tr_eye_late_q;
  assign tr_centre = tr_eye_centre_q;
  assign tr_rxdly_we = tr_rxdly_we_q;
  assign tr_rxdly = tr_rxdly_q;

endmodule
