// One PSRAM channel: queue and splitter, buffers, sequencer, read and write paths.
module els_chan (
    clk,
    rst_n,
    dft_cg_enable,
    ch_id,
    cfg_en,
    cfg_var_lat,
    cfg_lat,
    cfg_wrap_mode,
    cfg_wrap_lg,
    cfg_ck_div,
    cfg_page_lg,
    cfg_cs_max,
    cfg_hmin,
    cfg_timeout,
    cfg_wake_pulse,
    cfg_rxdly,
    cfg_wr_age,
    cfg_wr_wmark,
    cfg_pattern,
    cfg_gate_hold,
    ch_gate_en,
    ch_tt_idx,
    tt_entry,
    enq_valid,
    enq_ready,
    enq_write,
    enq_src,
    enq_tag,
    enq_cs,
    enq_addr,
    enq_len,
    enq_wrap_lg,
    ch_free,
    ch_idle,
    wb_load,
    wb_push,
    wb_data,
    wb_strb,
    wb_ready,
    rb_valid,
    rb_data,
    rb_err,
    rb_pop,
    xw_valid,
    xw_line,
    xw_word,
    xw_data,
    xw_err,
    mt_valid,
    mt_ready,
    mt_kind,
    mt_cs,
    mt_tmpl,
    mt_done,
    rg_tr_start,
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
    tr_rxdly,
    cm_sw_req,
    cm_sw_cs,
    cm_sw_old_ratio,
    cm_sw_new_ratio,
    tr_sw_done,
    pm_vf_req,
    tr_vf_done,
    tr_vf_fail,
    tr_vf_bad,
    tr_ts_we,
    tr_ts_idx,
    tr_ts_wdata,
    tr_ts_ridx,
    ts_rdata,
    cfg_trk_period,
    cfg_trk_starve,
    cfg_trk_min_eye,
    cfg_trk_auto,
    cfg_trk_en,
    cfg_trk_acq_shift,
    cfg_trk_pos_shift,
    cfg_trk_rate_shift,
    cfg_trk_width_shift,
    cfg_trk_acq_len,
    cfg_trk_acq_pos_shift,
    cfg_trk_acq_thresh,
    cfg_trk_acq_run,
    cfg_trk_acq_settle,
    cfg_trk_acq_starve,
    cfg_trk_sleep_cap,
    cfg_allow_share,
    rg_code_we,
    rg_code_strobe,
    rg_code_deskew,
    rg_code_valid,
    dt_strobe,
    dt_deskew,
    dt_valid,
    dt_early,
    dt_late,
    dt_tracked,
    dt_pending,
    dt_applied,
    dt_drift,
    dt_probes,
    dt_fails,
    dt_starved,
    dt_err,
    dt_rate,
    dt_kref_e,
    dt_kref_l,
    dt_kref_ok,
    dt_offset,
    dt_acq,
    ma_allow_level,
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
    pm_block,
    pm_op_valid,
    pm_op_ready,
    pm_op_kind,
    pm_op_cs,
    pm_op_tmpl,
    pm_op_done,
    pm_apply,
    pm_hold,
    pm_close,
    timeout_evt,
    phy_ck_en,
    phy_ck_div,
    phy_cs_n,
    phy_dq_out,
    phy_dq_oe,
    phy_rwds_out,
    phy_rwds_oe,
    phy_rx_valid,
    phy_rwds_in,
    phy_dq_in,
    phy_strobe_code,
    phy_deskew_code
);

  `include "els_defs.vh"
  `include "els_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire dft_cg_enable;
  input wire ch_id;

  // ACTIVE CONFIGURATION OF THE TWO CS
  input wire [CS_PER_CH-1:0] cfg_en;
  input wire [CS_PER_CH-1:0] cfg_var_lat;
  input wire [CS_PER_CH*LAT_W-1:0] cfg_lat;
  input wire [CS_PER_CH-1:0] cfg_wrap_mode;
  input wire [CS_PER_CH*WRAP_LG_W-1:0] cfg_wrap_lg;
  input wire [CS_PER_CH-1:0] cfg_ck_div;
  input wire [CS_PER_CH*PAGE_LG_W-1:0] cfg_page_lg;
  input wire [CS_PER_CH*CS_MAX_W-1:0] cfg_cs_max;
  input wire [CS_PER_CH*CS_HMIN_W-1:0] cfg_hmin;
  input wire [CS_PER_CH*TIMEOUT_W-1:0] cfg_timeout;
  input wire [CS_PER_CH*WAKE_PULSE_W-1:0] cfg_wake_pulse;
  /* verilator lint_off UNUSEDSIGNAL */
  // The sequencer counts returned words, so the receive delay is not needed in this channel
  input wire [RXDLY_W-1:0] cfg_rxdly;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AGE_W-1:0] cfg_wr_age;
  input wire [QUEUE_CNT_W-1:0] cfg_wr_wmark;
  input wire [127:0] cfg_pattern;
  input wire [PWR_HOLD_W-1:0] cfg_gate_hold;
  output wire ch_gate_en;

  // TEMPLATE TABLE READ
  output wire [TMPL_IDX_W-1:0] ch_tt_idx;
  input wire [TMPL_ENTRY_W-1:0] tt_entry;

  // QUEUE ENTRIES FROM THE DECODER
  input wire enq_valid;
  output wire enq_ready;
  input wire enq_write;
  input wire [SRC_W-1:0] enq_src;
  input wire [TAG_W-1:0] enq_tag;
  input wire enq_cs;
  input wire [DEV_ADDR_W-1:0] enq_addr;
  input wire [LEN_W-1:0] enq_len;
  input wire [WRAP_LG_W-1:0] enq_wrap_lg;
  output wire [QUEUE_CNT_W-1:0] ch_free;
  output wire ch_idle;

  // WRITE BUFFER FILL
  input wire wb_load;  // the port's word register takes a word for this channel
  input wire wb_push;
  input wire [AXI_DATA_W-1:0] wb_data;
  input wire [AXI_STRB_W-1:0] wb_strb;
  output wire wb_ready;

  // READ BUFFER DRAIN
  output wire rb_valid;
  output wire [AXI_DATA_W-1:0] rb_data;
  output wire rb_err;
  input wire rb_pop;

  // XIP LINE FILL
  output wire xw_valid;
  output wire [XIP_LINE_W-1:0] xw_line;
  output wire [XIP_WORD_W-1:0] xw_word;
  output wire [AXI_DATA_W-1:0] xw_data;
  output wire xw_err;

  // MAINTENANCE OP FROM THE REGISTER BLOCK
  input wire mt_valid;
  output wire mt_ready;
  input wire [OP_KIND_W-1:0] mt_kind;
  input wire mt_cs;
  input wire [TMPL_IDX_W-1:0] mt_tmpl;
  output wire mt_done;
  output wire timeout_evt;

  // TRAINING
  input wire [CS_PER_CH-1:0] rg_tr_start;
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

  // RATIO SWITCH AND WAKE VERIFY
  input wire cm_sw_req;
  input wire cm_sw_cs;
  input wire cm_sw_old_ratio;
  input wire cm_sw_new_ratio;
  output wire tr_sw_done;
  input wire [CS_PER_CH-1:0] pm_vf_req;
  output wire [CS_PER_CH-1:0] tr_vf_done;
  output wire tr_vf_fail;
  output wire tr_vf_bad;

  // STORED SETS OF THIS CHANNEL
  output wire tr_ts_we;
  output wire [1:0] tr_ts_idx;
  output wire [TSET_W-1:0] tr_ts_wdata;
  output wire [1:0] tr_ts_ridx;
  input wire [TSET_W-1:0] ts_rdata;

  // TRACKER
  input wire [CS_PER_CH*TRK_PERIOD_W-1:0] cfg_trk_period;
  input wire [CS_PER_CH*TRK_STARVE_W-1:0] cfg_trk_starve;
  input wire [CS_PER_CH*EYE_W-1:0] cfg_trk_min_eye;
  input wire [CS_PER_CH-1:0] cfg_trk_auto;
  input wire [CS_PER_CH-1:0] cfg_trk_en;
  input wire [CS_PER_CH*TRK_ACQ_SHIFT_W-1:0] cfg_trk_acq_shift;
  input wire [CS_PER_CH*TRK_POS_SHIFT_W-1:0] cfg_trk_pos_shift;
  input wire [CS_PER_CH*TRK_RATE_SHIFT_W-1:0] cfg_trk_rate_shift;
  input wire [CS_PER_CH*TRK_WIDTH_SHIFT_W-1:0] cfg_trk_width_shift;
  input wire [CS_PER_CH*TRK_ACQ_LEN_W-1:0] cfg_trk_acq_len;
  input wire [CS_PER_CH*TRK_POS_SHIFT_W-1:0] cfg_trk_acq_pos_shift;
  input wire [CS_PER_CH*TRK_ACQ_THRESH_W-1:0] cfg_trk_acq_thresh;
  input wire [CS_PER_CH*TRK_ACQ_RUN_W-1:0] cfg_trk_acq_run;
  input wire [CS_PER_CH*TRK_ACQ_SETTLE_W-1:0] cfg_trk_acq_settle;
  input wire [CS_PER_CH*TRK_ACQ_STARVE_W-1:0] cfg_trk_acq_starve;
  input wire [CS_PER_CH*TRK_SLEEP_CAP_W-1:0] cfg_trk_sleep_cap;
  input wire [ALLOW_SHARE_W-1:0] cfg_allow_share;
  input wire [CS_PER_CH-1:0] rg_code_we;
  input wire [STROBE_W-1:0] rg_code_strobe;
  input wire [DESKEW_BUS_W-1:0] rg_code_deskew;
  input wire rg_code_valid;
  output wire [CS_PER_CH*STROBE_W-1:0] dt_strobe;
  output wire [CS_PER_CH*DESKEW_BUS_W-1:0] dt_deskew;
  output wire [CS_PER_CH-1:0] dt_valid;
  output wire [CS_PER_CH*EYE_W-1:0] dt_early;
  output wire [CS_PER_CH*EYE_W-1:0] dt_late;
  output wire [CS_PER_CH-1:0] dt_tracked;
  output wire [CS_PER_CH*PRED_W-1:0] dt_pending;
  output wire [CS_PER_CH-1:0] dt_applied;
  output wire [CS_PER_CH*DRIFT_W-1:0] dt_drift;
  output wire [CS_PER_CH*TRK_CNT_W-1:0] dt_probes;
  output wire [CS_PER_CH*TRK_CNT_W-1:0] dt_fails;
  output wire [CS_PER_CH*TRK_CNT_W-1:0] dt_starved;
  output wire [CS_PER_CH-1:0] dt_err;
  output wire [CS_PER_CH*TRK_RATE_W-1:0] dt_rate;
  output wire [CS_PER_CH*EDGE_FX_W-1:0] dt_kref_e;
  output wire [CS_PER_CH*EDGE_FX_W-1:0] dt_kref_l;
  output wire [CS_PER_CH*2-1:0] dt_kref_ok;
  output wire [CS_PER_CH*TRKE_OFFSET_W-1:0] dt_offset;
  output wire [CS_PER_CH-1:0] dt_acq;
  output wire [ALLOW_LEVEL_W-1:0] ma_allow_level;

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

  // POWER MANAGER
  input wire [CS_PER_CH-1:0] pm_block;
  input wire pm_op_valid;
  output wire pm_op_ready;
  input wire [OP_KIND_W-1:0] pm_op_kind;
  input wire pm_op_cs;
  input wire [TMPL_IDX_W-1:0] pm_op_tmpl;
  output wire pm_op_done;
  input wire [CS_PER_CH-1:0] pm_apply;
  input wire pm_hold;
  input wire pm_close;  // sleep entry or exit in progress, no tracker probes

  // PHY
  output wire phy_ck_en;
  output wire phy_ck_div;
  output wire [CS_PER_CH-1:0] phy_cs_n;
  output wire [PHY_DQ_W-1:0] phy_dq_out;
  output wire phy_dq_oe;
  output wire [PHY_RWDS_W-1:0] phy_rwds_out;
  output wire phy_rwds_oe;
  input wire phy_rx_valid;
  input wire [PHY_RWDS_W-1:0] phy_rwds_in;
  input wire [PHY_DQ_W-1:0] phy_dq_in;
  output wire [STROBE_W-1:0] phy_strobe_code;
  output wire [DESKEW_BUS_W-1:0] phy_deskew_code;

  localparam [PWR_HOLD_W-1:0] GATE_HOLD_RESET = RST_PWR_CTRL[PWR_HOLD_LSB+:PWR_HOLD_W];
  localparam integer PER_W = 13;
  localparam integer CA_PER_W = 3;
  localparam integer DESC_POS_W = 8;

  // SCHEDULER TO SEQUENCER
  wire sc_op_valid;
  wire sq_op_ready;
  wire [OP_KIND_W-1:0] sc_op_kind;
  wire sc_op_chain;
  wire sc_op_cs;
  wire [TMPL_IDX_W-1:0] sc_op_tmpl;
  wire [DEV_ADDR_W-1:0] sc_op_addr;
  wire [LEN_W-1:0] sc_op_len;
  wire [DEST_W-1:0] sc_op_dest;
  wire [TAG_W-1:0] sc_op_tag;
  wire sc_op_first;
  wire sc_op_last;
  wire [BUF_CNT_W-1:0] sc_op_rsv;
  wire [STROBE_W-1:0] sc_op_strobe;
  wire [DESKEW_BUS_W-1:0] sc_op_deskew;
  wire sq_burst_open;
  wire sq_idle;
  wire [CS_PER_CH-1:0] dt_moving;
  wire sq_mt_end;
  wire sc_idle;

  // READ BUFFER
  wire [BUF_CNT_W-1:0] rb_free;
  wire sc_rsv_valid;
  wire [BUF_CNT_W-1:0] sc_rsv_words;
  wire rb_empty;

  // WRITE BUFFER
  wire wb_rd_valid;
  wire [AXI_DATA_W-1:0] wb_rd_data;
  wire [AXI_STRB_W-1:0] wb_rd_strb;
  wire wp_pop;
  wire wb_empty;

  // DESCRIPTORS AND BURST CONTEXT
  wire [OP_KIND_W-1:0] sq_desc_kind;
  wire [DEST_W-1:0] sq_desc_dest;
  wire [TAG_W-1:0] sq_desc_tag;
  wire [DESC_POS_W-1:0] sq_desc_pos;
  wire [LEN_W-1:0] sq_desc_len;
  wire sq_desc_first;
  wire sq_desc_last;
  wire [BUF_CNT_W-1:0] sq_desc_rsv;
  wire [WRAP_LG_W-1:0] sq_desc_wrap_lg;
  wire sq_desc_chain;
  wire sq_rp_push;
  wire rp_op_full;
  wire sq_wp_push;
  wire wp_op_full;
  wire sq_rb_start;
  wire sq_rb_read;
  wire sq_rb_first;
  wire [CA_PER_W-1:0] sq_rb_ca;
  wire [LAT_W-1:0] sq_rb_lat;
  wire sq_rb_lat_long;
  wire [TIMEOUT_W-1:0] sq_rb_timeout;
  wire sq_rb_end;
  wire [PER_W-1:0] sq_rb_periods;
  wire [DROP_W-1:0] sq_rb_drop;
  wire rp_drained;
  wire [1:0] rp_ret_bytes;
  wire rp_timeout;
  wire rp_resume_empty;

  // READ PATH OUTPUTS
  wire rp_push;
  wire [AXI_DATA_W-1:0] rp_push_data;
  wire rp_push_err;
  wire rp_rel_valid;
  wire [BUF_CNT_W-1:0] rp_rel_words;
  wire rp_cpl_valid;
  wire [CPL_W-1:0] rp_cpl_status;
  wire [LEN_W+1-1:0] rp_cpl_bytes;
  wire rp_cmp_valid;
  wire [DQ_BITS-1:0] rp_cmp_fail;
  wire [DQ_BITS*PASS_CNT_W-1:0] rp_cmp_pass;

  // WRITE PATH
  wire sq_wp_take;
  wire [PHY_DQ_W-1:0] wp_data;
  wire [PHY_RWDS_W-1:0] wp_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  // Readiness is checked by the bound checker, not by logic
  wire wp_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wp_idle;

  // MAINTENANCE SLOT
  wire sc_mt_ready;
  wire ma_valid;
  wire [OP_KIND_W-1:0] ma_kind;
  wire ma_cs;
  wire [TMPL_IDX_W-1:0] ma_tmpl;
  wire [LEN_W-1:0] ma_len;
  wire [DEST_W-1:0] ma_dest;
  wire [STROBE_W-1:0] ma_strobe;
  wire [DESKEW_BUS_W-1:0] ma_deskew;
  wire ma_busy;
  wire ma_hold;
  wire [CS_PER_CH*CS_MAX_W-1:0] ma_cs_max;

  // TRAINING AND TRACKER
  wire tr_op_valid;
  wire tr_op_ready;
  wire tr_op_cs;
  wire tr_op_short;
  wire [STROBE_W-1:0] tr_op_strobe;
  wire [DESKEW_BUS_W-1:0] tr_op_deskew;
  wire [CMP_SHIFT_W-1:0] tr_cmp_shift;
  wire [CS_PER_CH-1:0] tr_ck_force;
  wire [CS_PER_CH-1:0] tr_ck_ratio;
  wire tr_res_valid;
  wire [DQ_BITS-1:0] tr_res_fail;
  wire [DQ_BITS*PASS_CNT_W-1:0] tr_res_pass;
  wire tr_res_timeout;
  wire tr_res_bad;
  wire tr_hold;
  wire tr_lock;
  wire [CS_PER_CH-1:0] tr_block;
  wire tr_ld_valid;
  wire tr_ld_cs;
  wire [STROBE_W-1:0] tr_ld_strobe;
  wire [DESKEW_BUS_W-1:0] tr_ld_deskew;
  wire [TEMP_W-1:0] tr_ld_align;
  wire [DRIFT_W-1:0] tr_ld_drift_add;
  wire tr_ld_shift;
  wire [FRAC_W-1:0] tr_ld_frac;
  wire [TRK_WIDTH_W-1:0] tr_ld_width;
  wire [KREF_W-1:0] tr_ld_kref_e;
  wire [KREF_W-1:0] tr_ld_kref_l;
  wire tr_ld_kref_ok;
  wire [EDGE_FX_W-1:0] tr_ld_move;
  wire [CS_PER_CH-1:0] tr_apply;
  wire [CS_PER_CH-1:0] tr_invalidate;
  wire [CS_PER_CH-1:0] dt_ref_busy;
  wire [CS_PER_CH-1:0] dt_ref_answer;
  wire [CS_PER_CH*TEMP_W-1:0] dt_align;
  wire [CS_PER_CH-1:0] dt_retrain_req;
  wire dt_op_valid;
  wire dt_op_ready;
  wire dt_op_cs;
  wire [STROBE_W-1:0] dt_op_strobe;
  wire [DESKEW_BUS_W-1:0] dt_op_deskew;
  wire dt_res_valid;
  wire [DQ_BITS*PASS_CNT_W-1:0] dt_res_pass;
  wire dt_res_bad;
  wire [CS_PER_CH*EDGE_FX_W-1:0] dt_early_fx;
  wire [CS_PER_CH*EDGE_FX_W-1:0] dt_late_fx;
  wire [CS_PER_CH*FRAC_W-1:0] dt_frac;
  wire [CS_PER_CH*TRK_WIDTH_W-1:0] dt_width;
  wire [CS_PER_CH*STROBE_W-1:0] dt_probe_code_e;
  wire [CS_PER_CH*STROBE_W-1:0] dt_probe_code_l;
  reg ch_cs_high_q;

  // DATAPATH CLOCK GATE
  // The enable is registered. A use keeps it high in the next cycle, which counts as the first
  // hold cycle, and work that starts from idle is announced a cycle ahead: the scheduler takes
  // an entry or a maintenance op, or the system port loads a word for the write buffer.
  wire gclk;
  reg ch_gate_en_q;
  reg [PWR_HOLD_W-1:0] ch_hold_q;
  wire ch_active = !sc_idle || !sq_idle || !rp_drained || !wp_idle || wb_push || !wb_empty ||
      !rb_empty || rb_pop || phy_rx_valid || rp_cpl_valid;
  wire ch_start = (enq_valid && enq_ready) || (ma_valid && sc_mt_ready) || wb_load;
  wire ch_hold_left = (ch_hold_q[PWR_HOLD_W-1:1] != {(PWR_HOLD_W - 1) {1'b0}});  // two or more

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_gate_en_q <= 1'b1;
      ch_hold_q <= GATE_HOLD_RESET;
    end else begin
      ch_gate_en_q <= ch_active || ch_start || ch_hold_left;
      if (ch_active) begin
        ch_hold_q <= cfg_gate_hold;
      end else if (ch_hold_q != {PWR_HOLD_W{1'b0}}) begin
        ch_hold_q <= ch_hold_q - 1'b1;
      end
    end
  end

  assign ch_gate_en = ch_gate_en_q;

  els_clk_gate u_dp_gate (
      .clk    (clk),
      .en     (ch_gate_en),
      .test_en(dft_cg_enable),
      .gclk   (gclk)
  );

  // SCHEDULER
  els_sched u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_lat      (cfg_lat),
      .cfg_wrap_mode(cfg_wrap_mode),
      .cfg_wrap_lg  (cfg_wrap_lg),
      .cfg_ck_div   (cfg_ck_div),
      .cfg_page_lg  (cfg_page_lg),
      .cfg_cs_max   (cfg_cs_max),
      .cfg_wr_age   (cfg_wr_age),
      .cfg_wr_wmark (cfg_wr_wmark),
      .enq_valid    (enq_valid),
      .enq_ready    (enq_ready),
      .enq_write    (enq_write),
      .enq_src      (enq_src),
      .enq_tag      (enq_tag),
      .enq_cs       (enq_cs),
      .enq_addr     (enq_addr),
      .enq_len      (enq_len),
      .enq_wrap_lg  (enq_wrap_lg),
      .sc_free      (ch_free),
      .sc_idle      (sc_idle),
      .rb_free      (rb_free),
      .sc_rsv_valid (sc_rsv_valid),
      .sc_rsv_words (sc_rsv_words),
      .sc_op_valid  (sc_op_valid),
      .sq_op_ready  (sq_op_ready),
      .sc_op_kind   (sc_op_kind),
      .sc_op_chain  (sc_op_chain),
      .sc_op_cs     (sc_op_cs),
      .sc_op_tmpl   (sc_op_tmpl),
      .sc_op_addr   (sc_op_addr),
      .sc_op_len    (sc_op_len),
      .sc_op_dest   (sc_op_dest),
      .sc_op_tag    (sc_op_tag),
      .sc_op_first  (sc_op_first),
      .sc_op_last   (sc_op_last),
      .sc_op_rsv    (sc_op_rsv),
      .sc_op_strobe (sc_op_strobe),
      .sc_op_deskew (sc_op_deskew),
      .sq_burst_open(sq_burst_open),
      .sq_idle      (sq_idle),
      .rp_cpl_valid (rp_cpl_valid),
      .rp_cpl_status(rp_cpl_status),
      .rp_cpl_bytes (rp_cpl_bytes),
      .sc_hold      (pm_hold || tr_hold || ma_hold),
      .sc_block     (pm_block | tr_block),
      .mt_valid     (ma_valid),
      .mt_ready     (sc_mt_ready),
      .mt_kind      (ma_kind),
      .mt_cs        (ma_cs),
      .mt_tmpl      (ma_tmpl),
      .mt_addr      ({DEV_ADDR_W{1'b0}}),
      .mt_len       (ma_len),
      .mt_dest      (ma_dest),
      .mt_strobe    (ma_strobe),
      .mt_deskew    (ma_deskew)
  );

  // BUFFERS
  els_wbuf u_wbuf (
      .clk        (clk),
      .gclk       (gclk),
      .rst_n      (rst_n),
      .sp_push    (wb_push),
      .sp_data    (wb_data),
      .sp_strb    (wb_strb),
      .wb_ready   (wb_ready),
      .wp_pop     (wp_pop),
      .wb_rd_valid(wb_rd_valid),
      .wb_rd_data (wb_rd_data),
      .wb_rd_strb (wb_rd_strb),
      .wb_empty   (wb_empty)
  );

  els_rbuf u_rbuf (
      .clk         (clk),
      .gclk        (gclk),
      .rst_n       (rst_n),
      .sc_rsv_valid(sc_rsv_valid),
      .sc_rsv_words(sc_rsv_words),
      .rb_free     (rb_free),
      .rp_push     (rp_push),
      .rp_push_data(rp_push_data),
      .rp_push_err (rp_push_err),
      .rp_rel_valid(rp_rel_valid),
      .rp_rel_words(rp_rel_words),
      .rb_rd_valid (rb_valid),
      .rb_rd_data  (rb_data),
      .rb_rd_err   (rb_err),
      .sp_pop      (rb_pop),
      .rb_empty    (rb_empty)
  );

  // SEQUENCER
  // Training forces the ratio of a CS it switches
  wire [CS_PER_CH-1:0] ch_ck_div = (cfg_ck_div & ~tr_ck_force) | (tr_ck_ratio & tr_ck_force);

  els_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_var_lat    (cfg_var_lat),
      .cfg_lat        (cfg_lat),
      .cfg_ck_div     (ch_ck_div),
      .cfg_wrap_lg    (cfg_wrap_lg),
      .cfg_page_lg    (cfg_page_lg),
      .cfg_cs_max     (ma_cs_max),
      .cfg_hmin       (cfg_hmin),
      .cfg_timeout    (cfg_timeout),
      .cfg_wake_pulse (cfg_wake_pulse),
      .dt_strobe      (dt_strobe),
      .dt_deskew      (dt_deskew),
      .dt_moving      (dt_moving),
      .sq_tt_idx      (ch_tt_idx),
      .tt_entry       (tt_entry),
      .sc_op_valid    (sc_op_valid),
      .sq_op_ready    (sq_op_ready),
      .sc_op_kind     (sc_op_kind),
      .sc_op_chain    (sc_op_chain),
      .sc_op_cs       (sc_op_cs),
      .sc_op_tmpl     (sc_op_tmpl),
      .sc_op_addr     (sc_op_addr),
      .sc_op_len      (sc_op_len),
      .sc_op_dest     (sc_op_dest),
      .sc_op_tag      (sc_op_tag),
      .sc_op_first    (sc_op_first),
      .sc_op_last     (sc_op_last),
      .sc_op_rsv      (sc_op_rsv),
      .sc_op_strobe   (sc_op_strobe),
      .sc_op_deskew   (sc_op_deskew),
      .sq_burst_open  (sq_burst_open),
      .sq_idle        (sq_idle),
      .sq_mt_end      (sq_mt_end),
      .sq_desc_kind   (sq_desc_kind),
      .sq_desc_dest   (sq_desc_dest),
      .sq_desc_tag    (sq_desc_tag),
      .sq_desc_pos    (sq_desc_pos),
      .sq_desc_len    (sq_desc_len),
      .sq_desc_first  (sq_desc_first),
      .sq_desc_last   (sq_desc_last),
      .sq_desc_rsv    (sq_desc_rsv),
      .sq_desc_wrap_lg(sq_desc_wrap_lg),
      .sq_desc_chain  (sq_desc_chain),
      .sq_rp_push     (sq_rp_push),
      .rp_op_full     (rp_op_full),
      .sq_wp_push     (sq_wp_push),
      .wp_op_full     (wp_op_full),
      .sq_rb_start    (sq_rb_start),
      .sq_rb_read     (sq_rb_read),
      .sq_rb_first    (sq_rb_first),
      .sq_rb_ca       (sq_rb_ca),
      .sq_rb_lat      (sq_rb_lat),
      .sq_rb_lat_long (sq_rb_lat_long),
      .sq_rb_timeout  (sq_rb_timeout),
      .sq_rb_end      (sq_rb_end),
      .sq_rb_periods  (sq_rb_periods),
      .sq_rb_drop     (sq_rb_drop),
      .rp_drained     (rp_drained),
      .rp_ret_bytes   (rp_ret_bytes),
      .rp_timeout     (rp_timeout),
      .rp_resume_empty(rp_resume_empty),
      .sq_wp_take     (sq_wp_take),
      .wp_data        (wp_data),
      .wp_mask        (wp_mask),
      .phy_ck_en      (phy_ck_en),
      .phy_ck_div     (phy_ck_div),
      .phy_cs_n       (phy_cs_n),
      .phy_dq_out     (phy_dq_out),
      .phy_dq_oe      (phy_dq_oe),
      .phy_rwds_out   (phy_rwds_out),
      .phy_rwds_oe    (phy_rwds_oe),
      .phy_rx_valid   (phy_rx_valid),
      .phy_rwds_in    (phy_rwds_in),
      .phy_strobe_code(phy_strobe_code),
      .phy_deskew_code(phy_deskew_code)
  );

  // READ PATH
  els_rdp u_rdp (
      .clk            (gclk),
      .rst_n          (rst_n),
      .cfg_pattern    (cfg_pattern),
      .tr_cmp_shift   (tr_cmp_shift),
      .sq_rp_push     (sq_rp_push),
      .sq_desc_kind   (sq_desc_kind),
      .sq_desc_dest   (sq_desc_dest),
      .sq_desc_tag    (sq_desc_tag),
      .sq_desc_pos    (sq_desc_pos),
      .sq_desc_len    (sq_desc_len),
      .sq_desc_first  (sq_desc_first),
      .sq_desc_last   (sq_desc_last),
      .sq_desc_rsv    (sq_desc_rsv),
      .sq_desc_wrap_lg(sq_desc_wrap_lg),
      .sq_desc_chain  (sq_desc_chain),
      .rp_op_full     (rp_op_full),
      .sq_rb_start    (sq_rb_start),
      .sq_rb_read     (sq_rb_read),
      .sq_rb_first    (sq_rb_first),
      .sq_rb_ca       (sq_rb_ca),
      .sq_rb_lat      (sq_rb_lat),
      .sq_rb_lat_long (sq_rb_lat_long),
      .sq_rb_timeout  (sq_rb_timeout),
      .sq_rb_end      (sq_rb_end),
      .sq_rb_periods  (sq_rb_periods),
      .sq_rb_drop     (sq_rb_drop),
      .rp_drained     (rp_drained),
      .rp_ret_bytes   (rp_ret_bytes),
      .rp_timeout     (rp_timeout),
      .rp_resume_empty(rp_resume_empty),
      .phy_rx_valid   (phy_rx_valid),
      .phy_rwds_in    (phy_rwds_in),
      .phy_dq_in      (phy_dq_in),
      .rp_push        (rp_push),
      .rp_push_data   (rp_push_data),
      .rp_push_err    (rp_push_err),
      .rp_rel_valid   (rp_rel_valid),
      .rp_rel_words   (rp_rel_words),
      .rp_xw_valid    (xw_valid),
      .rp_xw_line     (xw_line),
      .rp_xw_word     (xw_word),
      .rp_xw_data     (xw_data),
      .rp_xw_err      (xw_err),
      .rp_cmp_valid   (rp_cmp_valid),
      .rp_cmp_fail    (rp_cmp_fail),
      .rp_cmp_pass    (rp_cmp_pass),
      .rp_cpl_valid   (rp_cpl_valid),
      .rp_cpl_status  (rp_cpl_status),
      .rp_cpl_bytes   (rp_cpl_bytes)
  );

  // WRITE PATH
  els_wrp u_wrp (
      .clk            (gclk),
      .rst_n          (rst_n),
      .sq_wp_push     (sq_wp_push),
      .sq_desc_pos    (sq_desc_pos),
      .sq_desc_len    (sq_desc_len),
      .sq_desc_last   (sq_desc_last),
      .sq_desc_wrap_lg(sq_desc_wrap_lg),
      .wp_op_full     (wp_op_full),
      .sq_wp_take     (sq_wp_take),
      .wp_data        (wp_data),
      .wp_mask        (wp_mask),
      .wp_ready       (wp_ready),
      .wp_idle        (wp_idle),
      .wb_rd_valid    (wb_rd_valid),
      .wb_rd_data     (wb_rd_data),
      .wb_rd_strb     (wb_rd_strb),
      .wp_pop         (wp_pop)
  );

  // MAINTENANCE SLOT ARBITER
  els_mnt_arb u_mnt_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_allow_share(cfg_allow_share),
      .cfg_en         (cfg_en),
      .cfg_lat        (cfg_lat),
      .cfg_ck_div     (ch_ck_div),
      .cfg_cs_max     (cfg_cs_max),
      .cfg_hmin       (cfg_hmin),
      .pm_block       (pm_block),
      .pm_close       (pm_close),
      .tr_lock        (tr_lock),
      .dt_strobe      (dt_strobe),
      .dt_deskew      (dt_deskew),
      .pm_op_valid    (pm_op_valid),
      .pm_op_ready    (pm_op_ready),
      .pm_op_kind     (pm_op_kind),
      .pm_op_cs       (pm_op_cs),
      .pm_op_tmpl     (pm_op_tmpl),
      .pm_op_done     (pm_op_done),
      .tr_op_valid    (tr_op_valid),
      .tr_op_ready    (tr_op_ready),
      .tr_op_cs       (tr_op_cs),
      .tr_op_short    (tr_op_short),
      .tr_op_strobe   (tr_op_strobe),
      .tr_op_deskew   (tr_op_deskew),
      .tr_res_valid   (tr_res_valid),
      .tr_res_fail    (tr_res_fail),
      .tr_res_pass    (tr_res_pass),
      .tr_res_timeout (tr_res_timeout),
      .tr_res_bad     (tr_res_bad),
      .mt_valid       (mt_valid),
      .mt_ready       (mt_ready),
      .mt_kind        (mt_kind),
      .mt_cs          (mt_cs),
      .mt_tmpl        (mt_tmpl),
      .mt_done        (mt_done),
      .dt_op_valid    (dt_op_valid),
      .dt_op_ready    (dt_op_ready),
      .dt_op_cs       (dt_op_cs),
      .dt_op_strobe   (dt_op_strobe),
      .dt_op_deskew   (dt_op_deskew),
      .dt_res_valid   (dt_res_valid),
      .dt_res_pass    (dt_res_pass),
      .dt_res_bad     (dt_res_bad),
      .ma_valid       (ma_valid),
      .sc_mt_ready    (sc_mt_ready),
      .ma_kind        (ma_kind),
      .ma_cs          (ma_cs),
      .ma_tmpl        (ma_tmpl),
      .ma_len         (ma_len),
      .ma_dest        (ma_dest),
      .ma_strobe      (ma_strobe),
      .ma_deskew      (ma_deskew),
      .ma_busy        (ma_busy),
      .ma_hold        (ma_hold),
      .ma_cs_max      (ma_cs_max),
      .ma_allow_level (ma_allow_level),
      .sq_idle        (sq_idle),
      .sq_burst_open  (sq_burst_open),
      .sq_mt_end      (sq_mt_end),
      .rp_cmp_valid   (rp_cmp_valid),
      .rp_cmp_fail    (rp_cmp_fail),
      .rp_cmp_pass    (rp_cmp_pass),
      .rp_cpl_status  (rp_cpl_status),
      .phy_cs_n       (phy_cs_n),
      .phy_ck_en      (phy_ck_en),
      .phy_rx_valid   (phy_rx_valid)
  );

  // TRAINING ENGINE
  wire sq_pat_start = sc_op_valid && sq_op_ready && (sc_op_kind == OP_PAT);

  els_train u_train (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_en         (cfg_en),
      .cfg_ck_div     (cfg_ck_div),
      .rg_tr_start    (rg_tr_start),
      .rg_code_we     (rg_code_we),
      .rg_code_valid  (rg_code_valid),
      .dt_retrain_req (dt_retrain_req),
      .cm_sw_req      (cm_sw_req),
      .cm_sw_cs       (cm_sw_cs),
      .cm_sw_old_ratio(cm_sw_old_ratio),
      .cm_sw_new_ratio(cm_sw_new_ratio),
      .tr_sw_done     (tr_sw_done),
      .pm_vf_req      (pm_vf_req),
      .tr_vf_done     (tr_vf_done),
      .tr_vf_fail     (tr_vf_fail),
      .tr_vf_bad      (tr_vf_bad),
      .pm_block       (pm_block),
      .pm_hold        (pm_hold),
      .pm_close       (pm_close),
      .pd_en          (pd_en),
      .pd_last_code   (pd_last_code),
      .dt_ref_busy    (dt_ref_busy),
      .dt_applied     (dt_applied),
      .dt_ref_answer  (dt_ref_answer),
      .dt_strobe      (dt_strobe),
      .dt_deskew      (dt_deskew),
      .dt_valid       (dt_valid),
      .dt_early       (dt_early),
      .dt_late        (dt_late),
      .dt_probe_code_e(dt_probe_code_e),
      .dt_probe_code_l(dt_probe_code_l),
      .dt_early_fx    (dt_early_fx),
      .dt_late_fx     (dt_late_fx),
      .dt_kref_e      (dt_kref_e),
      .dt_kref_l      (dt_kref_l),
      .dt_kref_ok     (dt_kref_ok),
      .dt_frac        (dt_frac),
      .dt_width       (dt_width),
      .dt_align       (dt_align),
      .dt_drift       (dt_drift),
      .dt_pending     (dt_pending),
      .tr_ts_we       (tr_ts_we),
      .tr_ts_idx      (tr_ts_idx),
      .tr_ts_wdata    (tr_ts_wdata),
      .tr_ts_ridx     (tr_ts_ridx),
      .ts_rdata       (ts_rdata),
      .tr_ld_valid    (tr_ld_valid),
      .tr_ld_cs       (tr_ld_cs),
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
      .tr_invalidate  (tr_invalidate),
      .tr_op_valid    (tr_op_valid),
      .tr_op_ready    (tr_op_ready),
      .tr_op_cs       (tr_op_cs),
      .tr_op_short    (tr_op_short),
      .tr_op_strobe   (tr_op_strobe),
      .tr_op_deskew   (tr_op_deskew),
      .tr_cmp_shift   (tr_cmp_shift),
      .tr_ck_force    (tr_ck_force),
      .tr_ck_ratio    (tr_ck_ratio),
      .tr_res_valid   (tr_res_valid),
      .tr_res_fail    (tr_res_fail),
      .tr_res_pass    (tr_res_pass),
      .tr_res_timeout (tr_res_timeout),
      .tr_res_bad     (tr_res_bad),
      .sq_pat_start   (sq_pat_start),
      .phy_ck_en      (phy_ck_en),
      .phy_rx_valid   (phy_rx_valid),
      .tr_hold        (tr_hold),
      .tr_lock        (tr_lock),
      .tr_block       (tr_block),
      .tr_busy        (tr_busy),
      .tr_done        (tr_done),
      .tr_fail        (tr_fail),
      .tr_cs          (tr_cs),
      .tr_reason      (tr_reason),
      .tr_verified    (tr_verified),
      .tr_retrained   (tr_retrained),
      .tr_taps_ck     (tr_taps_ck),
      .tr_early       (tr_early),
      .tr_late        (tr_late),
      .tr_centre      (tr_centre),
      .tr_rxdly_we    (tr_rxdly_we),
      .tr_rxdly       (tr_rxdly)
  );

  // DRIFT TRACKER
  // A burst boundary is the cycle both CS# are high again after a burst.
  wire ch_cs_high = &phy_cs_n;
  wire ch_boundary = ch_cs_high && !ch_cs_high_q;
  wire ch_idle_slot = sc_idle && !ma_busy && !mt_valid && !pm_op_valid && !tr_busy[0] &&
      !tr_busy[1];

  // REFERENCE REQUESTS IN FLIGHT
  // A request counts from the cycle it is raised to three cycles after its answer, by when
  // the tracker shows the pending offset the answer gives.
  integer k;
  reg [CS_PER_CH-1:0] ch_ref_out_q;
  reg [2*CS_PER_CH-1:0] ch_ref_tail_q;
  wire ch_ref_grant = dt_pd_req && pd_req_ready;
  wire ch_ref_reply = pd_en && pd_valid && pd_src && (pd_ch == ch_id);
  assign dt_ref_answer = ch_ref_reply ? (pd_tag ? 2'b10 : 2'b01) : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_cs_high_q  <= 1'b1;
      ch_ref_out_q  <= {CS_PER_CH{1'b0}};
      ch_ref_tail_q <= {(2 * CS_PER_CH) {1'b0}};
    end else begin
      ch_cs_high_q <= ch_cs_high;
      for (k = 0; k < CS_PER_CH; k = k + 1) begin
        if (dt_ref_answer[k] || !pd_en) begin
          ch_ref_out_q[k] <= 1'b0;
        end else if (ch_ref_grant && (dt_pd_tag == k[0])) begin
          ch_ref_out_q[k] <= 1'b1;
        end
        if (dt_ref_answer[k]) begin
          ch_ref_tail_q[2*k+:2] <= 2'd3;
        end else if (ch_ref_tail_q[2*k+:2] != 2'd0) begin
          ch_ref_tail_q[2*k+:2] <= ch_ref_tail_q[2*k+:2] - 1'b1;
        end
      end
    end
  end

  wire [CS_PER_CH-1:0] ch_ref_asking = dt_pd_req ? (dt_pd_tag ? 2'b10 : 2'b01) : 2'b00;
  wire [CS_PER_CH-1:0] ch_ref_tail = {ch_ref_tail_q[3:2] != 2'd0, ch_ref_tail_q[1:0] != 2'd0};
  assign dt_ref_busy = ch_ref_asking | ch_ref_out_q | ch_ref_tail;

  // LIVE VALID CLEAR
  // A CS left unusable by training gets VALID 0 through the tracker's firmware code load,
  // carrying the CS's own live codes. A register write goes first, and one to the same CS
  // replaces the clear. The tracker applies the load one cycle after taking it, so a
  // predicted tap taken in that cycle would be undone. That tap shows as a strobe change in
  // the next cycle, and the load is then sent again with the moved strobe.
  reg [CS_PER_CH-1:0] ch_inval_q;
  reg ch_inval_sent_q;
  reg ch_inval_cs_q;
  reg [STROBE_W-1:0] ch_inval_strobe_q;
  wire ch_inval_retry = ch_inval_sent_q && !(|rg_code_we) &&
      (dt_strobe[ch_inval_cs_q*STROBE_W+:STROBE_W] != ch_inval_strobe_q);
  wire ch_inval_go = ch_inval_retry || ((|ch_inval_q) && !(|rg_code_we));
  wire ch_inval_cs = ch_inval_retry ? ch_inval_cs_q : !ch_inval_q[0];
  wire [CS_PER_CH-1:0] ch_code_we = ch_inval_go ? (ch_inval_cs ? 2'b10 : 2'b01) : rg_code_we;
  wire [STROBE_W-1:0] ch_code_strobe = ch_inval_go ?
      dt_strobe[ch_inval_cs*STROBE_W+:STROBE_W] : rg_code_strobe;
  wire [DESKEW_BUS_W-1:0] ch_code_deskew = ch_inval_go ?
      dt_deskew[ch_inval_cs*DESKEW_BUS_W+:DESKEW_BUS_W] : rg_code_deskew;
  wire ch_code_valid = ch_inval_go ? 1'b0 : rg_code_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_inval_q <= {CS_PER_CH{1'b0}};
      ch_inval_sent_q <= 1'b0;
      ch_inval_cs_q <= 1'b0;
      ch_inval_strobe_q <= {STROBE_W{1'b0}};
    end else begin
      ch_inval_q <= (ch_inval_q | tr_invalidate) & ~rg_code_we &
          ~((ch_inval_go && !ch_inval_retry) ? (ch_inval_cs ? 2'b10 : 2'b01) : 2'b00);
      ch_inval_sent_q <= ch_inval_go && !ch_inval_retry;
      if (ch_inval_go) begin
        ch_inval_cs_q <= ch_inval_cs;
        ch_inval_strobe_q <= ch_code_strobe;
      end
    end
  end

  els_trk u_trk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ch_id                (ch_id),
      .cfg_en               (cfg_en),
      .cfg_trk_en           (cfg_trk_en),
      .cfg_trk_auto         (cfg_trk_auto),
      .cfg_trk_period       (cfg_trk_period),
      .cfg_trk_starve       (cfg_trk_starve),
      .cfg_trk_min_eye      (cfg_trk_min_eye),
      .cfg_trk_acq_shift    (cfg_trk_acq_shift),
      .cfg_trk_pos_shift    (cfg_trk_pos_shift),
      .cfg_trk_rate_shift   (cfg_trk_rate_shift),
      .cfg_trk_width_shift  (cfg_trk_width_shift),
      .cfg_trk_acq_len      (cfg_trk_acq_len),
      .cfg_trk_acq_pos_shift(cfg_trk_acq_pos_shift),
      .cfg_trk_acq_thresh   (cfg_trk_acq_thresh),
      .cfg_trk_acq_run      (cfg_trk_acq_run),
      .cfg_trk_acq_settle   (cfg_trk_acq_settle),
      .cfg_trk_acq_starve   (cfg_trk_acq_starve),
      .cfg_trk_sleep_cap    (cfg_trk_sleep_cap),
      .pd_en                (pd_en),
      .pd_valid             (pd_valid),
      .pd_src               (pd_src),
      .pd_ch                (pd_ch),
      .pd_tag               (pd_tag),
      .pd_code              (pd_code),
      .pd_value             (pd_value),
      .pd_reload            (pd_reload),
      .pd_last_code         (pd_last_code),
      .dt_pd_req            (dt_pd_req),
      .dt_pd_tag            (dt_pd_tag),
      .dt_pd_code           (dt_pd_code),
      .pd_req_ready         (pd_req_ready),
      .rg_code_we           (ch_code_we),
      .rg_code_strobe       (ch_code_strobe),
      .rg_code_deskew       (ch_code_deskew),
      .rg_code_valid        (ch_code_valid),
      .tr_ld_valid          (tr_ld_valid),
      .tr_ld_cs             (tr_ld_cs),
      .tr_ld_shift          (tr_ld_shift),
      .tr_ld_strobe         (tr_ld_strobe),
      .tr_ld_deskew         (tr_ld_deskew),
      .tr_ld_align          (tr_ld_align),
      .tr_ld_drift_add      (tr_ld_drift_add),
      .tr_ld_frac           (tr_ld_frac),
      .tr_ld_width          (tr_ld_width),
      .tr_ld_kref_e         (tr_ld_kref_e),
      .tr_ld_kref_l         (tr_ld_kref_l),
      .tr_ld_kref_ok        (tr_ld_kref_ok),
      .tr_ld_move           (tr_ld_move),
      .pm_block             (pm_block | {CS_PER_CH{pm_close}}),
      .pm_apply             (pm_apply | tr_apply),
      .ch_idle_slot         (ch_idle_slot),
      .ch_boundary          (ch_boundary),
      .dt_op_valid          (dt_op_valid),
      .dt_op_ready          (dt_op_ready),
      .dt_op_cs             (dt_op_cs),
      .dt_op_strobe         (dt_op_strobe),
      .dt_op_deskew         (dt_op_deskew),
      .dt_res_valid         (dt_res_valid),
      .dt_res_pass          (dt_res_pass),
      .dt_res_bad           (dt_res_bad),
      .dt_strobe            (dt_strobe),
      .dt_deskew            (dt_deskew),
      .dt_valid             (dt_valid),
      .dt_tracked           (dt_tracked),
      .dt_early             (dt_early),
      .dt_late              (dt_late),
      .dt_probe_code_e      (dt_probe_code_e),
      .dt_probe_code_l      (dt_probe_code_l),
      .dt_early_fx          (dt_early_fx),
      .dt_late_fx           (dt_late_fx),
      .dt_kref_e            (dt_kref_e),
      .dt_kref_l            (dt_kref_l),
      .dt_kref_ok           (dt_kref_ok),
      .dt_offset            (dt_offset),
      .dt_acq               (dt_acq),
      .dt_frac              (dt_frac),
      .dt_width             (dt_width),
      .dt_rate              (dt_rate),
      .dt_align             (dt_align),
      .dt_pending           (dt_pending),
      .dt_applied           (dt_applied),
      .dt_moving            (dt_moving),
      .dt_drift             (dt_drift),
      .dt_probes            (dt_probes),
      .dt_fails             (dt_fails),
      .dt_starved           (dt_starved),
      .dt_err               (dt_err),
      .dt_retrain_req       (dt_retrain_req)
  );

  // TRAFFIC TIMEOUT
  // A pattern read reports its timeout to its requester, so ERR.TIMEOUT counts traffic only. A
  // burst opens only after the read path has drained, so the kind of the last accepted op is
  // the kind of the burst that timed out.
  reg ch_pat_burst_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_pat_burst_q <= 1'b0;
    end else if (sc_op_valid && sq_op_ready) begin
      ch_pat_burst_q <= (sc_op_kind == OP_PAT);
    end
  end

  assign timeout_evt = rp_timeout && !ch_pat_burst_q;
  assign ch_idle = sc_idle;

endmodule
