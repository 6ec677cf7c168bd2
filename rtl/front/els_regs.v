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
    rg_code_we,
    rg_code_strobe,
    rg_code_deskew,
    rg_code_valid,
    rg_trk_period,
    rg_trk_starve,
    rg_trk_min_eye,
    rg_trk_auto,
    rg_trk_en,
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

  `include "els_regmap.vh"

  localparam integer CFG_WORDS = 5;  // BASE, CFG, TIMING, WAKE_PULSE, WAKE_TIME
  localparam integer CFG_VEC_W = CFG_WORDS * APB_DATA_W;
  localparam integer BASE_OFS = 0;
  localparam integer CFG_OFS = APB_DATA_W;
  localparam integer TIM_OFS = 2 * APB_DATA_W;
  localparam integer WAKE_PULSE_OFS = 3 * APB_DATA_W;
  localparam integer WAKE_TIME_OFS = 4 * APB_DATA_W;
  localparam integer REGION_LSB = AXI_ADDR_W - BASE_W;
  localparam integer MAP_W = BASE_W + SIZE_LG_W + 1;  // BASE, SIZE_LG, EN
  localparam integer PATTERN_WORDS = 4;
  localparam integer TT_WORD_W = 6;
  localparam integer CS_REG_W = 4;
  localparam integer TSET_WORD_W = 5;
  localparam integer TRK_REG_W = 3;
  localparam [CS_REG_W-1:0] CS_REG_LAST = 4'd10;  // TR_EYE
  localparam [TRK_REG_W-1:0] TRK_REG_GAP = 3'd7;  // +0x1C of each tracker block

  // WRITABLE BITS OF THE GLOBAL REGISTERS
  localparam [31:0] MASK_CTRL = 32'h0000_0003;
  localparam [31:0] MASK_SCHED = 32'h0000_0FFF;
  localparam [31:0] MASK_IRQ_EN = 32'h03FF_FFFF;
  localparam [31:0] MASK_CH = 32'h0000_001F;
  localparam [31:0] MASK_PWR_CTRL = 32'h0000_FF0F;
  localparam [31:0] MASK_PD_CTRL = 32'h0000_0001;

  // PPROT carries no meaning for this block
  wire rg_unused_pprot = ^pprot;

  // ADDRESS DECODE
  wire [7:0] rg_addr = {paddr[7:2], 2'b00};  // offset in the 256-byte block
  wire [CS_IDX_W-1:0] rg_addr_cs = paddr[7:6];
  wire [CS_REG_W-1:0] rg_addr_cs_reg = paddr[5:2];
  wire [TT_WORD_W-1:0] rg_addr_tt_word = paddr[7:2];
  wire [TSET_WORD_W-1:0] rg_addr_ts_word = paddr[6:2];
  wire [CS_IDX_W-1:0] rg_addr_trk_cs = paddr[6:5];
  wire [TRK_REG_W-1:0] rg_addr_trk_reg = paddr[4:2];
  wire rg_in_global = (paddr[APB_ADDR_W-1:8] == REG_ID[APB_ADDR_W-1:8]);
  wire rg_in_cs = (paddr[APB_ADDR_W-1:8] == REG_CS_BASE[APB_ADDR_W-1:8]) &
      (rg_addr_cs_reg <= CS_REG_LAST);
  wire rg_in_tmpl = (paddr[APB_ADDR_W-1:8] == REG_TMPL_BASE[APB_ADDR_W-1:8]);
  wire rg_in_tset = (paddr[APB_ADDR_W-1:7] == REG_TSET_BASE[APB_ADDR_W-1:7]);
  wire rg_in_trk = (paddr[APB_ADDR_W-1:7] == REG_TRK_BASE[APB_ADDR_W-1:7]) &
      (rg_addr_trk_reg != TRK_REG_GAP);
  wire rg_in_pd_tab = (paddr >= REG_PRED_CELL1) & (paddr < REG_PRED_END);

  wire rg_sel_id = rg_in_global & (rg_addr[7:0] == REG_ID[7:0]);
  wire rg_sel_ctrl = rg_in_global & (rg_addr[7:0] == REG_CTRL[7:0]);
  wire rg_sel_sched = rg_in_global & (rg_addr[7:0] == REG_SCHED[7:0]);
  wire rg_sel_commit = rg_in_global & (rg_addr[7:0] == REG_COMMIT[7:0]);
  wire rg_sel_status = rg_in_global & (rg_addr[7:0] == REG_STATUS[7:0]);
  wire rg_sel_err = rg_in_global & (rg_addr[7:0] == REG_ERR[7:0]);
  wire rg_sel_irq_en = rg_in_global & (rg_addr[7:0] == REG_IRQ_EN[7:0]);
  wire rg_sel_irq = rg_in_global & (rg_addr[7:0] == REG_IRQ[7:0]);
  wire rg_sel_mnt = rg_in_global & (rg_addr[7:0] == REG_MNT[7:0]);
  wire rg_sel_ch0 = rg_in_global & (rg_addr[7:0] == REG_CH0[7:0]);
  wire rg_sel_ch1 = rg_in_global & (rg_addr[7:0] == REG_CH1[7:0]);
  wire rg_sel_pattern = rg_in_global & (rg_addr[7:4] == REG_PATTERN[7:4]);
  wire rg_sel_train = rg_in_global & (rg_addr[7:0] == REG_TRAIN[7:0]);
  wire rg_sel_pwr_ctrl = rg_in_global & (rg_addr[7:0] == REG_PWR_CTRL[7:0]);
  wire rg_sel_pwr_status = rg_in_global & (rg_addr[7:0] == REG_PWR_STATUS[7:0]);
  wire rg_sel_pd_ctrl = (paddr[APB_ADDR_W-1:2] == REG_PRED_CTRL[APB_ADDR_W-1:2]);
  wire rg_sel_pd_out = (paddr[APB_ADDR_W-1:2] == REG_PRED_OUT[APB_ADDR_W-1:2]);
  wire rg_mapped = rg_sel_id | rg_sel_ctrl | rg_sel_sched | rg_sel_commit | rg_sel_status |
      rg_sel_err | rg_sel_irq_en | rg_sel_irq | rg_sel_mnt | rg_sel_ch0 | rg_sel_ch1 |
      rg_sel_pattern | rg_sel_train | rg_sel_pwr_ctrl | rg_sel_pwr_status | rg_in_cs |
      rg_in_tmpl | rg_in_tset | rg_in_trk | rg_sel_pd_ctrl | rg_sel_pd_out | rg_in_pd_tab;

  // APB PHASES
  reg rg_rd_done_q;  // read data registered, access completes this cycle
  reg [APB_DATA_W-1:0] rg_prdata_q;
  reg rg_rd_err_q;
  reg rg_wr_err_q;
  reg rg_live_q;  // out of reset, so the port may complete transfers
  reg rg_pd_rd1_q;  // predictor table read in flight
  reg rg_pd_rd2_q;
  reg [APB_DATA_W-1:0] rg_pd_ctrl_q;
  wire rg_setup = psel & ~penable;
  wire rg_access = psel & penable;
  wire rg_wr = rg_access & pwrite & rg_live_q;

  // A table access while the predictor runs is an error, and a table entry is written whole
  wire rg_pd_tab_err = rg_in_pd_tab & (rg_pd_ctrl_q[0] | (pwrite & (pstrb != 4'hF)));
  wire rg_pd_tab_rd = rg_in_pd_tab & ~pwrite & ~rg_pd_ctrl_q[0];

  // Predictor tables sit in RAM with two cycles of read latency, so their read is
  // started in the setup phase and completes with two wait states.
  wire rg_pd_re_s = rg_setup & rg_pd_tab_rd;
  wire rg_rd_start = rg_access & ~pwrite & ~rg_rd_done_q & ~rg_pd_tab_rd;

  // GLOBAL REGISTERS
  reg [APB_DATA_W-1:0] rg_ctrl_q;
  reg [APB_DATA_W-1:0] rg_sched_q;
  reg [APB_DATA_W-1:0] rg_irq_en_q;
  reg [APB_DATA_W-1:0] rg_ch0_q;
  reg [APB_DATA_W-1:0] rg_ch1_q;
  reg [APB_DATA_W-1:0] rg_pwr_ctrl_q;
  reg [PATTERN_WORDS*APB_DATA_W-1:0] rg_pattern_q;
  reg [ERR_ALL_W-1:0] rg_err_q;
  reg rg_irq_q;
  reg [NUM_CS-1:0] rg_train_q;  // TRAIN.START, until that training ends
  reg [PRED_W-1:0] rg_pd_out_value_q;
  reg [TEMP_W-1:0] rg_pd_out_code_q;
  reg rg_pd_out_valid_q;

  wire [APB_DATA_W-1:0] rg_lanes = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  function [APB_DATA_W-1:0] merge;
    input [APB_DATA_W-1:0] old_value;
    input [APB_DATA_W-1:0] new_value;
    input [APB_DATA_W-1:0] lanes;
    input [APB_DATA_W-1:0] mask;
    begin
      merge = (old_value & ~(lanes & mask)) | (new_value & lanes & mask);
    end
  endfunction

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
          .cs_rd_reg     (rg_addr_cs_reg),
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

  // FIRMWARE CODE LOAD, AT MOST ONE CS PER CYCLE
  reg [STROBE_W-1:0] rg_code_strobe_mux;
  reg [DESKEW_BUS_W-1:0] rg_code_deskew_mux;
  reg rg_code_valid_mux;
  integer code_cs;
  always @(*) begin
    rg_code_strobe_mux = {STROBE_W{1'b0}};
    rg_code_deskew_mux = {DESKEW_BUS_W{1'b0}};
    rg_code_valid_mux  = 1'b0;
    for (code_cs = 0; code_cs < NUM_CS; code_cs = code_cs + 1) begin
      if (rg_addr_cs == code_cs[CS_IDX_W-1:0]) begin
        rg_code_strobe_mux = rg_cs_code_strobe[code_cs*STROBE_W+:STROBE_W];
        rg_code_deskew_mux = rg_cs_code_deskew[code_cs*DESKEW_BUS_W+:DESKEW_BUS_W];
        rg_code_valid_mux  = rg_cs_code_valid[code_cs];
      end
    end
  end

  // TRAINING REQUESTS
  wire rg_train_wr = rg_wr & rg_sel_train & pstrb[0];
  wire [NUM_CS-1:0] rg_train_req = rg_train_wr ?
      (pwdata[TRAIN_START_LSB+:NUM_CS] | {NUM_CS{pwdata[TRAIN_ALL]}} & rg_cs_en) : {NUM_CS{1'b0}};
  assign rg_tr_start  = rg_train_req & rg_cs_en;
  assign rg_tr_refuse = rg_train_req & ~rg_cs_en;

  // A passed verify is not the end of a requested training
  wire [NUM_CS-1:0] rg_train_clr = (rg_tr_done_cs | rg_tr_fail_cs) & ~rg_tr_verified_cs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_train_q <= {NUM_CS{1'b0}};
    end else begin
      rg_train_q <= (rg_train_q & ~rg_train_clr) | rg_tr_start;
    end
  end

  // COMMIT AND MAINTENANCE OPS
  wire [NUM_CS-1:0] rg_send;
  wire [NUM_CS-1:0] rg_refused;
  wire [CS_IDX_W-1:0] rg_mnt_cs;
  wire [OP_KIND_W-1:0] rg_mnt_kind;
  wire [TMPL_IDX_W-1:0] rg_mnt_tmpl;
  wire rg_mnt_busy;

  reg [APB_DATA_W-1:0] rg_mnt_word;
  always @(*) begin
    rg_mnt_word = {APB_DATA_W{1'b0}};
    rg_mnt_word[MNT_CS_LSB+:CS_IDX_W] = rg_mnt_cs;
    rg_mnt_word[MNT_KIND_LSB+:OP_KIND_W] = rg_mnt_kind;
    rg_mnt_word[MNT_TMPL_LSB+:TMPL_IDX_W] = rg_mnt_tmpl;
    rg_mnt_word[MNT_BUSY] = rg_mnt_busy;
  end

  wire [CS_IDX_W-1:0] rg_mnt_next_cs = pstrb[0] ? pwdata[MNT_CS_LSB+:CS_IDX_W] : rg_mnt_cs;
  wire [OP_KIND_W-1:0] rg_mnt_next_kind = pstrb[0] ? pwdata[MNT_KIND_LSB+:OP_KIND_W] : rg_mnt_kind;
  wire [TMPL_IDX_W-1:0] rg_mnt_next_tmpl = pstrb[1] ? pwdata[MNT_TMPL_LSB+:TMPL_IDX_W] :
      rg_mnt_tmpl;
  wire rg_mnt_kind_ok = (rg_mnt_next_kind == OP_REG) | (rg_mnt_next_kind == OP_WAKE);

  // An enabled CS may have traffic queued, so its device is reconfigured through a
  // commit, which drains first. A pending commit counts as enabled, because it can
  // apply between the setup and access phases of this write.
  wire rg_mnt_cs_open = ~rg_cs_en[rg_mnt_next_cs] & ~rg_pending[rg_mnt_next_cs];

  // An MNT write while busy, naming another op kind, or for an enabled CS is refused
  wire rg_mnt_refuse = rg_sel_mnt & (rg_mnt_busy | ((|pstrb) & ~(rg_mnt_kind_ok & rg_mnt_cs_open)));
  wire rg_mnt_start = rg_wr & rg_sel_mnt & ~rg_wr_err_q & (|pstrb);
  wire rg_commit_wr = rg_wr & rg_sel_commit & pstrb[0];

  wire [NUM_CS-1:0] rg_active_ck_div = rg_cs_ck_div;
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
      .cs_active_ck_div(rg_active_ck_div),
      .cs_tr_busy      (tr_busy | rg_train_q),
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
      .ch_idle         (ch_idle),
      .rg_mt_valid     (rg_mt_valid),
      .ch_mt_ready     (ch_mt_ready),
      .rg_mt_kind      (rg_mt_kind),
      .rg_mt_cs        (rg_mt_cs),
      .rg_mt_tmpl      (rg_mt_tmpl),
      .ch_mt_done      (ch_mt_done)
  );

  // TEMPLATE TABLE
  wire [APB_DATA_W-1:0] rg_tt_rd_data;

  els_tmpl u_tmpl (
      .clk        (clk),
      .rst_n      (rst_n),
      .tt_wr_en   (rg_wr & rg_in_tmpl),
      .tt_wr_word (rg_addr_tt_word),
      .tt_wr_data (pwdata),
      .tt_wr_strb (pstrb),
      .tt_rd_word (rg_addr_tt_word),
      .tt_rd_data (rg_tt_rd_data),
      .ch_tt_idx  (ch_tt_idx),
      .rg_tt_entry(rg_tt_entry)
  );

  // STORED TRAINING SETS
  wire [APB_DATA_W-1:0] rg_ts_rd_data;

  els_tset u_tset (
      .clk        (clk),
      .rst_n      (rst_n),
      .ts_wr_en   (rg_wr & rg_in_tset),
      .ts_wr_word (rg_addr_ts_word),
      .ts_wr_data (pwdata),
      .ts_wr_strb (pstrb),
      .ts_rd_word (rg_addr_ts_word),
      .ts_rd_data (rg_ts_rd_data),
      .tr_ts_we   (tr_ts_we),
      .tr_ts_idx  (tr_ts_idx),
      .tr_ts_wdata(tr_ts_wdata),
      .tr_ts_ridx (tr_ts_ridx),
      .ts_rdata   (ts_rdata),
      .ts_valid   (rg_ts_valid)
  );

  // TRACKER SETTINGS AND STATE
  wire [APB_DATA_W-1:0] rg_trk_rd_data;

  els_regs_trk u_trk (
      .clk           (clk),
      .rst_n         (rst_n),
      .tk_wr_en      (rg_wr & rg_in_trk),
      .tk_wr_cs      (rg_addr_trk_cs),
      .tk_wr_reg     (rg_addr_trk_reg),
      .tk_wr_data    (pwdata),
      .tk_wr_strb    (pstrb),
      .tk_rd_cs      (rg_addr_trk_cs),
      .tk_rd_reg     (rg_addr_trk_reg),
      .tk_rd_data    (rg_trk_rd_data),
      .rg_trk_period (rg_trk_period),
      .rg_trk_starve (rg_trk_starve),
      .rg_trk_min_eye(rg_trk_min_eye),
      .rg_trk_auto   (rg_trk_auto),
      .rg_trk_en     (rg_trk_en),
      .dt_strobe     (dt_strobe),
      .dt_tracked    (dt_tracked),
      .dt_early      (dt_early),
      .dt_late       (dt_late),
      .dt_pending    (dt_pending),
      .dt_drift      (dt_drift),
      .dt_probes     (dt_probes),
      .dt_fails      (dt_fails),
      .dt_starved    (dt_starved)
  );

  // ERROR STATUS, SET WINS OVER CLEAR
  // A switch to a set that was not VALID trains without a verify, so only a switch that
  // verified a stored set reports a failed verify here. Wake verifies report through the
  // power manager.
  wire [NUM_CS-1:0] rg_sw_retrained = rg_tr_retrained_cs & rg_sw_checked;
  wire [NUM_CS-1:0] rg_verify_fail = ((rg_tr_done_cs | rg_tr_fail_cs) & rg_sw_retrained) |
      pm_vf_fail_evt;
  wire [NUM_CS-1:0] rg_train_ok = rg_tr_done_cs & ~rg_tr_verified_cs;
  wire [NUM_CS-1:0] rg_unusable = (rg_tr_fail_cs & rg_sw_retrained) | pm_wake_err_evt;
  wire [ERR_ALL_W-1:0] rg_err_set = {
    rg_train_ok,
    rg_unusable,
    rg_verify_fail,
    dt_err,
    rg_tr_fail_cs | rg_tr_refuse,
    rg_refused,
    ch_timeout_evt
  };
  wire [ERR_ALL_W-1:0] rg_err_clr = (rg_wr & rg_sel_err) ?
      (pwdata[ERR_ALL_W-1:0] & rg_lanes[ERR_ALL_W-1:0]) : {ERR_ALL_W{1'b0}};
  wire [ERR_ALL_W-1:0] rg_irq_status = rg_err_q & rg_irq_en_q[ERR_ALL_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_err_q <= {ERR_ALL_W{1'b0}};
      rg_irq_q <= 1'b0;
    end else begin
      rg_err_q <= (rg_err_q & ~rg_err_clr) | rg_err_set;
      rg_irq_q <= |rg_irq_status;
    end
  end

  // GLOBAL REGISTER WRITES
  integer word;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ctrl_q <= RST_CTRL;
      rg_sched_q <= RST_SCHED;
      rg_irq_en_q <= 32'h0000_0000;
      rg_pwr_ctrl_q <= RST_PWR_CTRL;
      rg_pd_ctrl_q <= 32'h0000_0000;
      rg_pattern_q <= {(PATTERN_WORDS * APB_DATA_W) {1'b0}};
    end else if (rg_wr) begin
      if (rg_sel_ctrl) rg_ctrl_q <= merge(rg_ctrl_q, pwdata, rg_lanes, MASK_CTRL);
      if (rg_sel_sched) rg_sched_q <= merge(rg_sched_q, pwdata, rg_lanes, MASK_SCHED);
      if (rg_sel_irq_en) rg_irq_en_q <= merge(rg_irq_en_q, pwdata, rg_lanes, MASK_IRQ_EN);
      if (rg_sel_pwr_ctrl) rg_pwr_ctrl_q <= merge(rg_pwr_ctrl_q, pwdata, rg_lanes, MASK_PWR_CTRL);
      if (rg_sel_pd_ctrl) rg_pd_ctrl_q <= merge(rg_pd_ctrl_q, pwdata, rg_lanes, MASK_PD_CTRL);
      for (word = 0; word < PATTERN_WORDS; word = word + 1) begin
        if (rg_sel_pattern && (rg_addr[3:2] == word[1:0])) begin
          rg_pattern_q[word*APB_DATA_W+:APB_DATA_W] <=
              merge(rg_pattern_q[word*APB_DATA_W+:APB_DATA_W], pwdata, rg_lanes, 32'hFFFF_FFFF);
        end
      end
    end
  end

  // RECEIVE DELAYS, THE TRAINING'S MEASUREMENT WINS A CLASH
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ch0_q <= RST_CH;
      rg_ch1_q <= RST_CH;
    end else begin
      if (tr_rxdly_we[0]) begin
        rg_ch0_q <= {{(APB_DATA_W - RXDLY_W) {1'b0}}, tr_rxdly[0+:RXDLY_W]};
      end else if (rg_wr && rg_sel_ch0) begin
        rg_ch0_q <= merge(rg_ch0_q, pwdata, rg_lanes, MASK_CH);
      end
      if (tr_rxdly_we[1]) begin
        rg_ch1_q <= {{(APB_DATA_W - RXDLY_W) {1'b0}}, tr_rxdly[RXDLY_W+:RXDLY_W]};
      end else if (rg_wr && rg_sel_ch1) begin
        rg_ch1_q <= merge(rg_ch1_q, pwdata, rg_lanes, MASK_CH);
      end
    end
  end

  // LAST PREDICTION FROM A SENSOR CODE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_pd_out_value_q <= {PRED_W{1'b0}};
      rg_pd_out_code_q  <= {TEMP_W{1'b0}};
      rg_pd_out_valid_q <= 1'b0;
    end else if (pd_valid && !pd_src) begin
      rg_pd_out_value_q <= pd_value;
      rg_pd_out_code_q  <= pd_code;
      rg_pd_out_valid_q <= 1'b1;
    end
  end

  // READ MULTIPLEXER
  reg [APB_DATA_W-1:0] rg_rd_mux;
  always @(*) begin
    rg_rd_mux = {APB_DATA_W{1'b0}};
    if (rg_in_cs) begin
      rg_rd_mux = rg_cs_rd_data[rg_addr_cs*APB_DATA_W+:APB_DATA_W];
    end else if (rg_in_tmpl) begin
      rg_rd_mux = rg_tt_rd_data;
    end else if (rg_in_tset) begin
      rg_rd_mux = rg_ts_rd_data;
    end else if (rg_in_trk) begin
      rg_rd_mux = rg_trk_rd_data;
    end else if (rg_sel_pd_ctrl) begin
      rg_rd_mux = rg_pd_ctrl_q;
    end else if (rg_sel_pd_out) begin
      rg_rd_mux[PRED_W-1:0] = rg_pd_out_value_q;
      rg_rd_mux[PRED_W+:TEMP_W] = rg_pd_out_code_q;
      rg_rd_mux[APB_DATA_W-1] = rg_pd_out_valid_q;
    end else if (rg_sel_pattern) begin
      rg_rd_mux = rg_pattern_q[rg_addr[3:2]*APB_DATA_W+:APB_DATA_W];
    end else if (rg_sel_id) begin
      rg_rd_mux = ID_VALUE;
    end else if (rg_sel_ctrl) begin
      rg_rd_mux = rg_ctrl_q;
    end else if (rg_sel_sched) begin
      rg_rd_mux = rg_sched_q;
    end else if (rg_sel_commit) begin
      rg_rd_mux[COMMIT_CS_LSB+:NUM_CS]   = rg_pending;
      rg_rd_mux[COMMIT_SEND_LSB+:NUM_CS] = rg_send;
    end else if (rg_sel_status) begin
      rg_rd_mux[STATUS_IDLE_LSB+:NUM_CH] = ch_idle;
      rg_rd_mux[STATUS_MNT_BUSY] = rg_mnt_busy;
      rg_rd_mux[STATUS_TRAIN_BUSY] = |tr_busy;
    end else if (rg_sel_err) begin
      rg_rd_mux[ERR_ALL_W-1:0] = rg_err_q;
    end else if (rg_sel_irq_en) begin
      rg_rd_mux = rg_irq_en_q;
    end else if (rg_sel_irq) begin
      rg_rd_mux[ERR_ALL_W-1:0] = rg_irq_status;
    end else if (rg_sel_mnt) begin
      rg_rd_mux = rg_mnt_word;
    end else if (rg_sel_ch0) begin
      rg_rd_mux = rg_ch0_q;
    end else if (rg_sel_ch1) begin
      rg_rd_mux = rg_ch1_q;
    end else if (rg_sel_train) begin
      rg_rd_mux[TRAIN_START_LSB+:NUM_CS] = rg_train_q;
    end else if (rg_sel_pwr_ctrl) begin
      rg_rd_mux = rg_pwr_ctrl_q;
    end else if (rg_sel_pwr_status) begin
      rg_rd_mux[PWRS_STATE_LSB+:NUM_CS*PWR_STATE_W] = pm_state;
      rg_rd_mux[PWRS_ACK] = pm_ack;
      rg_rd_mux[PWRS_RETRAINED_LSB+:NUM_CS] = pm_retrained;
    end
  end

  // READ DATA, ONE WAIT STATE, TWO FOR THE PREDICTOR TABLES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_rd_done_q <= 1'b0;
      rg_prdata_q  <= {APB_DATA_W{1'b0}};
      rg_rd_err_q  <= 1'b0;
      rg_pd_rd1_q  <= 1'b0;
      rg_pd_rd2_q  <= 1'b0;
    end else begin
      rg_pd_rd1_q  <= rg_pd_re_s;
      rg_pd_rd2_q  <= rg_pd_rd1_q;
      rg_rd_done_q <= rg_rd_start | rg_pd_rd2_q;
      if (rg_rd_start) begin
        rg_prdata_q <= (rg_mapped & ~rg_pd_tab_err) ? rg_rd_mux : {APB_DATA_W{1'b0}};
        rg_rd_err_q <= ~rg_mapped | rg_pd_tab_err;
      end else if (rg_pd_rd2_q) begin
        rg_prdata_q <= pd_rdata;
        rg_rd_err_q <= 1'b0;
      end
    end
  end

  // Address and data are stable from the setup phase, so the write error is
  // decided there and PSLVERR leaves a flop in the access phase.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_wr_err_q <= 1'b0;
    end else if (rg_setup) begin
      rg_wr_err_q <= ~rg_mapped | rg_mnt_refuse | rg_pd_tab_err;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_live_q <= 1'b0;
    end else begin
      rg_live_q <= 1'b1;
    end
  end

  // APB OUTPUTS
  assign prdata = rg_prdata_q;
  assign pready = (pwrite & rg_live_q) | rg_rd_done_q;
  assign pslverr = pwrite ? (rg_access & rg_wr_err_q) : (rg_rd_done_q & rg_rd_err_q);
  assign irq = rg_irq_q;

  // CODE LOAD
  assign rg_code_strobe = rg_code_strobe_mux;
  assign rg_code_deskew = rg_code_deskew_mux;
  assign rg_code_valid = rg_code_valid_mux;

  // PREDICTOR TABLE ACCESS
  assign rg_pd_en = rg_pd_ctrl_q[0];
  assign rg_pd_re = rg_pd_re_s;
  assign rg_pd_we = rg_wr & rg_in_pd_tab & ~rg_wr_err_q;
  assign rg_pd_addr = paddr[PD_ADDR_W+1:2];
  assign rg_pd_wdata = pwdata;

  // GLOBAL SETTINGS
  assign rg_pf_depth = rg_ctrl_q[CTRL_PF_DEPTH_LSB+:PF_DEPTH_W];
  assign rg_wr_age = rg_sched_q[SCHED_WR_AGE_LSB+:AGE_W];
  assign rg_wr_wmark = rg_sched_q[SCHED_WMARK_LSB+:QUEUE_CNT_W];
  assign rg_ch_rxdly = {rg_ch1_q[CH_RXDLY_LSB+:RXDLY_W], rg_ch0_q[CH_RXDLY_LSB+:RXDLY_W]};
  assign rg_pattern = rg_pattern_q;
  assign rg_pwr_mode = rg_pwr_ctrl_q[PWR_MODE_LSB+:NUM_CS];
  assign rg_pwr_hold = rg_pwr_ctrl_q[PWR_HOLD_LSB+:PWR_HOLD_W];

endmodule
