// Drift tracker of one channel, which runs the probes and reference requests of its chip selects.
module els_trk (
    clk,
    rst_n,
    ch_id,
    cfg_en,
    cfg_trk_en,
    cfg_trk_auto,
    cfg_trk_period,
    cfg_trk_starve,
    cfg_trk_acq_starve,
    cfg_trk_sleep_cap,
    cfg_trk_min_eye,
    cfg_trk_acq_shift,
    cfg_trk_pos_shift,
    cfg_trk_rate_shift,
    cfg_trk_width_shift,
    cfg_trk_acq_len,
    cfg_trk_acq_pos_shift,
    cfg_trk_acq_thresh,
    cfg_trk_acq_run,
    cfg_trk_acq_settle,
    pd_en,
    pd_valid,
    pd_src,
    pd_ch,
    pd_tag,
    pd_code,
    pd_value,
    pd_reload,
    pd_last_code,
    dt_pd_req,
    dt_pd_tag,
    dt_pd_code,
    pd_req_ready,
    rg_code_we,
    rg_code_strobe,
    rg_code_deskew,
    rg_code_valid,
    tr_ld_valid,
    tr_ld_cs,
    tr_ld_shift,
    tr_ld_strobe,
    tr_ld_deskew,
    tr_ld_align,
    tr_ld_drift_add,
    tr_ld_frac,
    tr_ld_width,
    tr_ld_kref_e,
    tr_ld_kref_l,
    tr_ld_kref_ok,
    tr_ld_move,
    pm_block,
    pm_apply,
    ch_idle_slot,
    ch_boundary,
    dt_op_valid,
    dt_op_ready,
    dt_op_cs,
    dt_op_strobe,
    dt_op_deskew,
    dt_res_valid,
    dt_res_pass,
    dt_res_bad,
    dt_strobe,
    dt_deskew,
    dt_valid,
    dt_tracked,
    dt_early,
    dt_late,
    dt_probe_code_e,
    dt_probe_code_l,
    dt_early_fx,
    dt_late_fx,
    dt_kref_e,
    dt_kref_l,
    dt_kref_ok,
    dt_offset,
    dt_acq,
    dt_frac,
    dt_width,
    dt_rate,
    dt_align,
    dt_pending,
    dt_applied,
    dt_moving,
    dt_drift,
    dt_probes,
    dt_fails,
    dt_starved,
    dt_err,
    dt_retrain_req
);

  `include "els_defs.vh"

  localparam integer OFFSET_W = 16;  // C - S in 1/256 tap

  input wire clk;
  input wire rst_n;
  input wire ch_id;

  // CONFIGURATION
  input wire [CS_PER_CH-1:0] cfg_en;
  input wire [CS_PER_CH-1:0] cfg_trk_en;
  input wire [CS_PER_CH-1:0] cfg_trk_auto;
  input wire [CS_PER_CH*TRK_PERIOD_W-1:0] cfg_trk_period;
  input wire [CS_PER_CH*TRK_STARVE_W-1:0] cfg_trk_starve;
  input wire [CS_PER_CH*TRK_ACQ_STARVE_W-1:0] cfg_trk_acq_starve;
  input wire [CS_PER_CH*TRK_SLEEP_CAP_W-1:0] cfg_trk_sleep_cap;
  input wire [CS_PER_CH*EYE_W-1:0] cfg_trk_min_eye;
  input wire [CS_PER_CH*TRK_ACQ_SHIFT_W-1:0] cfg_trk_acq_shift;
  input wire [CS_PER_CH*TRK_POS_SHIFT_W-1:0] cfg_trk_pos_shift;
  input wire [CS_PER_CH*TRK_RATE_SHIFT_W-1:0] cfg_trk_rate_shift;
  input wire [CS_PER_CH*TRK_WIDTH_SHIFT_W-1:0] cfg_trk_width_shift;
  input wire [CS_PER_CH*TRK_ACQ_LEN_W-1:0] cfg_trk_acq_len;
  input wire [CS_PER_CH*TRK_POS_SHIFT_W-1:0] cfg_trk_acq_pos_shift;
  input wire [CS_PER_CH*TRK_ACQ_THRESH_W-1:0] cfg_trk_acq_thresh;
  input wire [CS_PER_CH*TRK_ACQ_RUN_W-1:0] cfg_trk_acq_run;
  input wire [CS_PER_CH*TRK_ACQ_SETTLE_W-1:0] cfg_trk_acq_settle;
  input wire [FRAC_W-1:0] tr_ld_frac;
  input wire [TRK_WIDTH_W-1:0] tr_ld_width;
  input wire [KREF_W-1:0] tr_ld_kref_e;
  input wire [KREF_W-1:0] tr_ld_kref_l;
  input wire tr_ld_kref_ok;
  input wire [EDGE_FX_W-1:0] tr_ld_move;  // verify move, signed taps

  // PREDICTOR
  input wire pd_en;
  input wire pd_valid;
  input wire pd_src;
  input wire pd_ch;
  input wire pd_tag;
  input wire [TEMP_W-1:0] pd_code;
  input wire [PRED_W-1:0] pd_value;
  input wire pd_reload;
  input wire [TEMP_W-1:0] pd_last_code;
  output wire dt_pd_req;
  output wire dt_pd_tag;
  output wire [TEMP_W-1:0] dt_pd_code;
  input wire pd_req_ready;

  // CODE LOADS
  input wire [CS_PER_CH-1:0] rg_code_we;
  input wire [STROBE_W-1:0] rg_code_strobe;
  input wire [DESKEW_BUS_W-1:0] rg_code_deskew;
  input wire rg_code_valid;
  input wire tr_ld_valid;
  input wire tr_ld_cs;
  input wire tr_ld_shift;  // verify move: F and the apply only
  input wire [STROBE_W-1:0] tr_ld_strobe;
  input wire [DESKEW_BUS_W-1:0] tr_ld_deskew;
  input wire [TEMP_W-1:0] tr_ld_align;
  input wire [DRIFT_W-1:0] tr_ld_drift_add;  // signed taps counted into R, 0 for a plain load

  // POWER MANAGER
  input wire [CS_PER_CH-1:0] pm_block;
  input wire [CS_PER_CH-1:0] pm_apply;

  // CHANNEL ACTIVITY
  input wire ch_idle_slot;
  input wire ch_boundary;

  // PROBE OP
  output wire dt_op_valid;
  input wire dt_op_ready;
  output wire dt_op_cs;
  output wire [STROBE_W-1:0] dt_op_strobe;
  output wire [DESKEW_BUS_W-1:0] dt_op_deskew;
  input wire dt_res_valid;
  input wire [DQ_BITS*PASS_CNT_W-1:0] dt_res_pass;
  input wire dt_res_bad;  // cut or timed out, no reading

  // PER-CS STATE
  output wire [CS_PER_CH*STROBE_W-1:0] dt_strobe;
  output wire [CS_PER_CH*DESKEW_BUS_W-1:0] dt_deskew;
  output wire [CS_PER_CH-1:0] dt_valid;
  output wire [CS_PER_CH-1:0] dt_tracked;
  output wire [CS_PER_CH*EYE_W-1:0] dt_early;
  output wire [CS_PER_CH*EYE_W-1:0] dt_late;
  output wire [CS_PER_CH*STROBE_W-1:0] dt_probe_code_e;  // probe strobe Q of each side
  output wire [CS_PER_CH*STROBE_W-1:0] dt_probe_code_l;
  output wire [CS_PER_CH*EDGE_FX_W-1:0] dt_early_fx;
  output wire [CS_PER_CH*EDGE_FX_W-1:0] dt_late_fx;
  output wire [CS_PER_CH*EDGE_FX_W-1:0] dt_kref_e;
  output wire [CS_PER_CH*EDGE_FX_W-1:0] dt_kref_l;
  output wire [CS_PER_CH*2-1:0] dt_kref_ok;
  output wire [CS_PER_CH*OFFSET_W-1:0] dt_offset;  // C - S, signed, saturated
  output wire [CS_PER_CH-1:0] dt_acq;
  output wire [CS_PER_CH*FRAC_W-1:0] dt_frac;
  output wire [CS_PER_CH*TRK_WIDTH_W-1:0] dt_width;
  output wire [CS_PER_CH*TRK_RATE_W-1:0] dt_rate;
  output wire [CS_PER_CH*TEMP_W-1:0] dt_align;
  output wire [CS_PER_CH*PRED_W-1:0] dt_pending;
  output wire [CS_PER_CH-1:0] dt_applied;
  output wire [CS_PER_CH-1:0] dt_moving;  // codes of the CS change at a later edge
  output wire [CS_PER_CH*DRIFT_W-1:0] dt_drift;
  output wire [CS_PER_CH*TRK_CNT_W-1:0] dt_probes;
  output wire [CS_PER_CH*TRK_CNT_W-1:0] dt_fails;
  output wire [CS_PER_CH*TRK_CNT_W-1:0] dt_starved;
  output wire [CS_PER_CH-1:0] dt_err;
  output wire [CS_PER_CH-1:0] dt_retrain_req;

  wire [CS_PER_CH-1:0] dt_cs_due;
  wire [CS_PER_CH-1:0] dt_cs_starved;
  wire [CS_PER_CH-1:0] dt_cs_side;
  wire [CS_PER_CH-1:0] dt_cs_need_ref;
  wire [CS_PER_CH-1:0] dt_cs_busy;
  wire [CS_PER_CH-1:0] dt_cs_run;

  // LOAD PORTS
  // Loads and firmware writes are registered first, so their decode does
  // not share a cycle with the wide code updates behind it.
  reg [CS_PER_CH-1:0] dt_ld_cs_q;  // load of each CS, decoded ahead to keep it off the offset adders
  reg [CS_PER_CH-1:0] dt_ld_shift_q;  // per CS, which splits the fanout into each loop offset
  reg [STROBE_W-1:0] dt_ld_strobe_q;
  reg [DESKEW_BUS_W-1:0] dt_ld_deskew_q;
  reg [TEMP_W-1:0] dt_ld_align_q;
  reg [DRIFT_W-1:0] dt_ld_drift_add_q;
  reg [FRAC_W-1:0] dt_ld_frac_q;
  reg [TRK_WIDTH_W-1:0] dt_ld_width_q;
  reg [KREF_W-1:0] dt_ld_kref_e_q;
  reg [KREF_W-1:0] dt_ld_kref_l_q;
  reg dt_ld_kref_ok_q;
  reg [EDGE_FX_W-1:0] dt_ld_move_q;
  reg [CS_PER_CH-1:0] dt_fw_we_q;
  reg [STROBE_W-1:0] dt_fw_strobe_q;
  reg [DESKEW_BUS_W-1:0] dt_fw_deskew_q;
  reg dt_fw_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_ld_cs_q <= {CS_PER_CH{1'b0}};
      dt_ld_shift_q <= {CS_PER_CH{1'b0}};
      dt_ld_strobe_q <= {STROBE_W{1'b0}};
      dt_ld_deskew_q <= {DESKEW_BUS_W{1'b0}};
      dt_ld_align_q <= {TEMP_W{1'b0}};
      dt_ld_drift_add_q <= {DRIFT_W{1'b0}};
      dt_ld_frac_q <= {FRAC_W{1'b0}};
      dt_ld_width_q <= {TRK_WIDTH_W{1'b0}};
      dt_ld_kref_e_q <= {KREF_W{1'b0}};
      dt_ld_kref_l_q <= {KREF_W{1'b0}};
      dt_ld_kref_ok_q <= 1'b0;
      dt_ld_move_q <= {EDGE_FX_W{1'b0}};
      dt_fw_we_q <= {CS_PER_CH{1'b0}};
      dt_fw_strobe_q <= {STROBE_W{1'b0}};
      dt_fw_deskew_q <= {DESKEW_BUS_W{1'b0}};
      dt_fw_valid_q <= 1'b0;
    end else begin
      dt_ld_cs_q <= {tr_ld_valid & tr_ld_cs, tr_ld_valid & ~tr_ld_cs};
      dt_fw_we_q <= rg_code_we;
      if (tr_ld_valid) begin
        dt_ld_shift_q <= {tr_ld_shift & tr_ld_cs, tr_ld_shift & ~tr_ld_cs};
        dt_ld_strobe_q <= tr_ld_strobe;
        dt_ld_deskew_q <= tr_ld_deskew;
        dt_ld_align_q <= tr_ld_align;
        dt_ld_drift_add_q <= tr_ld_drift_add;
        dt_ld_frac_q <= tr_ld_frac;
        dt_ld_width_q <= tr_ld_width;
        dt_ld_kref_e_q <= tr_ld_kref_e;
        dt_ld_kref_l_q <= tr_ld_kref_l;
        dt_ld_kref_ok_q <= tr_ld_kref_ok;
        dt_ld_move_q <= tr_ld_move;
      end
      if (|rg_code_we) begin
        dt_fw_strobe_q <= rg_code_strobe;
        dt_fw_deskew_q <= rg_code_deskew;
        dt_fw_valid_q  <= rg_code_valid;
      end
    end
  end

  // LATEST PREDICTION
  reg dt_pred_valid_q;
  reg [PRED_W-1:0] dt_pred_value_q;
  reg [TEMP_W-1:0] dt_pred_code_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_pred_valid_q <= 1'b0;
      dt_pred_value_q <= {PRED_W{1'b0}};
      dt_pred_code_q  <= {TEMP_W{1'b0}};
    end else if (!pd_en) begin
      dt_pred_valid_q <= 1'b0;
    end else if (pd_valid && !pd_src) begin
      dt_pred_valid_q <= 1'b1;
      dt_pred_value_q <= pd_value;
      dt_pred_code_q  <= pd_code;
    end
  end

  // REFERENCE REQUESTS
  // The code is read from the selected CS while the request waits, so a load
  // in that time is carried by the same request.
  reg dt_req_q;
  reg dt_req_tag_q;
  reg dt_req_last_q;  // CS granted last, the other one goes first
  wire dt_req_pick = dt_cs_need_ref[1] & (~dt_cs_need_ref[0] | ~dt_req_last_q);
  wire dt_req_grant = dt_req_q & pd_req_ready & pd_en;
  wire [CS_PER_CH-1:0] dt_ref_grant = {dt_req_grant & dt_req_tag_q, dt_req_grant & ~dt_req_tag_q};
  wire dt_answer = pd_valid & pd_src & (pd_ch == ch_id) & pd_en;
  wire [CS_PER_CH-1:0] dt_ref_answer = {dt_answer & pd_tag, dt_answer & ~pd_tag};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_req_q <= 1'b0;
      dt_req_tag_q <= 1'b0;
      dt_req_last_q <= 1'b1;
    end else if (!pd_en || dt_req_grant) begin
      dt_req_q <= 1'b0;
      if (dt_req_grant) begin
        dt_req_last_q <= dt_req_tag_q;
      end
    end else if (!dt_req_q && (|dt_cs_need_ref)) begin
      dt_req_q <= 1'b1;
      dt_req_tag_q <= dt_req_pick;
    end
  end

  // PROBE SELECTION
  // A due probe goes out in an idle slot, or at once when it has starved, in
  // which case the arbiter places it at the next burst boundary. A probe whose
  // CS is blocked, or stops tracking, before the arbiter takes it is
  // withdrawn, and the CS waits for its next due point.
  reg dt_op_valid_q;
  reg dt_op_cs_q;
  reg dt_op_side_q;
  reg dt_op_starved_q;
  reg [STROBE_W-1:0] dt_op_strobe_q;
  reg [DESKEW_BUS_W-1:0] dt_op_deskew_q;
  reg [DQ_BITS-1:0] dt_op_use_q;
  reg dt_res_wait_q;
  reg dt_res_stale_q;
  reg dt_probe_last_q;
  wire [CS_PER_CH-1:0] dt_ready_cs = dt_cs_due & ~dt_cs_busy &
      (dt_cs_starved | {CS_PER_CH{ch_idle_slot}});
  wire dt_probe_free = ~dt_op_valid_q & ~dt_res_wait_q;
  wire dt_probe_pick = dt_ready_cs[1] & (~dt_ready_cs[0] | ~dt_probe_last_q);
  wire dt_take = dt_probe_free & (|dt_ready_cs);
  wire [CS_PER_CH-1:0] dt_probe_take = {dt_take & dt_probe_pick, dt_take & ~dt_probe_pick};
  wire dt_issue = dt_op_valid_q & dt_op_ready;
  wire dt_withdraw = dt_op_valid_q & ~dt_op_ready & (pm_block[dt_op_cs_q] | ~dt_cs_run[dt_op_cs_q]);
  wire [CS_PER_CH-1:0] dt_probe_issue = {dt_issue & dt_op_cs_q, dt_issue & ~dt_op_cs_q};
  wire dt_result = dt_res_valid & dt_res_wait_q;
  wire [CS_PER_CH-1:0] dt_reload_cs = dt_ld_cs_q | dt_fw_we_q;
  wire dt_probe_reloaded = dt_reload_cs[dt_op_cs_q] & (dt_op_valid_q | dt_res_wait_q);
  wire [STROBE_W-1:0] dt_pick_early = dt_probe_code_e[dt_probe_pick*STROBE_W+:STROBE_W];
  wire [STROBE_W-1:0] dt_pick_late = dt_probe_code_l[dt_probe_pick*STROBE_W+:STROBE_W];
  wire [DESKEW_BUS_W-1:0] dt_pick_ladder;
  wire [DQ_BITS-1:0] dt_pick_use;

  // The ladder codes go with the probe only, never into the live codes
  els_trk_ladder u_ladder (
      .lad_deskew      (dt_deskew[dt_probe_pick*DESKEW_BUS_W+:DESKEW_BUS_W]),
      .lad_probe_deskew(dt_pick_ladder),
      .lad_use         (dt_pick_use)
  );

  // READING
  // The reading is formed in the cycle of the result and registered, so the
  // chip selects see it one cycle later. A reload of the CS in that cycle
  // still makes it stale.
  wire [READ_W-1:0] dt_reading;
  wire dt_saturated;
  reg dt_rd_valid_q;
  reg dt_rd_cs_q;
  reg dt_rd_side_q;
  reg dt_rd_stale_q;
  reg dt_rd_bad_q;
  reg dt_rd_sat_q;
  reg [READ_W-1:0] dt_rd_reading_q;

  els_trk_reading u_reading (
      .rd_late     (dt_op_side_q),
      .rd_code     (dt_op_strobe_q),
      .rd_pass     (dt_res_pass),
      .rd_use      (dt_op_use_q),
      .rd_reading  (dt_reading),
      .rd_saturated(dt_saturated)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_op_valid_q <= 1'b0;
      dt_op_cs_q <= 1'b0;
      dt_op_side_q <= 1'b0;
      dt_op_starved_q <= 1'b0;
      dt_op_strobe_q <= {STROBE_W{1'b0}};
      dt_op_deskew_q <= {DESKEW_BUS_W{1'b0}};
      dt_op_use_q <= {DQ_BITS{1'b0}};
      dt_res_wait_q <= 1'b0;
      dt_res_stale_q <= 1'b0;
      dt_probe_last_q <= 1'b1;
      dt_rd_valid_q <= 1'b0;
      dt_rd_cs_q <= 1'b0;
      dt_rd_side_q <= 1'b0;
      dt_rd_stale_q <= 1'b0;
      dt_rd_bad_q <= 1'b0;
      dt_rd_sat_q <= 1'b0;
      dt_rd_reading_q <= {READ_W{1'b0}};
    end else begin
      if (dt_take) begin
        dt_op_valid_q <= 1'b1;
        dt_op_cs_q <= dt_probe_pick;
        dt_op_side_q <= dt_cs_side[dt_probe_pick];
        dt_op_starved_q <= ~ch_idle_slot;
        dt_op_strobe_q <= dt_cs_side[dt_probe_pick] ? dt_pick_late : dt_pick_early;
        dt_op_deskew_q <= dt_pick_ladder;
        dt_op_use_q <= dt_pick_use;
        dt_probe_last_q <= dt_probe_pick;
      end else if (dt_issue | dt_withdraw) begin
        dt_op_valid_q <= 1'b0;
      end
      if (dt_issue) begin
        dt_res_wait_q <= 1'b1;
      end else if (dt_result) begin
        dt_res_wait_q <= 1'b0;
      end
      // A reload in the cycle of the take is missed by the codes just taken
      if (dt_take) begin
        dt_res_stale_q <= dt_reload_cs[dt_probe_pick];
      end else if (dt_probe_reloaded) begin
        dt_res_stale_q <= 1'b1;
      end
      dt_rd_valid_q <= dt_result;
      if (dt_result) begin
        dt_rd_cs_q <= dt_op_cs_q;
        dt_rd_side_q <= dt_op_side_q;
        dt_rd_stale_q <= dt_res_stale_q | dt_probe_reloaded;
        dt_rd_bad_q <= dt_res_bad;
        dt_rd_sat_q <= ~dt_res_bad & dt_saturated;
        dt_rd_reading_q <= dt_reading;
      end
    end
  end

  wire [CS_PER_CH-1:0] dt_rd_done = {dt_rd_valid_q & dt_rd_cs_q, dt_rd_valid_q & ~dt_rd_cs_q};
  wire dt_rd_stale = dt_rd_stale_q | dt_reload_cs[dt_rd_cs_q];

  // PENDING CODE CHANGES
  // A load held in the training engine's output stage reaches the live codes two edges later,
  // and the sequencer holds CS# of the CS until it lands.
  wire [CS_PER_CH-1:0] dt_cs_moving;
  wire [CS_PER_CH-1:0] dt_ld_next = {tr_ld_valid & tr_ld_cs, tr_ld_valid & ~tr_ld_cs};

  // CHIP SELECTS
  genvar cs;
  generate
    for (cs = 0; cs < CS_PER_CH; cs = cs + 1) begin : g_cs
      els_trk_cs u_cs (
          .clk                  (clk),
          .rst_n                (rst_n),
          .cfg_en               (cfg_en[cs]),
          .cfg_trk_en           (cfg_trk_en[cs]),
          .cfg_trk_auto         (cfg_trk_auto[cs]),
          .cfg_trk_period       (cfg_trk_period[cs*TRK_PERIOD_W+:TRK_PERIOD_W]),
          .cfg_trk_starve       (cfg_trk_starve[cs*TRK_STARVE_W+:TRK_STARVE_W]),
          .cfg_trk_acq_starve   (cfg_trk_acq_starve[cs*TRK_ACQ_STARVE_W+:TRK_ACQ_STARVE_W]),
          .cfg_trk_sleep_cap    (cfg_trk_sleep_cap[cs*TRK_SLEEP_CAP_W+:TRK_SLEEP_CAP_W]),
          .cfg_trk_min_eye      (cfg_trk_min_eye[cs*EYE_W+:EYE_W]),
          .cfg_trk_acq_shift    (cfg_trk_acq_shift[cs*TRK_ACQ_SHIFT_W+:TRK_ACQ_SHIFT_W]),
          .cfg_trk_acq_len      (cfg_trk_acq_len[cs*TRK_ACQ_LEN_W+:TRK_ACQ_LEN_W]),
          .cfg_trk_acq_pos_shift(cfg_trk_acq_pos_shift[cs*TRK_POS_SHIFT_W+:TRK_POS_SHIFT_W]),
          .cfg_trk_acq_thresh   (cfg_trk_acq_thresh[cs*TRK_ACQ_THRESH_W+:TRK_ACQ_THRESH_W]),
          .cfg_trk_acq_run      (cfg_trk_acq_run[cs*TRK_ACQ_RUN_W+:TRK_ACQ_RUN_W]),
          .cfg_trk_acq_settle   (cfg_trk_acq_settle[cs*TRK_ACQ_SETTLE_W+:TRK_ACQ_SETTLE_W]),
          .cfg_trk_pos_shift    (cfg_trk_pos_shift[cs*TRK_POS_SHIFT_W+:TRK_POS_SHIFT_W]),
          .cfg_trk_rate_shift   (cfg_trk_rate_shift[cs*TRK_RATE_SHIFT_W+:TRK_RATE_SHIFT_W]),
          .cfg_trk_width_shift  (cfg_trk_width_shift[cs*TRK_WIDTH_SHIFT_W+:TRK_WIDTH_SHIFT_W]),
          .pm_block             (pm_block[cs]),
          .pm_apply             (pm_apply[cs]),
          .pd_en                (pd_en),
          .pd_reload            (pd_reload),
          .pd_last_code         (pd_last_code),
          .pred_valid           (dt_pred_valid_q),
          .pred_value           (dt_pred_value_q),
          .pred_code            (dt_pred_code_q),
          .ref_grant            (dt_ref_grant[cs]),
          .ref_answer           (dt_ref_answer[cs]),
          .ref_value            (pd_value),
          .ld_valid             (dt_ld_cs_q[cs]),
          .ld_shift             (dt_ld_shift_q[cs]),
          .ld_strobe            (dt_ld_strobe_q),
          .ld_deskew            (dt_ld_deskew_q),
          .ld_frac              (dt_ld_frac_q),
          .ld_width             (dt_ld_width_q),
          .ld_kref_e            (dt_ld_kref_e_q),
          .ld_kref_l            (dt_ld_kref_l_q),
          .ld_kref_ok           (dt_ld_kref_ok_q),
          .ld_move              (dt_ld_move_q),
          .ld_align             (dt_ld_align_q),
          .ld_drift_add         (dt_ld_drift_add_q),
          .fw_we                (dt_fw_we_q[cs]),
          .fw_strobe            (dt_fw_strobe_q),
          .fw_deskew            (dt_fw_deskew_q),
          .fw_valid             (dt_fw_valid_q),
          .boundary             (ch_boundary),
          .idle_slot            (ch_idle_slot),
          .res_any              (dt_rd_valid_q),
          .probe_take           (dt_probe_take[cs]),
          .probe_starved        (dt_op_starved_q),
          .probe_issue          (dt_probe_issue[cs]),
          .res_done             (dt_rd_done[cs]),
          .res_stale            (dt_rd_stale),
          .res_side             (dt_rd_side_q),
          .res_bad              (dt_rd_bad_q),
          .res_saturated        (dt_rd_sat_q),
          .res_reading          (dt_rd_reading_q),
          .cs_due               (dt_cs_due[cs]),
          .cs_starved           (dt_cs_starved[cs]),
          .cs_side              (dt_cs_side[cs]),
          .cs_need_ref          (dt_cs_need_ref[cs]),
          .cs_busy              (dt_cs_busy[cs]),
          .cs_run               (dt_cs_run[cs]),
          .cs_strobe            (dt_strobe[cs*STROBE_W+:STROBE_W]),
          .cs_deskew            (dt_deskew[cs*DESKEW_BUS_W+:DESKEW_BUS_W]),
          .cs_valid             (dt_valid[cs]),
          .cs_tracked           (dt_tracked[cs]),
          .cs_early             (dt_early[cs*EYE_W+:EYE_W]),
          .cs_late              (dt_late[cs*EYE_W+:EYE_W]),
          .cs_probe_early       (dt_probe_code_e[cs*STROBE_W+:STROBE_W]),
          .cs_probe_late        (dt_probe_code_l[cs*STROBE_W+:STROBE_W]),
          .cs_early_fx          (dt_early_fx[cs*EDGE_FX_W+:EDGE_FX_W]),
          .cs_late_fx           (dt_late_fx[cs*EDGE_FX_W+:EDGE_FX_W]),
          .cs_kref_e            (dt_kref_e[cs*EDGE_FX_W+:EDGE_FX_W]),
          .cs_kref_l            (dt_kref_l[cs*EDGE_FX_W+:EDGE_FX_W]),
          .cs_kref_ok           (dt_kref_ok[cs*2+:2]),
          .cs_rate              (dt_rate[cs*TRK_RATE_W+:TRK_RATE_W]),
          .cs_align             (dt_align[cs*TEMP_W+:TEMP_W]),
          .cs_pending           (dt_pending[cs*PRED_W+:PRED_W]),
          .cs_applied           (dt_applied[cs]),
          .cs_moving            (dt_cs_moving[cs]),
          .cs_drift             (dt_drift[cs*DRIFT_W+:DRIFT_W]),
          .cs_offset            (dt_offset[cs*OFFSET_W+:OFFSET_W]),
          .cs_acq               (dt_acq[cs]),
          .cs_frac              (dt_frac[cs*FRAC_W+:FRAC_W]),
          .cs_width             (dt_width[cs*TRK_WIDTH_W+:TRK_WIDTH_W]),
          .cs_probes            (dt_probes[cs*TRK_CNT_W+:TRK_CNT_W]),
          .cs_fails             (dt_fails[cs*TRK_CNT_W+:TRK_CNT_W]),
          .cs_starve_count      (dt_starved[cs*TRK_CNT_W+:TRK_CNT_W]),
          .cs_err               (dt_err[cs]),
          .cs_retrain           (dt_retrain_req[cs])
      );
    end
  endgenerate

  // OUTPUTS
  assign dt_moving = dt_cs_moving | dt_ld_next;
  assign dt_pd_req = dt_req_q & pd_en;
  assign dt_pd_tag = dt_req_tag_q;
  assign dt_pd_code = dt_align[dt_req_tag_q*TEMP_W+:TEMP_W];
  assign dt_op_valid = dt_op_valid_q;
  assign dt_op_cs = dt_op_cs_q;
  assign dt_op_strobe = dt_op_strobe_q;
  assign dt_op_deskew = dt_op_deskew_q;

endmodule
