// APB4 register block: CS configuration and commit, templates, training, stored sets, tracker, predictor and power.
module els_regs (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    rg_cs_base,
    rg_cs_size_lg,
    rg_cs_en,
    rg_cs_var_lat,
    rg_cs_lat,
    rg_cs_wrap_mode,
    rg_cs_wrap_lg,
    rg_cs_ck_div,
    rg_cs_page_lg,
    rg_cs_cs_max,
    rg_cs_hmin,
    rg_cs_timeout,
    rg_cs_wake_pulse,
    rg_cs_wake_time,
    rg_ch_rxdly,
    rg_pf_depth,
    rg_wr_age,
    rg_wr_wmark,
    rg_pattern,
    rg_hold,
    rg_wr_hold,
    sp_wr_open,
    ch_idle,
    rg_xip_flush,
    rg_mt_valid,
    ch_mt_ready,
    rg_mt_kind,
    rg_mt_cs,
    rg_mt_tmpl,
    ch_mt_done,
    ch_timeout_evt,
    ch_tt_idx,
    rg_tt_entry,
    dt_strobe,
    dt_deskew,
    dt_valid,
    dt_tracked,
    dt_early,
    dt_late,
    dt_pending,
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
    rg_code_we,
    rg_code_strobe,
    rg_code_deskew,
    rg_code_valid,
    rg_trk_period,
    rg_trk_starve,
    rg_trk_min_eye,
    rg_trk_auto,
    rg_trk_en,
    rg_trk_acq_shift,
    rg_trk_pos_shift,
    rg_trk_rate_shift,
    rg_trk_width_shift,
    rg_trk_acq_len,
    rg_trk_acq_pos_shift,
    rg_trk_acq_thresh,
    rg_trk_acq_run,
    rg_trk_acq_settle,
    rg_trk_acq_starve,
    rg_trk_sleep_cap,
    rg_allow_share,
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
    tr_ts_we,
    tr_ts_idx,
    tr_ts_wdata,
    tr_ts_ridx,
    ts_rdata,
    cm_sw_req,
    cm_sw_cs,
    cm_sw_old_ratio,
    cm_sw_new_ratio,
    tr_sw_done,
    rg_pwr_mode,
    rg_pwr_hold,
    pm_close,
    pm_ack,
    pm_state,
    pm_retrained,
    pm_vf_fail_evt,
    pm_wake_err_evt,
    cm_wake_req,
    cm_wake_verify,
    pm_wake_done,
    rg_pd_en,
    rg_pd_we,
    rg_pd_re,
    rg_pd_addr,
    rg_pd_wdata,
    pd_rdata,
    pd_valid,
    pd_src,
    pd_code,
    pd_value
);

  `include "els_defs.vh"
  `include "els_regmap.vh"

  input wire clk;
  input wire rst_n;

  // APB4
  input wire [APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // ACTIVE PER-CS CONFIGURATION
  output wire [NUM_CS*BASE_W-1:0] rg_cs_base;
  output wire [NUM_CS*SIZE_LG_W-1:0] rg_cs_size_lg;
  output wire [NUM_CS-1:0] rg_cs_en;
  output wire [NUM_CS-1:0] rg_cs_var_lat;
  output wire [NUM_CS*LAT_W-1:0] rg_cs_lat;
  output wire [NUM_CS-1:0] rg_cs_wrap_mode;
  output wire [NUM_CS*WRAP_LG_W-1:0] rg_cs_wrap_lg;
  output wire [NUM_CS-1:0] rg_cs_ck_div;
  output wire [NUM_CS*PAGE_LG_W-1:0] rg_cs_page_lg;
  output wire [NUM_CS*CS_MAX_W-1:0] rg_cs_cs_max;
  output wire [NUM_CS*CS_HMIN_W-1:0] rg_cs_hmin;
  output wire [NUM_CS*TIMEOUT_W-1:0] rg_cs_timeout;
  output wire [NUM_CS*WAKE_PULSE_W-1:0] rg_cs_wake_pulse;
  output wire [NUM_CS*WAKE_TIME_W-1:0] rg_cs_wake_time;

  // GLOBAL SETTINGS
  output wire [NUM_CH*RXDLY_W-1:0] rg_ch_rxdly;
  output wire [PF_DEPTH_W-1:0] rg_pf_depth;
  output wire [AGE_W-1:0] rg_wr_age;
  output wire [QUEUE_CNT_W-1:0] rg_wr_wmark;
  output wire [127:0] rg_pattern;

  // COMMIT DRAIN
  output wire [NUM_CH-1:0] rg_hold;
  output wire [NUM_CH-1:0] rg_wr_hold;
  input wire [NUM_CH-1:0] sp_wr_open;
  input wire [NUM_CH-1:0] ch_idle;

  // XIP LINES FROM THE OLD ADDRESS MAP
  output wire rg_xip_flush;

  // MAINTENANCE OPS PER CHANNEL
  output wire [NUM_CH-1:0] rg_mt_valid;
  input wire [NUM_CH-1:0] ch_mt_ready;
  output wire [NUM_CH*OP_KIND_W-1:0] rg_mt_kind;
  output wire [NUM_CH-1:0] rg_mt_cs;
  output wire [NUM_CH*TMPL_IDX_W-1:0] rg_mt_tmpl;
  input wire [NUM_CH-1:0] ch_mt_done;

  // EVENTS
  input wire [NUM_CH-1:0] ch_timeout_evt;

  // TEMPLATE READS, ENTRY ONE CYCLE AFTER THE INDEX
  input wire [NUM_CH*TMPL_IDX_W-1:0] ch_tt_idx;
  output wire [NUM_CH*TMPL_ENTRY_W-1:0] rg_tt_entry;

  // TRACKER STATE PER CS
  input wire [NUM_CS*STROBE_W-1:0] dt_strobe;
  input wire [NUM_CS*DESKEW_BUS_W-1:0] dt_deskew;
  input wire [NUM_CS-1:0] dt_valid;
  input wire [NUM_CS-1:0] dt_tracked;
  input wire [NUM_CS*EYE_W-1:0] dt_early;
  input wire [NUM_CS*EYE_W-1:0] dt_late;
  input wire [NUM_CS*PRED_W-1:0] dt_pending;
  input wire [NUM_CS*DRIFT_W-1:0] dt_drift;
  input wire [NUM_CS*TRK_CNT_W-1:0] dt_probes;
  input wire [NUM_CS*TRK_CNT_W-1:0] dt_fails;
  input wire [NUM_CS*TRK_CNT_W-1:0] dt_starved;
  input wire [NUM_CS-1:0] dt_err;
  input wire [NUM_CS*TRK_RATE_W-1:0] dt_rate;
  input wire [NUM_CS*EDGE_FX_W-1:0] dt_kref_e;
  input wire [NUM_CS*EDGE_FX_W-1:0] dt_kref_l;
  input wire [NUM_CS*2-1:0] dt_kref_ok;
  input wire [NUM_CS*TRKE_OFFSET_W-1:0] dt_offset;
  input wire [NUM_CS-1:0] dt_acq;

  // PROBE ALLOWANCE PER CHANNEL
  output wire [NUM_CH*ALLOW_SHARE_W-1:0] rg_allow_share;
  input wire [NUM_CH*ALLOW_LEVEL_W-1:0] ma_allow_level;

  // FIRMWARE CODE LOADS, ONE CS AT A TIME
  output wire [NUM_CS-1:0] rg_code_we;
  output wire [STROBE_W-1:0] rg_code_strobe;
  output wire [DESKEW_BUS_W-1:0] rg_code_deskew;
  output wire rg_code_valid;

  // TRACKER SETTINGS PER CS
  output wire [NUM_CS*TRK_PERIOD_W-1:0] rg_trk_period;
  output wire [NUM_CS*TRK_STARVE_W-1:0] rg_trk_starve;
  output wire [NUM_CS*EYE_W-1:0] rg_trk_min_eye;
  output wire [NUM_CS-1:0] rg_trk_auto;
  output wire [NUM_CS-1:0] rg_trk_en;
  output wire [NUM_CS*TRK_ACQ_SHIFT_W-1:0] rg_trk_acq_shift;
  output wire [NUM_CS*TRK_POS_SHIFT_W-1:0] rg_trk_pos_shift;
  output wire [NUM_CS*TRK_RATE_SHIFT_W-1:0] rg_trk_rate_shift;
  output wire [NUM_CS*TRK_WIDTH_SHIFT_W-1:0] rg_trk_width_shift;
  output wire [NUM_CS*TRK_ACQ_LEN_W-1:0] rg_trk_acq_len;
  output wire [NUM_CS*TRK_POS_SHIFT_W-1:0] rg_trk_acq_pos_shift;
  output wire [NUM_CS*TRK_ACQ_THRESH_W-1:0] rg_trk_acq_thresh;
  output wire [NUM_CS*TRK_ACQ_RUN_W-1:0] rg_trk_acq_run;
  output wire [NUM_CS*TRK_ACQ_SETTLE_W-1:0] rg_trk_acq_settle;
  output wire [NUM_CS*TRK_ACQ_STARVE_W-1:0] rg_trk_acq_starve;
  output wire [NUM_CS*TRK_SLEEP_CAP_W-1:0] rg_trk_sleep_cap;

  // TRAINING, PER CS AND PER CHANNEL
  output wire [NUM_CS-1:0] rg_tr_start;
  input wire [NUM_CS-1:0] tr_busy;
  input wire [NUM_CH-1:0] tr_done;
  input wire [NUM_CH-1:0] tr_fail;
  input wire [NUM_CH-1:0] tr_cs;  // local CS of the outcome
  input wire [NUM_CH*REASON_W-1:0] tr_reason;
  input wire [NUM_CH-1:0] tr_verified;
  input wire [NUM_CH-1:0] tr_retrained;
  input wire [NUM_CH*TAPS_CK_W-1:0] tr_taps_ck;
  input wire [NUM_CH*EYE_W-1:0] tr_early;
  input wire [NUM_CH*EYE_W-1:0] tr_late;
  input wire [NUM_CH*EYE_W-1:0] tr_centre;
  input wire [NUM_CH-1:0] tr_rxdly_we;
  input wire [NUM_CH*RXDLY_W-1:0] tr_rxdly;

  // STORED SETS, PORTS PER CHANNEL
  input wire [NUM_CH-1:0] tr_ts_we;
  input wire [NUM_CH*2-1:0] tr_ts_idx;
  input wire [NUM_CH*TSET_W-1:0] tr_ts_wdata;
  input wire [NUM_CH*2-1:0] tr_ts_ridx;
  output wire [NUM_CH*TSET_W-1:0] ts_rdata;

  // RATIO SWITCH PER CHANNEL
  output wire [NUM_CH-1:0] cm_sw_req;
  output wire [NUM_CH-1:0] cm_sw_cs;
  output wire [NUM_CH-1:0] cm_sw_old_ratio;
  output wire [NUM_CH-1:0] cm_sw_new_ratio;
  input wire [NUM_CH-1:0] tr_sw_done;

  // POWER MANAGER
  output wire [NUM_CS-1:0] rg_pwr_mode;
  output wire [PWR_HOLD_W-1:0] rg_pwr_hold;
  input wire pm_close;
  input wire pm_ack;
  input wire [NUM_CS*PWR_STATE_W-1:0] pm_state;
  input wire [NUM_CS-1:0] pm_retrained;
  input wire [NUM_CS-1:0] pm_vf_fail_evt;
  input wire [NUM_CS-1:0] pm_wake_err_evt;
  output wire [NUM_CS-1:0] cm_wake_req;
  output wire [NUM_CS-1:0] cm_wake_verify;
  input wire [NUM_CS-1:0] pm_wake_done;

  // PREDICTOR
  output wire rg_pd_en;
  output wire rg_pd_we;
  output wire rg_pd_re;
  output wire [PD_ADDR_W-1:0] rg_pd_addr;
  output wire [APB_DATA_W-1:0] rg_pd_wdata;
  input wire [APB_DATA_W-1:0] pd_rdata;  // two cycles after rg_pd_re, held
  input wire pd_valid;
  input wire pd_src;
  input wire [TEMP_W-1:0] pd_code;
  input wire [PRED_W-1:0] pd_value;

  localparam integer CFG_WORDS = 5;  // BASE, CFG, TIMING, WAKE_PULSE, WAKE_TIME
  localparam integer CFG_VEC_W = CFG_WORDS * APB_DATA_W;
  localparam integer BASE_OFS = 0;
  localparam integer CFG_OFS = APB_DATA_W;
  localparam integer TIM_OFS = 2 * APB_DATA_W;
  localparam integer WAKE_PULSE_OFS = 3 * APB_DATA_W;
  localparam integer WAKE_TIME_OFS = 4 * APB_DATA_W;
  localparam integer REGION_LSB = AXI_ADDR_W - BASE_W;
  localparam integer MAP_W = BASE_W + SIZE_LG_W + 1;  // BASE, SIZE_LG, EN
  localparam integer CS_REG_W = 4;
  localparam [CS_REG_W-1:0] CS_REG_LAST = 4'd10;  // TR_EYE

  // PPROT carries no meaning for this block
  wire rg_unused_pprot = ^pprot;

  // ADDRESS DECODE
  wire [CS_IDX_W-1:0] rg_addr_cs = paddr[7:6];
  wire [CS_REG_W-1:0] rg_addr_cs_reg = paddr[5:2];
  wire rg_in_cs = (paddr[APB_ADDR_W-1:8] == REG_CS_BASE[APB_ADDR_W-1:8]) &
      (rg_addr_cs_reg <= CS_REG_LAST);
  wire rg_in_pd_tab = (paddr >= REG_PRED_CELL1) & (paddr < REG_PRED_END);
  wire rg_in_glb;
  wire rg_in_tab;
  wire rg_mapped = rg_in_glb | rg_in_cs | rg_in_tab | rg_in_pd_tab;

  // READ DECODE, FROM THE ADDRESS HELD SINCE THE SETUP PHASE
  wire [APB_ADDR_W-1:2] rg_rd_addr;
  wire [APB_ADDR_W-1:0] rg_rd_byte_addr = {rg_rd_addr, 2'b00};
  wire [CS_IDX_W-1:0] rg_rd_cs = rg_rd_addr[7:6];
  wire [CS_REG_W-1:0] rg_rd_cs_reg = rg_rd_addr[5:2];
  wire rg_rd_in_cs = (rg_rd_addr[APB_ADDR_W-1:8] == REG_CS_BASE[APB_ADDR_W-1:8]) &
      (rg_rd_cs_reg <= CS_REG_LAST);
  wire rg_rd_in_pd_tab = (rg_rd_byte_addr >= REG_PRED_CELL1) & (rg_rd_byte_addr < REG_PRED_END);
  wire rg_rd_in_glb;
  wire rg_rd_in_tab;
  wire rg_rd_mapped = rg_rd_in_glb | rg_rd_in_cs | rg_rd_in_tab | rg_rd_in_pd_tab;

  // APB PHASES
  wire rg_wr;
  wire rg_wr_err;
  wire rg_pd_re_s;
  wire rg_mnt_refuse;

  // A table access while the predictor runs is an error, and a table entry is written whole
  wire rg_pd_tab_err = rg_in_pd_tab & (rg_pd_en | (pwrite & (pstrb != 4'hF)));
  wire rg_pd_tab_rd = rg_in_pd_tab & ~pwrite & ~rg_pd_en;
  wire rg_rd_pd_tab_err = rg_rd_in_pd_tab & rg_pd_en;
  wire rg_rd_pd_tab_rd = rg_rd_in_pd_tab & ~rg_pd_en;

  // TRAINING OUTCOMES PER CS
  wire [NUM_CS-1:0] rg_tr_done_cs;
  wire [NUM_CS-1:0] rg_tr_fail_cs;
  wire [NUM_CS-1:0] rg_tr_verified_cs;
  wire [NUM_CS-1:0] rg_tr_retrained_cs;
  wire [NUM_CS-1:0] rg_tr_refuse;  // start for a disabled CS
  wire [NUM_CS-1:0] rg_tr_end = rg_tr_done_cs | rg_tr_fail_cs | rg_tr_refuse;

  // CHIP SELECT BLOCKS
  wire [NUM_CS*CFG_VEC_W-1:0] rg_shadow_cfg;
  wire [NUM_CS*CFG_VEC_W-1:0] rg_active_cfg;
  wire [NUM_CS*APB_DATA_W-1:0] rg_cs_rd_data;
  wire [NUM_CS-1:0] rg_apply;
  wire [CFG_VEC_W-1:0] rg_apply_cfg;
  wire [NUM_CS*MAP_W-1:0] rg_active_map;
  wire [NUM_CS*STROBE_W-1:0] rg_cs_code_strobe;
  wire [NUM_CS*DESKEW_BUS_W-1:0] rg_cs_code_deskew;
  wire [NUM_CS-1:0] rg_cs_code_valid;
  wire [NUM_CS-1:0] rg_pending;

  genvar cs;
  generate
    for (cs = 0; cs < NUM_CS; cs = cs + 1) begin : g_cs
      localparam integer CH = cs / CS_PER_CH;
      localparam integer LOCAL = cs % CS_PER_CH;

      // OUTCOME OF THIS CS FROM ITS CHANNEL
      wire mine = (tr_cs[CH] == LOCAL[0]);
      assign rg_tr_done_cs[cs] = tr_done[CH] & mine;
      assign rg_tr_fail_cs[cs] = tr_fail[CH] & mine;
      assign rg_tr_verified_cs[cs] = tr_verified[CH];
      assign rg_tr_retrained_cs[cs] = tr_retrained[CH];

      els_regs_cs u_cs (
          .clk           (clk),
          .rst_n         (rst_n),
          .cs_wr_en      (rg_wr & rg_in_cs & (rg_addr_cs == cs)),
          .cs_wr_reg     (rg_addr_cs_reg),
          .cs_wr_data    (pwdata),
          .cs_wr_strb    (pstrb),
          .cs_rd_reg     (rg_rd_cs_reg),
          .cs_rd_data    (rg_cs_rd_data[cs*APB_DATA_W+:APB_DATA_W]),
          .cs_apply      (rg_apply[cs]),
          .cs_apply_cfg  (rg_apply_cfg),
          .cs_shadow_cfg (rg_shadow_cfg[cs*CFG_VEC_W+:CFG_VEC_W]),
          .cs_active_cfg (rg_active_cfg[cs*CFG_VEC_W+:CFG_VEC_W]),
          .dt_strobe     (dt_strobe[cs*STROBE_W+:STROBE_W]),
          .dt_deskew     (dt_deskew[cs*DESKEW_BUS_W+:DESKEW_BUS_W]),
          .dt_valid      (dt_valid[cs]),
          .cs_code_we    (rg_code_we[cs]),
          .cs_code_strobe(rg_cs_code_strobe[cs*STROBE_W+:STROBE_W]),
          .cs_code_deskew(rg_cs_code_deskew[cs*DESKEW_BUS_W+:DESKEW_BUS_W]),
          .cs_code_valid (rg_cs_code_valid[cs]),
          .tr_busy       (tr_busy[cs]),
          .tr_end        (rg_tr_end[cs]),
          .tr_ok         (rg_tr_done_cs[cs]),
          .tr_reason     (rg_tr_refuse[cs] ? TR_NOT_READY : tr_reason[CH*REASON_W+:REASON_W]),
          .tr_verified   (rg_tr_verified_cs[cs] & ~rg_tr_refuse[cs]),
          .tr_retrained  (rg_tr_retrained_cs[cs] & ~rg_tr_refuse[cs]),
          .tr_taps_ck    (tr_taps_ck[CH*TAPS_CK_W+:TAPS_CK_W]),
          .tr_early      (tr_early[CH*EYE_W+:EYE_W]),
          .tr_late       (tr_late[CH*EYE_W+:EYE_W]),
          .tr_centre     (tr_centre[CH*EYE_W+:EYE_W])
      );

      // ACTIVE FIELDS
      wire [CFG_VEC_W-1:0] act = rg_active_cfg[cs*CFG_VEC_W+:CFG_VEC_W];
      assign rg_cs_base[cs*BASE_W+:BASE_W] = act[BASE_OFS+REGION_LSB+:BASE_W];
      assign rg_cs_en[cs] = act[CFG_OFS+CFG_EN];
      assign rg_cs_var_lat[cs] = act[CFG_OFS+CFG_VAR_LAT];
      assign rg_cs_wrap_mode[cs] = act[CFG_OFS+CFG_WRAP_MODE];
      assign rg_cs_ck_div[cs] = act[CFG_OFS+CFG_CK_DIV];
      assign rg_cs_lat[cs*LAT_W+:LAT_W] = act[CFG_OFS+CFG_LAT_LSB+:LAT_W];
      assign rg_cs_wrap_lg[cs*WRAP_LG_W+:WRAP_LG_W] = act[CFG_OFS+CFG_WRAP_LG_LSB+:WRAP_LG_W];
      assign rg_cs_size_lg[cs*SIZE_LG_W+:SIZE_LG_W] = act[CFG_OFS+CFG_SIZE_LG_LSB+:SIZE_LG_W];
      assign rg_cs_page_lg[cs*PAGE_LG_W+:PAGE_LG_W] = act[CFG_OFS+CFG_PAGE_LG_LSB+:PAGE_LG_W];
      assign rg_cs_cs_max[cs*CS_MAX_W+:CS_MAX_W] = act[TIM_OFS+TIM_CS_MAX_LSB+:CS_MAX_W];
      assign rg_cs_hmin[cs*CS_HMIN_W+:CS_HMIN_W] = act[TIM_OFS+TIM_HMIN_LSB+:CS_HMIN_W];
      assign rg_cs_timeout[cs*TIMEOUT_W+:TIMEOUT_W] = act[TIM_OFS+TIM_TIMEOUT_LSB+:TIMEOUT_W];
      assign rg_active_map[cs*MAP_W+:MAP_W] = {
        rg_cs_base[cs*BASE_W+:BASE_W], rg_cs_size_lg[cs*SIZE_LG_W+:SIZE_LG_W], rg_cs_en[cs]
      };

      // The wake of an enabling commit uses the values being committed, which are
      // not active until the apply that follows the wake.
      assign rg_cs_wake_pulse[cs*WAKE_PULSE_W+:WAKE_PULSE_W] = cm_wake_req[cs] ?
          rg_apply_cfg[WAKE_PULSE_OFS+:WAKE_PULSE_W] : act[WAKE_PULSE_OFS+:WAKE_PULSE_W];
      assign rg_cs_wake_time[cs*WAKE_TIME_W+:WAKE_TIME_W] = cm_wake_req[cs] ?
          rg_apply_cfg[WAKE_TIME_OFS+:WAKE_TIME_W] : act[WAKE_TIME_OFS+:WAKE_TIME_W];
    end
  endgenerate

  // FIRMWARE CODE LOAD, ONLY THE ADDRESSED CS WRITES
  assign rg_code_strobe = rg_cs_code_strobe[rg_addr_cs*STROBE_W+:STROBE_W];
  assign rg_code_deskew = rg_cs_code_deskew[rg_addr_cs*DESKEW_BUS_W+:DESKEW_BUS_W];
  assign rg_code_valid  = rg_cs_code_valid[rg_addr_cs];

  // COMMIT AND MAINTENANCE OPS
  wire [NUM_CS-1:0] rg_send;
  wire [NUM_CS-1:0] rg_refused;
  wire [NUM_CS-1:0] rg_train;
  wire [CS_IDX_W-1:0] rg_mnt_cs;
  wire [OP_KIND_W-1:0] rg_mnt_kind;
  wire [TMPL_IDX_W-1:0] rg_mnt_tmpl;
  wire rg_mnt_busy;

  wire [CS_IDX_W-1:0] rg_mnt_next_cs;
  wire [OP_KIND_W-1:0] rg_mnt_next_kind;
  wire [TMPL_IDX_W-1:0] rg_mnt_next_tmpl;
  wire rg_mnt_start;
  wire rg_commit_wr;

  wire [TSET_NUM-1:0] rg_ts_valid;
  wire [NUM_CS-1:0] rg_sw_checked;

  // Firmware codes carry no edge estimates and are taken as they are, so an enable
  // verifies only codes that came from a training or a set load.
  wire [NUM_CS-1:0] rg_codes_checked = dt_valid & dt_tracked;

  els_regs_commit u_commit (
      .clk             (clk),
      .rst_n           (rst_n),
      .cm_wr_en        (rg_commit_wr),
      .cm_wr_cs        (pwdata[COMMIT_CS_LSB+:NUM_CS]),
      .cm_wr_send      (pwdata[COMMIT_SEND_LSB+:NUM_CS] & {NUM_CS{pstrb[1]}}),
      .cm_pending      (rg_pending),
      .cm_send         (rg_send),
      .cs_shadow_cfg   (rg_shadow_cfg),
      .cs_active_map   (rg_active_map),
      .cs_active_ck_div(rg_cs_ck_div),
      .cs_tr_busy      (tr_busy | rg_train),
      .pm_close        (pm_close),
      .pm_ack          (pm_ack),
      .pm_state        (pm_state),
      .cs_live_valid   (rg_codes_checked),
      .cm_wake_req     (cm_wake_req),
      .cm_wake_verify  (cm_wake_verify),
      .pm_wake_done    (pm_wake_done),
      .cm_sw_req       (cm_sw_req),
      .cm_sw_cs        (cm_sw_cs),
      .cm_sw_old_ratio (cm_sw_old_ratio),
      .cm_sw_new_ratio (cm_sw_new_ratio),
      .tr_sw_done      (tr_sw_done),
      .ts_valid        (rg_ts_valid),
      .cm_sw_checked   (rg_sw_checked),
      .cm_apply        (rg_apply),
      .cm_apply_cfg    (rg_apply_cfg),
      .cm_refused      (rg_refused),
      .cm_remap        (rg_xip_flush),
      .mn_wr_en        (rg_mnt_start),
      .mn_wr_cs        (rg_mnt_next_cs),
      .mn_wr_kind      (rg_mnt_next_kind),
      .mn_wr_tmpl      (rg_mnt_next_tmpl),
      .mn_cs           (rg_mnt_cs),
      .mn_kind         (rg_mnt_kind),
      .mn_tmpl         (rg_mnt_tmpl),
      .mn_busy         (rg_mnt_busy),
      .rg_hold         (rg_hold),
      .rg_wr_hold      (rg_wr_hold),
      .sp_wr_open      (sp_wr_open),
      .ch_idle         (ch_idle),
      .rg_mt_valid     (rg_mt_valid),
      .ch_mt_ready     (ch_mt_ready),
      .rg_mt_kind      (rg_mt_kind),
      .rg_mt_cs        (rg_mt_cs),
      .rg_mt_tmpl      (rg_mt_tmpl),
      .ch_mt_done      (ch_mt_done)
  );

  // TABLE REGIONS
  wire [APB_DATA_W-1:0] rg_tab_rd_data;

  els_regs_tab u_tab (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tb_wr_en            (rg_wr),
      .tb_addr             (paddr[APB_ADDR_W-1:2]),
      .tb_wr_data          (pwdata),
      .tb_wr_strb          (pstrb),
      .tb_hit              (rg_in_tab),
      .tb_rd_addr          (rg_rd_addr),
      .tb_rd_hit           (rg_rd_in_tab),
      .tb_rd_data          (rg_tab_rd_data),
      .ch_tt_idx           (ch_tt_idx),
      .rg_tt_entry         (rg_tt_entry),
      .tr_ts_we            (tr_ts_we),
      .tr_ts_idx           (tr_ts_idx),
      .tr_ts_wdata         (tr_ts_wdata),
      .tr_ts_ridx          (tr_ts_ridx),
      .ts_rdata            (ts_rdata),
      .ts_valid            (rg_ts_valid),
      .rg_trk_period       (rg_trk_period),
      .rg_trk_starve       (rg_trk_starve),
      .rg_trk_min_eye      (rg_trk_min_eye),
      .rg_trk_auto         (rg_trk_auto),
      .rg_trk_en           (rg_trk_en),
      .rg_trk_acq_shift    (rg_trk_acq_shift),
      .rg_trk_pos_shift    (rg_trk_pos_shift),
      .rg_trk_rate_shift   (rg_trk_rate_shift),
      .rg_trk_width_shift  (rg_trk_width_shift),
      .rg_trk_acq_len      (rg_trk_acq_len),
      .rg_trk_acq_pos_shift(rg_trk_acq_pos_shift),
      .rg_trk_acq_thresh   (rg_trk_acq_thresh),
      .rg_trk_acq_run      (rg_trk_acq_run),
      .rg_trk_acq_settle   (rg_trk_acq_settle),
      .rg_trk_acq_starve   (rg_trk_acq_starve),
      .rg_trk_sleep_cap    (rg_trk_sleep_cap),
      .rg_allow_share      (rg_allow_share),
      .dt_strobe           (dt_strobe),
      .dt_tracked          (dt_tracked),
      .dt_early            (dt_early),
      .dt_late             (dt_late),
      .dt_pending          (dt_pending),
      .dt_drift            (dt_drift),
      .dt_probes           (dt_probes),
      .dt_fails            (dt_fails),
      .dt_starved          (dt_starved),
      .dt_rate             (dt_rate),
      .dt_kref_e           (dt_kref_e),
      .dt_kref_l           (dt_kref_l),
      .dt_kref_ok          (dt_kref_ok),
      .dt_offset           (dt_offset),
      .dt_acq              (dt_acq),
      .ma_allow_level      (ma_allow_level)
  );

  // SINGLE REGISTERS
  wire [APB_DATA_W-1:0] rg_glb_rd_data;

  els_regs_glb u_glb (
      .clk             (clk),
      .rst_n           (rst_n),
      .gl_wr_en        (rg_wr),
      .gl_addr         (paddr[APB_ADDR_W-1:2]),
      .gl_wr_data      (pwdata),
      .gl_wr_strb      (pstrb),
      .gl_hit          (rg_in_glb),
      .gl_rd_addr      (rg_rd_addr),
      .gl_rd_hit       (rg_rd_in_glb),
      .gl_rd_data      (rg_glb_rd_data),
      .gl_wr_err       (rg_wr_err),
      .gl_commit_wr    (rg_commit_wr),
      .gl_mnt_start    (rg_mnt_start),
      .gl_mnt_refuse   (rg_mnt_refuse),
      .gl_mnt_next_cs  (rg_mnt_next_cs),
      .gl_mnt_next_kind(rg_mnt_next_kind),
      .gl_mnt_next_tmpl(rg_mnt_next_tmpl),
      .gl_mnt_cs       (rg_mnt_cs),
      .gl_mnt_kind     (rg_mnt_kind),
      .gl_mnt_tmpl     (rg_mnt_tmpl),
      .gl_mnt_busy     (rg_mnt_busy),
      .gl_pending      (rg_pending),
      .gl_send         (rg_send),
      .ch_idle         (ch_idle),
      .rg_cs_en        (rg_cs_en),
      .rg_tr_start     (rg_tr_start),
      .gl_tr_refuse    (rg_tr_refuse),
      .gl_train        (rg_train),
      .gl_tr_done      (rg_tr_done_cs),
      .gl_tr_fail      (rg_tr_fail_cs),
      .gl_tr_verified  (rg_tr_verified_cs),
      .gl_tr_retrained (rg_tr_retrained_cs),
      .gl_sw_checked   (rg_sw_checked),
      .gl_refused      (rg_refused),
      .tr_busy         (tr_busy),
      .tr_rxdly_we     (tr_rxdly_we),
      .tr_rxdly        (tr_rxdly),
      .dt_err          (dt_err),
      .ch_timeout_evt  (ch_timeout_evt),
      .pm_close        (pm_close),
      .pm_ack          (pm_ack),
      .pm_state        (pm_state),
      .pm_retrained    (pm_retrained),
      .pm_vf_fail_evt  (pm_vf_fail_evt),
      .pm_wake_err_evt (pm_wake_err_evt),
      .pd_valid        (pd_valid),
      .pd_src          (pd_src),
      .pd_code         (pd_code),
      .pd_value        (pd_value),
      .irq             (irq),
      .rg_ch_rxdly     (rg_ch_rxdly),
      .rg_pf_depth     (rg_pf_depth),
      .rg_wr_age       (rg_wr_age),
      .rg_wr_wmark     (rg_wr_wmark),
      .rg_pattern      (rg_pattern),
      .rg_pwr_mode     (rg_pwr_mode),
      .rg_pwr_hold     (rg_pwr_hold),
      .rg_pd_en        (rg_pd_en)
  );

  // READ MULTIPLEXER
  reg [APB_DATA_W-1:0] rg_rd_mux;
  always @(*) begin
    if (rg_rd_in_cs) begin
      rg_rd_mux = rg_cs_rd_data[rg_rd_cs*APB_DATA_W+:APB_DATA_W];
    end else if (rg_rd_in_tab) begin
      rg_rd_mux = rg_tab_rd_data;
    end else begin
      rg_rd_mux = rg_glb_rd_data;
    end
  end

  els_regs_apb u_apb (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .ap_addr      (paddr[APB_ADDR_W-1:2]),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .ap_mapped    (rg_mapped),
      .ap_refuse    (rg_mnt_refuse),
      .ap_tab_err   (rg_pd_tab_err),
      .ap_tab_rd    (rg_pd_tab_rd),
      .ap_rd_addr   (rg_rd_addr),
      .ap_rd_mapped (rg_rd_mapped),
      .ap_rd_tab_err(rg_rd_pd_tab_err),
      .ap_rd_tab_rd (rg_rd_pd_tab_rd),
      .ap_rd_data   (rg_rd_mux),
      .pd_rdata     (pd_rdata),
      .ap_wr        (rg_wr),
      .ap_wr_err    (rg_wr_err),
      .ap_tab_re    (rg_pd_re_s)
  );

  // PREDICTOR TABLE ACCESS
  assign rg_pd_re = rg_pd_re_s;
  assign rg_pd_we = rg_wr & rg_in_pd_tab & ~rg_wr_err;
  assign rg_pd_addr = paddr[PD_ADDR_W+1:2];
  assign rg_pd_wdata = pwdata;

endmodule
