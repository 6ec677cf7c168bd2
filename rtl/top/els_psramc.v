// Elsinore-PSRAMC top level: two AXI4 ports, APB4 registers and two PSRAM channels.
module els_psramc (
    input wire clk,
    input wire rst_n,

    // XIP AXI4, read only
    input  wire [ 3:0] xip_arid,
    input  wire [31:0] xip_araddr,
    input  wire [ 7:0] xip_arlen,
    input  wire [ 2:0] xip_arsize,
    input  wire [ 1:0] xip_arburst,
    // Lock, cache and protection attributes do not change how the controller serves a burst
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        xip_arlock,
    input  wire [ 3:0] xip_arcache,
    input  wire [ 2:0] xip_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        xip_arvalid,
    output wire        xip_arready,
    output wire [ 3:0] xip_rid,
    output wire [63:0] xip_rdata,
    output wire [ 1:0] xip_rresp,
    output wire        xip_rlast,
    output wire        xip_rvalid,
    input  wire        xip_rready,

    // System AXI4
    input  wire [ 2:0] sys_awid,
    input  wire [31:0] sys_awaddr,
    input  wire [ 7:0] sys_awlen,
    input  wire [ 2:0] sys_awsize,
    input  wire [ 1:0] sys_awburst,
    // Lock, cache and protection attributes do not change how the controller serves a burst
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        sys_awlock,
    input  wire [ 3:0] sys_awcache,
    input  wire [ 2:0] sys_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        sys_awvalid,
    output wire        sys_awready,
    input  wire [63:0] sys_wdata,
    input  wire [ 7:0] sys_wstrb,
    input  wire        sys_wlast,
    input  wire        sys_wvalid,
    output wire        sys_wready,
    output wire [ 2:0] sys_bid,
    output wire [ 1:0] sys_bresp,
    output wire        sys_bvalid,
    input  wire        sys_bready,
    input  wire [ 2:0] sys_arid,
    input  wire [31:0] sys_araddr,
    input  wire [ 7:0] sys_arlen,
    input  wire [ 2:0] sys_arsize,
    input  wire [ 1:0] sys_arburst,
    // Lock, cache and protection attributes do not change how the controller serves a burst
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        sys_arlock,
    input  wire [ 3:0] sys_arcache,
    input  wire [ 2:0] sys_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        sys_arvalid,
    output wire        sys_arready,
    output wire [ 2:0] sys_rid,
    output wire [63:0] sys_rdata,
    output wire [ 1:0] sys_rresp,
    output wire        sys_rlast,
    output wire        sys_rvalid,
    input  wire        sys_rready,

    // APB4
    input  wire [13:0] apb_paddr,
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,

    output wire irq,

    // Power handshake and temperature sensor
    input  wire       pwr_req,
    output wire       pwr_ack,
    input  wire [9:0] temp_code,
    input  wire       temp_valid,

    input wire dft_cg_enable,

    // PHY, channel 0
    output wire        phy0_ck_en,
    output wire        phy0_ck_div,
    output wire [ 1:0] phy0_cs_n,
    output wire [15:0] phy0_dq_out,
    output wire        phy0_dq_oe,
    output wire [ 1:0] phy0_rwds_out,
    output wire        phy0_rwds_oe,
    input  wire        phy0_rx_valid,
    input  wire [ 1:0] phy0_rwds_in,
    input  wire [15:0] phy0_dq_in,
    output wire [ 7:0] phy0_strobe_code,
    output wire [39:0] phy0_deskew_code,

    // PHY, channel 1
    output wire        phy1_ck_en,
    output wire        phy1_ck_div,
    output wire [ 1:0] phy1_cs_n,
    output wire [15:0] phy1_dq_out,
    output wire        phy1_dq_oe,
    output wire [ 1:0] phy1_rwds_out,
    output wire        phy1_rwds_oe,
    input  wire        phy1_rx_valid,
    input  wire [ 1:0] phy1_rwds_in,
    input  wire [15:0] phy1_dq_in,
    output wire [ 7:0] phy1_strobe_code,
    output wire [39:0] phy1_deskew_code
);

  `include "els_defs.vh"
  `include "els_regmap.vh"

  // RESET
  wire rst_n_sync;

  els_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // CONFIGURATION
  wire [NUM_CS*BASE_W-1:0] rg_cs_base;
  wire [NUM_CS*SIZE_LG_W-1:0] rg_cs_size_lg;
  wire [NUM_CS-1:0] rg_cs_en;
  wire [NUM_CS-1:0] rg_cs_var_lat;
  wire [NUM_CS*LAT_W-1:0] rg_cs_lat;
  wire [NUM_CS-1:0] rg_cs_wrap_mode;
  wire [NUM_CS*WRAP_LG_W-1:0] rg_cs_wrap_lg;
  wire [NUM_CS-1:0] rg_cs_ck_div;
  wire [NUM_CS*PAGE_LG_W-1:0] rg_cs_page_lg;
  wire [NUM_CS*CS_MAX_W-1:0] rg_cs_cs_max;
  wire [NUM_CS*CS_HMIN_W-1:0] rg_cs_hmin;
  wire [NUM_CS*TIMEOUT_W-1:0] rg_cs_timeout;
  wire [NUM_CS*WAKE_PULSE_W-1:0] rg_cs_wake_pulse;
  wire [NUM_CS*WAKE_TIME_W-1:0] rg_cs_wake_time;
  wire [NUM_CH*RXDLY_W-1:0] rg_ch_rxdly;
  wire [PF_DEPTH_W-1:0] rg_pf_depth;
  wire [AGE_W-1:0] rg_wr_age;
  wire [QUEUE_CNT_W-1:0] rg_wr_wmark;
  wire [127:0] rg_pattern;
  wire [NUM_CH-1:0] rg_hold;
  wire [NUM_CH-1:0] rg_wr_hold;
  wire rg_xip_flush;
  wire [NUM_CH-1:0] rg_mt_valid;
  wire [NUM_CH*OP_KIND_W-1:0] rg_mt_kind;
  wire [NUM_CH-1:0] rg_mt_cs;
  wire [NUM_CH*TMPL_IDX_W-1:0] rg_mt_tmpl;
  wire [NUM_CH*TMPL_ENTRY_W-1:0] rg_tt_entry;
  wire [NUM_CS-1:0] rg_code_we;
  wire [STROBE_W-1:0] rg_code_strobe;
  wire [DESKEW_BUS_W-1:0] rg_code_deskew;
  wire rg_code_valid;
  wire [NUM_CS*TRK_PERIOD_W-1:0] rg_trk_period;
  wire [NUM_CS*TRK_STARVE_W-1:0] rg_trk_starve;
  wire [NUM_CS*EYE_W-1:0] rg_trk_min_eye;
  wire [NUM_CS-1:0] rg_trk_auto;
  wire [NUM_CS-1:0] rg_trk_en;
  wire [NUM_CS*TRK_ACQ_SHIFT_W-1:0] rg_trk_acq_shift;
  wire [NUM_CS*TRK_POS_SHIFT_W-1:0] rg_trk_pos_shift;
  wire [NUM_CS*TRK_RATE_SHIFT_W-1:0] rg_trk_rate_shift;
  wire [NUM_CS*TRK_WIDTH_SHIFT_W-1:0] rg_trk_width_shift;
  wire [NUM_CS*TRK_ACQ_LEN_W-1:0] rg_trk_acq_len;
  wire [NUM_CS*TRK_POS_SHIFT_W-1:0] rg_trk_acq_pos_shift;
  wire [NUM_CS*TRK_ACQ_THRESH_W-1:0] rg_trk_acq_thresh;
  wire [NUM_CS*TRK_ACQ_RUN_W-1:0] rg_trk_acq_run;
  wire [NUM_CS*TRK_ACQ_SETTLE_W-1:0] rg_trk_acq_settle;
  wire [NUM_CS*TRK_ACQ_STARVE_W-1:0] rg_trk_acq_starve;
  wire [NUM_CS*TRK_SLEEP_CAP_W-1:0] rg_trk_sleep_cap;
  wire [NUM_CH*ALLOW_SHARE_W-1:0] rg_allow_share;
  wire [NUM_CS-1:0] rg_tr_start;
  wire [NUM_CH-1:0] cm_sw_req;
  wire [NUM_CH-1:0] cm_sw_cs;
  wire [NUM_CH-1:0] cm_sw_old_ratio;
  wire [NUM_CH-1:0] cm_sw_new_ratio;
  wire [NUM_CS-1:0] cm_wake_req;
  wire [NUM_CS-1:0] cm_wake_verify;
  wire [NUM_CS-1:0] rg_pwr_mode;
  wire [PWR_HOLD_W-1:0] rg_pwr_hold;
  wire rg_pd_en;
  wire rg_pd_we;
  wire rg_pd_re;
  wire [PD_ADDR_W-1:0] rg_pd_addr;
  wire [APB_DATA_W-1:0] rg_pd_wdata;

  // TRAINING, PER CS AND PER CHANNEL
  wire [NUM_CS-1:0] tr_busy;
  wire [NUM_CH-1:0] tr_done;
  wire [NUM_CH-1:0] tr_fail;
  wire [NUM_CH-1:0] tr_cs;
  wire [NUM_CH*REASON_W-1:0] tr_reason;
  wire [NUM_CH-1:0] tr_verified;
  wire [NUM_CH-1:0] tr_retrained;
  wire [NUM_CH*TAPS_CK_W-1:0] tr_taps_ck;
  wire [NUM_CH*EYE_W-1:0] tr_early;
  wire [NUM_CH*EYE_W-1:0] tr_late;
  wire [NUM_CH*EYE_W-1:0] tr_centre;
  wire [NUM_CH-1:0] tr_rxdly_we;
  wire [NUM_CH*RXDLY_W-1:0] tr_rxdly;
  wire [NUM_CH-1:0] tr_sw_done;
  wire [NUM_CS-1:0] tr_vf_done;
  wire [NUM_CH-1:0] tr_vf_fail_ch;
  wire [NUM_CH-1:0] tr_vf_bad_ch;
  wire [NUM_CH-1:0] tr_ts_we;
  wire [NUM_CH*2-1:0] tr_ts_idx;
  wire [NUM_CH*TSET_W-1:0] tr_ts_wdata;
  wire [NUM_CH*2-1:0] tr_ts_ridx;
  wire [NUM_CH*TSET_W-1:0] ts_rdata;

  // TRACKERS, PER CS
  wire [NUM_CS*STROBE_W-1:0] dt_strobe;
  wire [NUM_CS*DESKEW_BUS_W-1:0] dt_deskew;
  wire [NUM_CS-1:0] dt_valid;
  wire [NUM_CS*EYE_W-1:0] dt_early;
  wire [NUM_CS*EYE_W-1:0] dt_late;
  wire [NUM_CS-1:0] dt_tracked;
  wire [NUM_CS*PRED_W-1:0] dt_pending;
  wire [NUM_CS-1:0] dt_applied;
  wire [NUM_CS*DRIFT_W-1:0] dt_drift;
  wire [NUM_CS*TRK_CNT_W-1:0] dt_probes;
  wire [NUM_CS*TRK_CNT_W-1:0] dt_fails;
  wire [NUM_CS*TRK_CNT_W-1:0] dt_starved;
  wire [NUM_CS-1:0] dt_err;
  wire [NUM_CS*TRK_RATE_W-1:0] dt_rate;
  wire [NUM_CS*EDGE_FX_W-1:0] dt_kref_e;
  wire [NUM_CS*EDGE_FX_W-1:0] dt_kref_l;
  wire [NUM_CS*2-1:0] dt_kref_ok;
  wire [NUM_CS*TRKE_OFFSET_W-1:0] dt_offset;
  wire [NUM_CS-1:0] dt_acq;
  wire [NUM_CH*ALLOW_LEVEL_W-1:0] ma_allow_level;
  wire [NUM_CH-1:0] dt_pd_req;
  wire [NUM_CH-1:0] dt_pd_tag;
  wire [NUM_CH*TEMP_W-1:0] dt_pd_code;

  // PREDICTOR BROADCAST
  wire [APB_DATA_W-1:0] pd_rdata;
  wire [NUM_CH-1:0] pd_req_ready;
  wire pd_valid;
  wire pd_src;
  wire pd_ch;
  wire pd_tag;
  wire [TEMP_W-1:0] pd_code;
  wire [PRED_W-1:0] pd_value;
  wire pd_reload;
  wire [TEMP_W-1:0] pd_last_code;
  // Observed by the testbench only, like the gate enable beside it
  /* verilator lint_off UNUSEDSIGNAL */
  wire pd_last_valid;
  wire pd_gate_en;
  /* verilator lint_on UNUSEDSIGNAL */

  // POWER MANAGER
  wire pm_close;
  wire [NUM_CH-1:0] pm_hold;
  wire [NUM_CS-1:0] pm_block;
  wire pm_xip_flush;
  wire [NUM_CH-1:0] pm_op_valid;
  wire [NUM_CH-1:0] pm_op_ready;
  wire [NUM_CH*OP_KIND_W-1:0] pm_op_kind;
  wire [NUM_CH-1:0] pm_op_cs;
  wire [NUM_CH*TMPL_IDX_W-1:0] pm_op_tmpl;
  wire [NUM_CH-1:0] pm_op_done;
  wire [NUM_CS-1:0] pm_apply;
  wire [NUM_CS-1:0] pm_vf_req;
  wire [NUM_CS-1:0] pm_wake_done;
  wire [NUM_CS*PWR_STATE_W-1:0] pm_state;
  wire [NUM_CS-1:0] pm_retrained;
  wire [NUM_CS-1:0] pm_vf_fail_evt;
  wire [NUM_CS-1:0] pm_wake_err_evt;

  // CHANNEL STATUS
  wire [NUM_CH-1:0] ch_idle;
  wire [NUM_CH-1:0] ch_mt_ready;
  wire [NUM_CH-1:0] ch_mt_done;
  wire [NUM_CH-1:0] ch_timeout_evt;
  wire [NUM_CH*TMPL_IDX_W-1:0] ch_tt_idx;
  wire [NUM_CH*QUEUE_CNT_W-1:0] ch_free;

  // LOOKUPS
  wire [AXI_ADDR_W-1:0] sp_arl_addr;
  wire ad_arl_hit;
  wire ad_arl_ok;
  wire [CS_IDX_W-1:0] ad_arl_cs;
  wire [AXI_ADDR_W-1:0] sp_awl_addr;
  wire ad_awl_hit;
  wire ad_awl_ok;
  wire [CS_IDX_W-1:0] ad_awl_cs;
  wire [AXI_ADDR_W-1:0] xp_xl_addr;
  wire ad_xl_hit;
  wire ad_xl_ok;
  wire [CS_IDX_W-1:0] ad_xl_cs;

  // REQUESTS INTO THE DECODER
  wire sp_rrq_valid;
  wire ad_rrq_ready;
  wire ad_rrq_refused;
  wire [NUM_CS-1:0] ad_cs_ok;
  wire [NUM_CS-1:0] ad_cs_held;
  wire [NUM_CH-1:0] sp_wr_open;
  wire [CS_IDX_W-1:0] sp_rrq_cs;
  wire [AXI_ADDR_W-1:0] sp_rrq_addr;
  wire [LEN_W-1:0] sp_rrq_len;
  wire [WRAP_LG_W-1:0] sp_rrq_wrap_lg;
  wire [SYS_ID_W-1:0] sp_rrq_id;
  wire sp_wrq_valid;
  wire ad_wrq_ready;
  wire [CS_IDX_W-1:0] sp_wrq_cs;
  wire [AXI_ADDR_W-1:0] sp_wrq_addr;
  wire [LEN_W-1:0] sp_wrq_len;
  wire [WRAP_LG_W-1:0] sp_wrq_wrap_lg;
  wire [SYS_ID_W-1:0] sp_wrq_id;
  wire xb_xrq_valid;
  wire ad_xrq_ready;
  wire ad_xrq_drop;
  wire [CS_IDX_W-1:0] xb_xrq_cs;
  wire [AXI_ADDR_W-1:0] xb_xrq_addr;
  wire xb_xrq_prefetch;
  wire [XIP_LINE_W-1:0] xb_xrq_line;
  wire ad_inv_valid;
  wire [AXI_ADDR_W-1:0] ad_inv_addr;
  wire [LEN_W-1:0] ad_inv_len;

  // CHANNEL QUEUE ENTRIES
  wire [NUM_CH-1:0] ad_enq_valid;
  wire [NUM_CH-1:0] ch_enq_ready;
  wire [NUM_CH-1:0] ad_enq_write;
  wire [NUM_CH*SRC_W-1:0] ad_enq_src;
  wire [NUM_CH*TAG_W-1:0] ad_enq_tag;
  wire [NUM_CH-1:0] ad_enq_cs;
  wire [NUM_CH*DEV_ADDR_W-1:0] ad_enq_addr;
  wire [NUM_CH*LEN_W-1:0] ad_enq_len;
  wire [NUM_CH*WRAP_LG_W-1:0] ad_enq_wrap_lg;

  // BUFFER PORTS
  wire [NUM_CH-1:0] sp_wb_load;
  wire [NUM_CH-1:0] sp_wb_push;
  wire [AXI_DATA_W-1:0] sp_wb_data;
  wire [AXI_STRB_W-1:0] sp_wb_strb;
  wire [NUM_CH-1:0] ch_wb_ready;
  wire [NUM_CH-1:0] ch_rb_valid;
  wire [NUM_CH*AXI_DATA_W-1:0] ch_rb_data;
  wire [NUM_CH-1:0] ch_rb_err;
  wire [NUM_CH-1:0] sp_rb_pop;
  wire [NUM_CH-1:0] ch_xw_valid;
  wire [NUM_CH*XIP_LINE_W-1:0] ch_xw_line;
  wire [NUM_CH*XIP_WORD_W-1:0] ch_xw_word;
  wire [NUM_CH*AXI_DATA_W-1:0] ch_xw_data;
  wire [NUM_CH-1:0] ch_xw_err;

  // PORTS DRAINED, FOR THE SLEEP ENTRY
  wire sp_idle;
  wire xp_idle;

  // SYSTEM PORT
  els_sys_port u_sys_port (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .s_awid        (sys_awid),
      .s_awaddr      (sys_awaddr),
      .s_awlen       (sys_awlen),
      .s_awsize      (sys_awsize),
      .s_awburst     (sys_awburst),
      .s_awvalid     (sys_awvalid),
      .s_awready     (sys_awready),
      .s_wdata       (sys_wdata),
      .s_wstrb       (sys_wstrb),
      .s_wlast       (sys_wlast),
      .s_wvalid      (sys_wvalid),
      .s_wready      (sys_wready),
      .s_bid         (sys_bid),
      .s_bresp       (sys_bresp),
      .s_bvalid      (sys_bvalid),
      .s_bready      (sys_bready),
      .s_arid        (sys_arid),
      .s_araddr      (sys_araddr),
      .s_arlen       (sys_arlen),
      .s_arsize      (sys_arsize),
      .s_arburst     (sys_arburst),
      .s_arvalid     (sys_arvalid),
      .s_arready     (sys_arready),
      .s_rid         (sys_rid),
      .s_rdata       (sys_rdata),
      .s_rresp       (sys_rresp),
      .s_rlast       (sys_rlast),
      .s_rvalid      (sys_rvalid),
      .s_rready      (sys_rready),
      .pm_close      (pm_close),
      .sp_idle       (sp_idle),
      .sp_arl_addr   (sp_arl_addr),
      .ad_arl_hit    (ad_arl_hit),
      .ad_arl_ok     (ad_arl_ok),
      .ad_arl_cs     (ad_arl_cs),
      .sp_awl_addr   (sp_awl_addr),
      .ad_awl_hit    (ad_awl_hit),
      .ad_awl_ok     (ad_awl_ok),
      .ad_awl_cs     (ad_awl_cs),
      .sp_rrq_valid  (sp_rrq_valid),
      .ad_rrq_ready  (ad_rrq_ready),
      .ad_rrq_refused(ad_rrq_refused),
      .sp_rrq_cs     (sp_rrq_cs),
      .sp_rrq_addr   (sp_rrq_addr),
      .sp_rrq_len    (sp_rrq_len),
      .sp_rrq_wrap_lg(sp_rrq_wrap_lg),
      .sp_rrq_id     (sp_rrq_id),
      .sp_wrq_valid  (sp_wrq_valid),
      .ad_wrq_ready  (ad_wrq_ready),
      .sp_wrq_cs     (sp_wrq_cs),
      .sp_wrq_addr   (sp_wrq_addr),
      .sp_wrq_len    (sp_wrq_len),
      .sp_wrq_wrap_lg(sp_wrq_wrap_lg),
      .sp_wrq_id     (sp_wrq_id),
      .ad_cs_ok      (ad_cs_ok),
      .ad_cs_held    (ad_cs_held),
      .sp_wr_open    (sp_wr_open),
      .sp_wb_load    (sp_wb_load),
      .sp_wb_push    (sp_wb_push),
      .sp_wb_data    (sp_wb_data),
      .sp_wb_strb    (sp_wb_strb),
      .wb_ready      (ch_wb_ready),
      .rb_valid      (ch_rb_valid),
      .rb_data       (ch_rb_data),
      .rb_err        (ch_rb_err),
      .sp_rb_pop     (sp_rb_pop)
  );

  // XIP PORT AND BUFFER
  // A deep power-down entry flushes the lines the same way a map change does
  wire xp_flush = rg_xip_flush || pm_xip_flush;

  els_xip u_xip (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .dft_cg_enable  (dft_cg_enable),
      .cfg_gate_hold  (rg_pwr_hold),
      .x_arid         (xip_arid),
      .x_araddr       (xip_araddr),
      .x_arlen        (xip_arlen),
      .x_arsize       (xip_arsize),
      .x_arburst      (xip_arburst),
      .x_arvalid      (xip_arvalid),
      .x_arready      (xip_arready),
      .x_rid          (xip_rid),
      .x_rdata        (xip_rdata),
      .x_rresp        (xip_rresp),
      .x_rlast        (xip_rlast),
      .x_rvalid       (xip_rvalid),
      .x_rready       (xip_rready),
      .pm_close       (pm_close),
      .xp_idle        (xp_idle),
      .pf_depth       (rg_pf_depth),
      .rg_xip_flush   (xp_flush),
      .xp_xl_addr     (xp_xl_addr),
      .ad_xl_hit      (ad_xl_hit),
      .ad_xl_ok       (ad_xl_ok),
      .ad_xl_cs       (ad_xl_cs),
      .xb_xrq_valid   (xb_xrq_valid),
      .ad_xrq_ready   (ad_xrq_ready),
      .ad_xrq_drop    (ad_xrq_drop),
      .xb_xrq_cs      (xb_xrq_cs),
      .xb_xrq_addr    (xb_xrq_addr),
      .xb_xrq_prefetch(xb_xrq_prefetch),
      .xb_xrq_line    (xb_xrq_line),
      .ad_inv_valid   (ad_inv_valid),
      .ad_inv_addr    (ad_inv_addr),
      .ad_inv_len     (ad_inv_len),
      .sc_free        (ch_free),
      .rp_xw_valid    (ch_xw_valid),
      .rp_xw_line     (ch_xw_line),
      .rp_xw_word     (ch_xw_word),
      .rp_xw_data     (ch_xw_data),
      .rp_xw_err      (ch_xw_err)
  );

  // ADDRESS DECODER
  els_addr_dec u_addr_dec (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .rg_cs_base     (rg_cs_base),
      .rg_cs_size_lg  (rg_cs_size_lg),
      .rg_cs_en       (rg_cs_en),
      .rg_cs_valid    (dt_valid),
      .rg_hold        (rg_hold),
      .rg_wr_hold     (rg_wr_hold),
      .pm_close       (pm_close),
      .sp_arl_addr    (sp_arl_addr),
      .ad_arl_hit     (ad_arl_hit),
      .ad_arl_ok      (ad_arl_ok),
      .ad_arl_cs      (ad_arl_cs),
      .sp_awl_addr    (sp_awl_addr),
      .ad_awl_hit     (ad_awl_hit),
      .ad_awl_ok      (ad_awl_ok),
      .ad_awl_cs      (ad_awl_cs),
      .xp_xl_addr     (xp_xl_addr),
      .ad_xl_hit      (ad_xl_hit),
      .ad_xl_ok       (ad_xl_ok),
      .ad_xl_cs       (ad_xl_cs),
      .sp_rrq_valid   (sp_rrq_valid),
      .ad_rrq_ready   (ad_rrq_ready),
      .ad_rrq_refused (ad_rrq_refused),
      .sp_rrq_cs      (sp_rrq_cs),
      .sp_rrq_addr    (sp_rrq_addr),
      .sp_rrq_len     (sp_rrq_len),
      .sp_rrq_wrap_lg (sp_rrq_wrap_lg),
      .sp_rrq_id      (sp_rrq_id),
      .sp_wrq_valid   (sp_wrq_valid),
      .ad_wrq_ready   (ad_wrq_ready),
      .sp_wrq_cs      (sp_wrq_cs),
      .sp_wrq_addr    (sp_wrq_addr),
      .sp_wrq_len     (sp_wrq_len),
      .sp_wrq_wrap_lg (sp_wrq_wrap_lg),
      .sp_wrq_id      (sp_wrq_id),
      .ad_cs_ok       (ad_cs_ok),
      .ad_cs_held     (ad_cs_held),
      .xb_xrq_valid   (xb_xrq_valid),
      .ad_xrq_ready   (ad_xrq_ready),
      .ad_xrq_drop    (ad_xrq_drop),
      .xb_xrq_cs      (xb_xrq_cs),
      .xb_xrq_addr    (xb_xrq_addr),
      .xb_xrq_prefetch(xb_xrq_prefetch),
      .xb_xrq_line    (xb_xrq_line),
      .ad_inv_valid   (ad_inv_valid),
      .ad_inv_addr    (ad_inv_addr),
      .ad_inv_len     (ad_inv_len),
      .ad_enq_valid   (ad_enq_valid),
      .ch_enq_ready   (ch_enq_ready),
      .ad_enq_write   (ad_enq_write),
      .ad_enq_src     (ad_enq_src),
      .ad_enq_tag     (ad_enq_tag),
      .ad_enq_cs      (ad_enq_cs),
      .ad_enq_addr    (ad_enq_addr),
      .ad_enq_len     (ad_enq_len),
      .ad_enq_wrap_lg (ad_enq_wrap_lg)
  );

  // REGISTERS AND TEMPLATE TABLE
  els_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .paddr               (apb_paddr),
      .psel                (apb_psel),
      .penable             (apb_penable),
      .pwrite              (apb_pwrite),
      .pwdata              (apb_pwdata),
      .pstrb               (apb_pstrb),
      .pprot               (apb_pprot),
      .prdata              (apb_prdata),
      .pready              (apb_pready),
      .pslverr             (apb_pslverr),
      .irq                 (irq),
      .rg_cs_base          (rg_cs_base),
      .rg_cs_size_lg       (rg_cs_size_lg),
      .rg_cs_en            (rg_cs_en),
      .rg_cs_var_lat       (rg_cs_var_lat),
      .rg_cs_lat           (rg_cs_lat),
      .rg_cs_wrap_mode     (rg_cs_wrap_mode),
      .rg_cs_wrap_lg       (rg_cs_wrap_lg),
      .rg_cs_ck_div        (rg_cs_ck_div),
      .rg_cs_page_lg       (rg_cs_page_lg),
      .rg_cs_cs_max        (rg_cs_cs_max),
      .rg_cs_hmin          (rg_cs_hmin),
      .rg_cs_timeout       (rg_cs_timeout),
      .rg_cs_wake_pulse    (rg_cs_wake_pulse),
      .rg_cs_wake_time     (rg_cs_wake_time),
      .rg_ch_rxdly         (rg_ch_rxdly),
      .rg_pf_depth         (rg_pf_depth),
      .rg_wr_age           (rg_wr_age),
      .rg_wr_wmark         (rg_wr_wmark),
      .rg_pattern          (rg_pattern),
      .rg_hold             (rg_hold),
      .rg_wr_hold          (rg_wr_hold),
      .sp_wr_open          (sp_wr_open),
      .ch_idle             (ch_idle),
      .rg_xip_flush        (rg_xip_flush),
      .rg_mt_valid         (rg_mt_valid),
      .ch_mt_ready         (ch_mt_ready),
      .rg_mt_kind          (rg_mt_kind),
      .rg_mt_cs            (rg_mt_cs),
      .rg_mt_tmpl          (rg_mt_tmpl),
      .ch_mt_done          (ch_mt_done),
      .ch_timeout_evt      (ch_timeout_evt),
      .ch_tt_idx           (ch_tt_idx),
      .rg_tt_entry         (rg_tt_entry),
      .dt_strobe           (dt_strobe),
      .dt_deskew           (dt_deskew),
      .dt_valid            (dt_valid),
      .dt_tracked          (dt_tracked),
      .dt_early            (dt_early),
      .dt_late             (dt_late),
      .dt_pending          (dt_pending),
      .dt_drift            (dt_drift),
      .dt_probes           (dt_probes),
      .dt_fails            (dt_fails),
      .dt_starved          (dt_starved),
      .dt_err              (dt_err),
      .dt_rate             (dt_rate),
      .dt_kref_e           (dt_kref_e),
      .dt_kref_l           (dt_kref_l),
      .dt_kref_ok          (dt_kref_ok),
      .dt_offset           (dt_offset),
      .dt_acq              (dt_acq),
      .rg_allow_share      (rg_allow_share),
      .ma_allow_level      (ma_allow_level),
      .rg_code_we          (rg_code_we),
      .rg_code_strobe      (rg_code_strobe),
      .rg_code_deskew      (rg_code_deskew),
      .rg_code_valid       (rg_code_valid),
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
      .rg_tr_start         (rg_tr_start),
      .tr_busy             (tr_busy),
      .tr_done             (tr_done),
      .tr_fail             (tr_fail),
      .tr_cs               (tr_cs),
      .tr_reason           (tr_reason),
      .tr_verified         (tr_verified),
      .tr_retrained        (tr_retrained),
      .tr_taps_ck          (tr_taps_ck),
      .tr_early            (tr_early),
      .tr_late             (tr_late),
      .tr_centre           (tr_centre),
      .tr_rxdly_we         (tr_rxdly_we),
      .tr_rxdly            (tr_rxdly),
      .tr_ts_we            (tr_ts_we),
      .tr_ts_idx           (tr_ts_idx),
      .tr_ts_wdata         (tr_ts_wdata),
      .tr_ts_ridx          (tr_ts_ridx),
      .ts_rdata            (ts_rdata),
      .cm_sw_req           (cm_sw_req),
      .cm_sw_cs            (cm_sw_cs),
      .cm_sw_old_ratio     (cm_sw_old_ratio),
      .cm_sw_new_ratio     (cm_sw_new_ratio),
      .tr_sw_done          (tr_sw_done),
      .rg_pwr_mode         (rg_pwr_mode),
      .rg_pwr_hold         (rg_pwr_hold),
      .pm_close            (pm_close),
      .pm_ack              (pwr_ack),
      .pm_state            (pm_state),
      .pm_retrained        (pm_retrained),
      .pm_vf_fail_evt      (pm_vf_fail_evt),
      .pm_wake_err_evt     (pm_wake_err_evt),
      .cm_wake_req         (cm_wake_req),
      .cm_wake_verify      (cm_wake_verify),
      .pm_wake_done        (pm_wake_done),
      .rg_pd_en            (rg_pd_en),
      .rg_pd_we            (rg_pd_we),
      .rg_pd_re            (rg_pd_re),
      .rg_pd_addr          (rg_pd_addr),
      .rg_pd_wdata         (rg_pd_wdata),
      .pd_rdata            (pd_rdata),
      .pd_valid            (pd_valid),
      .pd_src              (pd_src),
      .pd_code             (pd_code),
      .pd_value            (pd_value)
  );

  // DRIFT PREDICTOR
  els_pred u_pred (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .dft_cg_enable(dft_cg_enable),
      .cfg_gate_hold(rg_pwr_hold),
      .temp_code    (temp_code),
      .temp_valid   (temp_valid),
      .rg_pd_en     (rg_pd_en),
      .rg_pd_we     (rg_pd_we),
      .rg_pd_re     (rg_pd_re),
      .rg_pd_addr   (rg_pd_addr),
      .rg_pd_wdata  (rg_pd_wdata),
      .pd_rdata     (pd_rdata),
      .dt_pd_req    (dt_pd_req),
      .dt_pd_tag    (dt_pd_tag),
      .dt_pd_code   (dt_pd_code),
      .pd_req_ready (pd_req_ready),
      .pd_valid     (pd_valid),
      .pd_src       (pd_src),
      .pd_ch        (pd_ch),
      .pd_tag       (pd_tag),
      .pd_code      (pd_code),
      .pd_value     (pd_value),
      .pd_reload    (pd_reload),
      .pd_last_code (pd_last_code),
      .pd_last_valid(pd_last_valid),
      .pd_gate_en   (pd_gate_en)
  );

  // POWER MANAGER
  // A verify outcome is read only with its own done pulse, so the channel's flags serve both CS
  wire [NUM_CS-1:0] tr_vf_fail = {{CS_PER_CH{tr_vf_fail_ch[1]}}, {CS_PER_CH{tr_vf_fail_ch[0]}}};
  wire [NUM_CS-1:0] tr_vf_bad = {{CS_PER_CH{tr_vf_bad_ch[1]}}, {CS_PER_CH{tr_vf_bad_ch[0]}}};

  els_pwr u_pwr (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .pwr_req        (pwr_req),
      .pwr_ack        (pwr_ack),
      .rg_pwr_mode    (rg_pwr_mode),
      .rg_cs_en       (rg_cs_en),
      .rg_cs_wake_time(rg_cs_wake_time),
      .sp_idle        (sp_idle),
      .xp_idle        (xp_idle),
      .ch_idle        (ch_idle),
      .tr_busy        (tr_busy),
      .rg_hold        (rg_hold),
      .pm_close       (pm_close),
      .pm_hold        (pm_hold),
      .pm_block       (pm_block),
      .pm_xip_flush   (pm_xip_flush),
      .pm_op_valid    (pm_op_valid),
      .pm_op_ready    (pm_op_ready),
      .pm_op_kind     (pm_op_kind),
      .pm_op_cs       (pm_op_cs),
      .pm_op_tmpl     (pm_op_tmpl),
      .pm_op_done     (pm_op_done),
      .pm_apply       (pm_apply),
      .pm_vf_req      (pm_vf_req),
      .dt_applied     (dt_applied),
      .tr_vf_done     (tr_vf_done),
      .tr_vf_fail     (tr_vf_fail),
      .tr_vf_bad      (tr_vf_bad),
      .cm_wake_req    (cm_wake_req),
      .cm_wake_verify (cm_wake_verify),
      .pm_wake_done   (pm_wake_done),
      .rg_mt_valid    (rg_mt_valid),
      .ch_mt_ready    (ch_mt_ready),
      .rg_mt_kind     (rg_mt_kind),
      .rg_mt_cs       (rg_mt_cs),
      .ch_mt_done     (ch_mt_done),
      .pm_state       (pm_state),
      .pm_retrained   (pm_retrained),
      .pm_vf_fail_evt (pm_vf_fail_evt),
      .pm_wake_err_evt(pm_wake_err_evt)
  );

  // PHY BUSES, ONE SLICE PER CHANNEL
  wire [NUM_CH-1:0] phy_ck_en;
  wire [NUM_CH-1:0] phy_ck_div;
  wire [NUM_CH*CS_PER_CH-1:0] phy_cs_n;
  wire [NUM_CH*PHY_DQ_W-1:0] phy_dq_out;
  wire [NUM_CH-1:0] phy_dq_oe;
  wire [NUM_CH*PHY_RWDS_W-1:0] phy_rwds_out;
  wire [NUM_CH-1:0] phy_rwds_oe;
  wire [NUM_CH-1:0] phy_rx_valid;
  wire [NUM_CH*PHY_RWDS_W-1:0] phy_rwds_in;
  wire [NUM_CH*PHY_DQ_W-1:0] phy_dq_in;
  wire [NUM_CH*STROBE_W-1:0] phy_strobe_code;
  wire [NUM_CH*DESKEW_BUS_W-1:0] phy_deskew_code;

  // CHANNELS
  // The gate enables are observed by the testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_CH-1:0] ch_gate_en;
  /* verilator lint_on UNUSEDSIGNAL */

  els_chan u_chan0 (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .dft_cg_enable        (dft_cg_enable),
      .ch_id                (1'b0),
      .cfg_en               (rg_cs_en[1:0]),
      .cfg_var_lat          (rg_cs_var_lat[1:0]),
      .cfg_lat              (rg_cs_lat[0+:CS_PER_CH*LAT_W]),
      .cfg_wrap_mode        (rg_cs_wrap_mode[1:0]),
      .cfg_wrap_lg          (rg_cs_wrap_lg[0+:CS_PER_CH*WRAP_LG_W]),
      .cfg_ck_div           (rg_cs_ck_div[1:0]),
      .cfg_page_lg          (rg_cs_page_lg[0+:CS_PER_CH*PAGE_LG_W]),
      .cfg_cs_max           (rg_cs_cs_max[0+:CS_PER_CH*CS_MAX_W]),
      .cfg_hmin             (rg_cs_hmin[0+:CS_PER_CH*CS_HMIN_W]),
      .cfg_timeout          (rg_cs_timeout[0+:CS_PER_CH*TIMEOUT_W]),
      .cfg_wake_pulse       (rg_cs_wake_pulse[0+:CS_PER_CH*WAKE_PULSE_W]),
      .cfg_rxdly            (rg_ch_rxdly[0+:RXDLY_W]),
      .cfg_wr_age           (rg_wr_age),
      .cfg_wr_wmark         (rg_wr_wmark),
      .cfg_pattern          (rg_pattern),
      .cfg_gate_hold        (rg_pwr_hold),
      .ch_gate_en           (ch_gate_en[0]),
      .ch_tt_idx            (ch_tt_idx[0+:TMPL_IDX_W]),
      .tt_entry             (rg_tt_entry[0+:TMPL_ENTRY_W]),
      .enq_valid            (ad_enq_valid[0]),
      .enq_ready            (ch_enq_ready[0]),
      .enq_write            (ad_enq_write[0]),
      .enq_src              (ad_enq_src[0+:SRC_W]),
      .enq_tag              (ad_enq_tag[0+:TAG_W]),
      .enq_cs               (ad_enq_cs[0]),
      .enq_addr             (ad_enq_addr[0+:DEV_ADDR_W]),
      .enq_len              (ad_enq_len[0+:LEN_W]),
      .enq_wrap_lg          (ad_enq_wrap_lg[0+:WRAP_LG_W]),
      .ch_free              (ch_free[0+:QUEUE_CNT_W]),
      .ch_idle              (ch_idle[0]),
      .wb_load              (sp_wb_load[0]),
      .wb_push              (sp_wb_push[0]),
      .wb_data              (sp_wb_data),
      .wb_strb              (sp_wb_strb),
      .wb_ready             (ch_wb_ready[0]),
      .rb_valid             (ch_rb_valid[0]),
      .rb_data              (ch_rb_data[0+:AXI_DATA_W]),
      .rb_err               (ch_rb_err[0]),
      .rb_pop               (sp_rb_pop[0]),
      .xw_valid             (ch_xw_valid[0]),
      .xw_line              (ch_xw_line[0+:XIP_LINE_W]),
      .xw_word              (ch_xw_word[0+:XIP_WORD_W]),
      .xw_data              (ch_xw_data[0+:AXI_DATA_W]),
      .xw_err               (ch_xw_err[0]),
      .mt_valid             (rg_mt_valid[0]),
      .mt_ready             (ch_mt_ready[0]),
      .mt_kind              (rg_mt_kind[0+:OP_KIND_W]),
      .mt_cs                (rg_mt_cs[0]),
      .mt_tmpl              (rg_mt_tmpl[0+:TMPL_IDX_W]),
      .mt_done              (ch_mt_done[0]),
      .rg_tr_start          (rg_tr_start[1:0]),
      .tr_busy              (tr_busy[1:0]),
      .tr_done              (tr_done[0]),
      .tr_fail              (tr_fail[0]),
      .tr_cs                (tr_cs[0]),
      .tr_reason            (tr_reason[0+:REASON_W]),
      .tr_verified          (tr_verified[0]),
      .tr_retrained         (tr_retrained[0]),
      .tr_taps_ck           (tr_taps_ck[0+:TAPS_CK_W]),
      .tr_early             (tr_early[0+:EYE_W]),
      .tr_late              (tr_late[0+:EYE_W]),
      .tr_centre            (tr_centre[0+:EYE_W]),
      .tr_rxdly_we          (tr_rxdly_we[0]),
      .tr_rxdly             (tr_rxdly[0+:RXDLY_W]),
      .cm_sw_req            (cm_sw_req[0]),
      .cm_sw_cs             (cm_sw_cs[0]),
      .cm_sw_old_ratio      (cm_sw_old_ratio[0]),
      .cm_sw_new_ratio      (cm_sw_new_ratio[0]),
      .tr_sw_done           (tr_sw_done[0]),
      .pm_vf_req            (pm_vf_req[1:0]),
      .tr_vf_done           (tr_vf_done[1:0]),
      .tr_vf_fail           (tr_vf_fail_ch[0]),
      .tr_vf_bad            (tr_vf_bad_ch[0]),
      .tr_ts_we             (tr_ts_we[0]),
      .tr_ts_idx            (tr_ts_idx[1:0]),
      .tr_ts_wdata          (tr_ts_wdata[0+:TSET_W]),
      .tr_ts_ridx           (tr_ts_ridx[1:0]),
      .ts_rdata             (ts_rdata[0+:TSET_W]),
      .cfg_trk_period       (rg_trk_period[0+:CS_PER_CH*TRK_PERIOD_W]),
      .cfg_trk_starve       (rg_trk_starve[0+:CS_PER_CH*TRK_STARVE_W]),
      .cfg_trk_min_eye      (rg_trk_min_eye[0+:CS_PER_CH*EYE_W]),
      .cfg_trk_auto         (rg_trk_auto[1:0]),
      .cfg_trk_en           (rg_trk_en[1:0]),
      .cfg_trk_acq_shift    (rg_trk_acq_shift[0+:CS_PER_CH*TRK_ACQ_SHIFT_W]),
      .cfg_trk_pos_shift    (rg_trk_pos_shift[0+:CS_PER_CH*TRK_POS_SHIFT_W]),
      .cfg_trk_rate_shift   (rg_trk_rate_shift[0+:CS_PER_CH*TRK_RATE_SHIFT_W]),
      .cfg_trk_width_shift  (rg_trk_width_shift[0+:CS_PER_CH*TRK_WIDTH_SHIFT_W]),
      .cfg_trk_acq_len      (rg_trk_acq_len[0+:CS_PER_CH*TRK_ACQ_LEN_W]),
      .cfg_trk_acq_pos_shift(rg_trk_acq_pos_shift[0+:CS_PER_CH*TRK_POS_SHIFT_W]),
      .cfg_trk_acq_thresh   (rg_trk_acq_thresh[0+:CS_PER_CH*TRK_ACQ_THRESH_W]),
      .cfg_trk_acq_run      (rg_trk_acq_run[0+:CS_PER_CH*TRK_ACQ_RUN_W]),
      .cfg_trk_acq_settle   (rg_trk_acq_settle[0+:CS_PER_CH*TRK_ACQ_SETTLE_W]),
      .cfg_trk_acq_starve   (rg_trk_acq_starve[0+:CS_PER_CH*TRK_ACQ_STARVE_W]),
      .cfg_trk_sleep_cap    (rg_trk_sleep_cap[0+:CS_PER_CH*TRK_SLEEP_CAP_W]),
      .cfg_allow_share      (rg_allow_share[0+:ALLOW_SHARE_W]),
      .rg_code_we           (rg_code_we[1:0]),
      .rg_code_strobe       (rg_code_strobe),
      .rg_code_deskew       (rg_code_deskew),
      .rg_code_valid        (rg_code_valid),
      .dt_strobe            (dt_strobe[0+:CS_PER_CH*STROBE_W]),
      .dt_deskew            (dt_deskew[0+:CS_PER_CH*DESKEW_BUS_W]),
      .dt_valid             (dt_valid[1:0]),
      .dt_early             (dt_early[0+:CS_PER_CH*EYE_W]),
      .dt_late              (dt_late[0+:CS_PER_CH*EYE_W]),
      .dt_tracked           (dt_tracked[1:0]),
      .dt_pending           (dt_pending[0+:CS_PER_CH*PRED_W]),
      .dt_applied           (dt_applied[1:0]),
      .dt_drift             (dt_drift[0+:CS_PER_CH*DRIFT_W]),
      .dt_probes            (dt_probes[0+:CS_PER_CH*TRK_CNT_W]),
      .dt_fails             (dt_fails[0+:CS_PER_CH*TRK_CNT_W]),
      .dt_starved           (dt_starved[0+:CS_PER_CH*TRK_CNT_W]),
      .dt_err               (dt_err[1:0]),
      .dt_rate              (dt_rate[0+:CS_PER_CH*TRK_RATE_W]),
      .dt_kref_e            (dt_kref_e[0+:CS_PER_CH*EDGE_FX_W]),
      .dt_kref_l            (dt_kref_l[0+:CS_PER_CH*EDGE_FX_W]),
      .dt_kref_ok           (dt_kref_ok[0+:CS_PER_CH*2]),
      .dt_offset            (dt_offset[0+:CS_PER_CH*TRKE_OFFSET_W]),
      .dt_acq               (dt_acq[1:0]),
      .ma_allow_level       (ma_allow_level[0+:ALLOW_LEVEL_W]),
      .pd_en                (rg_pd_en),
      .pd_valid             (pd_valid),
      .pd_src               (pd_src),
      .pd_ch                (pd_ch),
      .pd_tag               (pd_tag),
      .pd_code              (pd_code),
      .pd_value             (pd_value),
      .pd_reload            (pd_reload),
      .pd_last_code         (pd_last_code),
      .dt_pd_req            (dt_pd_req[0]),
      .dt_pd_tag            (dt_pd_tag[0]),
      .dt_pd_code           (dt_pd_code[0+:TEMP_W]),
      .pd_req_ready         (pd_req_ready[0]),
      .pm_block             (pm_block[1:0]),
      .pm_op_valid          (pm_op_valid[0]),
      .pm_op_ready          (pm_op_ready[0]),
      .pm_op_kind           (pm_op_kind[0+:OP_KIND_W]),
      .pm_op_cs             (pm_op_cs[0]),
      .pm_op_tmpl           (pm_op_tmpl[0+:TMPL_IDX_W]),
      .pm_op_done           (pm_op_done[0]),
      .pm_apply             (pm_apply[1:0]),
      .pm_hold              (pm_hold[0]),
      .pm_close             (pm_close),
      .timeout_evt          (ch_timeout_evt[0]),
      .phy_ck_en            (phy_ck_en[0]),
      .phy_ck_div           (phy_ck_div[0]),
      .phy_cs_n             (phy_cs_n[0+:CS_PER_CH]),
      .phy_dq_out           (phy_dq_out[0+:PHY_DQ_W]),
      .phy_dq_oe            (phy_dq_oe[0]),
      .phy_rwds_out         (phy_rwds_out[0+:PHY_RWDS_W]),
      .phy_rwds_oe          (phy_rwds_oe[0]),
      .phy_rx_valid         (phy_rx_valid[0]),
      .phy_rwds_in          (phy_rwds_in[0+:PHY_RWDS_W]),
      .phy_dq_in            (phy_dq_in[0+:PHY_DQ_W]),
      .phy_strobe_code      (phy_strobe_code[0+:STROBE_W]),
      .phy_deskew_code      (phy_deskew_code[0+:DESKEW_BUS_W])
  );

  els_chan u_chan1 (
      .clk(clk),
      .rst_n(rst_n_sync),
      .dft_cg_enable(dft_cg_enable),
      .ch_id(1'b1),
      .cfg_en(rg_cs_en[3:2]),
      .cfg_var_lat(rg_cs_var_lat[3:2]),
      .cfg_lat(rg_cs_lat[1*CS_PER_CH*LAT_W+:CS_PER_CH*LAT_W]),
      .cfg_wrap_mode(rg_cs_wrap_mode[3:2]),
      .cfg_wrap_lg(rg_cs_wrap_lg[1*CS_PER_CH*WRAP_LG_W+:CS_PER_CH*WRAP_LG_W]),
      .cfg_ck_div(rg_cs_ck_div[3:2]),
      .cfg_page_lg(rg_cs_page_lg[1*CS_PER_CH*PAGE_LG_W+:CS_PER_CH*PAGE_LG_W]),
      .cfg_cs_max(rg_cs_cs_max[1*CS_PER_CH*CS_MAX_W+:CS_PER_CH*CS_MAX_W]),
      .cfg_hmin(rg_cs_hmin[1*CS_PER_CH*CS_HMIN_W+:CS_PER_CH*CS_HMIN_W]),
      .cfg_timeout(rg_cs_timeout[1*CS_PER_CH*TIMEOUT_W+:CS_PER_CH*TIMEOUT_W]),
      .cfg_wake_pulse(rg_cs_wake_pulse[1*CS_PER_CH*WAKE_PULSE_W+:CS_PER_CH*WAKE_PULSE_W]),
      .cfg_rxdly(rg_ch_rxdly[1*RXDLY_W+:RXDLY_W]),
      .cfg_wr_age(rg_wr_age),
      .cfg_wr_wmark(rg_wr_wmark),
      .cfg_pattern(rg_pattern),
      .cfg_gate_hold(rg_pwr_hold),
      .ch_gate_en(ch_gate_en[1]),
      .ch_tt_idx(ch_tt_idx[1*TMPL_IDX_W+:TMPL_IDX_W]),
      .tt_entry(rg_tt_entry[1*TMPL_ENTRY_W+:TMPL_ENTRY_W]),
      .enq_valid(ad_enq_valid[1]),
      .enq_ready(ch_enq_ready[1]),
      .enq_write(ad_enq_write[1]),
      .enq_src(ad_enq_src[1*SRC_W+:SRC_W]),
      .enq_tag(ad_enq_tag[1*TAG_W+:TAG_W]),
      .enq_cs(ad_enq_cs[1]),
      .enq_addr(ad_enq_addr[1*DEV_ADDR_W+:DEV_ADDR_W]),
      .enq_len(ad_enq_len[1*LEN_W+:LEN_W]),
      .enq_wrap_lg(ad_enq_wrap_lg[1*WRAP_LG_W+:WRAP_LG_W]),
      .ch_free(ch_free[1*QUEUE_CNT_W+:QUEUE_CNT_W]),
      .ch_idle(ch_idle[1]),
      .wb_load(sp_wb_load[1]),
      .wb_push(sp_wb_push[1]),
      .wb_data(sp_wb_data),
      .wb_strb(sp_wb_strb),
      .wb_ready(ch_wb_ready[1]),
      .rb_valid(ch_rb_valid[1]),
      .rb_data(ch_rb_data[1*AXI_DATA_W+:AXI_DATA_W]),
      .rb_err(ch_rb_err[1]),
      .rb_pop(sp_rb_pop[1]),
      .xw_valid(ch_xw_valid[1]),
      .xw_line(ch_xw_line[1*XIP_LINE_W+:XIP_LINE_W]),
      .xw_word(ch_xw_word[1*XIP_WORD_W+:XIP_WORD_W]),
      .xw_data(ch_xw_data[1*AXI_DATA_W+:AXI_DATA_W]),
      .xw_err(ch_xw_err[1]),
      .mt_valid(rg_mt_valid[1]),
      .mt_ready(ch_mt_ready[1]),
      .mt_kind(rg_mt_kind[1*OP_KIND_W+:OP_KIND_W]),
      .mt_cs(rg_mt_cs[1]),
      .mt_tmpl(rg_mt_tmpl[1*TMPL_IDX_W+:TMPL_IDX_W]),
      .mt_done(ch_mt_done[1]),
      .rg_tr_start(rg_tr_start[3:2]),
      .tr_busy(tr_busy[3:2]),
      .tr_done(tr_done[1]),
      .tr_fail(tr_fail[1]),
      .tr_cs(tr_cs[1]),
      .tr_reason(tr_reason[1*REASON_W+:REASON_W]),
      .tr_verified(tr_verified[1]),
      .tr_retrained(tr_retrained[1]),
      .tr_taps_ck(tr_taps_ck[1*TAPS_CK_W+:TAPS_CK_W]),
      .tr_early(tr_early[1*EYE_W+:EYE_W]),
      .tr_late(tr_late[1*EYE_W+:EYE_W]),
      .tr_centre(tr_centre[1*EYE_W+:EYE_W]),
      .tr_rxdly_we(tr_rxdly_we[1]),
      .tr_rxdly(tr_rxdly[1*RXDLY_W+:RXDLY_W]),
      .cm_sw_req(cm_sw_req[1]),
      .cm_sw_cs(cm_sw_cs[1]),
      .cm_sw_old_ratio(cm_sw_old_ratio[1]),
      .cm_sw_new_ratio(cm_sw_new_ratio[1]),
      .tr_sw_done(tr_sw_done[1]),
      .pm_vf_req(pm_vf_req[3:2]),
      .tr_vf_done(tr_vf_done[3:2]),
      .tr_vf_fail(tr_vf_fail_ch[1]),
      .tr_vf_bad(tr_vf_bad_ch[1]),
      .tr_ts_we(tr_ts_we[1]),
      .tr_ts_idx(tr_ts_idx[3:2]),
      .tr_ts_wdata(tr_ts_wdata[1*TSET_W+:TSET_W]),
      .tr_ts_ridx(tr_ts_ridx[3:2]),
      .ts_rdata(ts_rdata[1*TSET_W+:TSET_W]),
      .cfg_trk_period(rg_trk_period[1*CS_PER_CH*TRK_PERIOD_W+:CS_PER_CH*TRK_PERIOD_W]),
      .cfg_trk_starve(rg_trk_starve[1*CS_PER_CH*TRK_STARVE_W+:CS_PER_CH*TRK_STARVE_W]),
      .cfg_trk_min_eye(rg_trk_min_eye[1*CS_PER_CH*EYE_W+:CS_PER_CH*EYE_W]),
      .cfg_trk_auto(rg_trk_auto[3:2]),
      .cfg_trk_en(rg_trk_en[3:2]),
      .cfg_trk_acq_shift(rg_trk_acq_shift[1*CS_PER_CH*TRK_ACQ_SHIFT_W+:CS_PER_CH*TRK_ACQ_SHIFT_W]),
      .cfg_trk_pos_shift(rg_trk_pos_shift[1*CS_PER_CH*TRK_POS_SHIFT_W+:CS_PER_CH*TRK_POS_SHIFT_W]),
      .cfg_trk_rate_shift(rg_trk_rate_shift[1*CS_PER_CH*TRK_RATE_SHIFT_W+:CS_PER_CH*TRK_RATE_SHIFT_W]),
      .cfg_trk_width_shift(rg_trk_width_shift[1*CS_PER_CH*TRK_WIDTH_SHIFT_W+:CS_PER_CH*TRK_WIDTH_SHIFT_W]),
      .cfg_trk_acq_len(rg_trk_acq_len[1*CS_PER_CH*TRK_ACQ_LEN_W+:CS_PER_CH*TRK_ACQ_LEN_W]),
      .cfg_trk_acq_pos_shift(rg_trk_acq_pos_shift[1*CS_PER_CH*TRK_POS_SHIFT_W+:CS_PER_CH*TRK_POS_SHIFT_W]),
      .cfg_trk_acq_thresh(rg_trk_acq_thresh[1*CS_PER_CH*TRK_ACQ_THRESH_W+:CS_PER_CH*TRK_ACQ_THRESH_W]),
      .cfg_trk_acq_run(rg_trk_acq_run[1*CS_PER_CH*TRK_ACQ_RUN_W+:CS_PER_CH*TRK_ACQ_RUN_W]),
      .cfg_trk_acq_settle(rg_trk_acq_settle[1*CS_PER_CH*TRK_ACQ_SETTLE_W+:CS_PER_CH*TRK_ACQ_SETTLE_W]),
      .cfg_trk_acq_starve(rg_trk_acq_starve[1*CS_PER_CH*TRK_ACQ_STARVE_W+:CS_PER_CH*TRK_ACQ_STARVE_W]),
      .cfg_trk_sleep_cap(rg_trk_sleep_cap[1*CS_PER_CH*TRK_SLEEP_CAP_W+:CS_PER_CH*TRK_SLEEP_CAP_W]),
      .cfg_allow_share(rg_allow_share[1*ALLOW_SHARE_W+:ALLOW_SHARE_W]),
      .rg_code_we(rg_code_we[3:2]),
      .rg_code_strobe(rg_code_strobe),
      .rg_code_deskew(rg_code_deskew),
      .rg_code_valid(rg_code_valid),
      .dt_strobe(dt_strobe[1*CS_PER_CH*STROBE_W+:CS_PER_CH*STROBE_W]),
      .dt_deskew(dt_deskew[1*CS_PER_CH*DESKEW_BUS_W+:CS_PER_CH*DESKEW_BUS_W]),
      .dt_valid(dt_valid[3:2]),
      .dt_early(dt_early[1*CS_PER_CH*EYE_W+:CS_PER_CH*EYE_W]),
      .dt_late(dt_late[1*CS_PER_CH*EYE_W+:CS_PER_CH*EYE_W]),
      .dt_tracked(dt_tracked[3:2]),
      .dt_pending(dt_pending[1*CS_PER_CH*PRED_W+:CS_PER_CH*PRED_W]),
      .dt_applied(dt_applied[3:2]),
      .dt_drift(dt_drift[1*CS_PER_CH*DRIFT_W+:CS_PER_CH*DRIFT_W]),
      .dt_probes(dt_probes[1*CS_PER_CH*TRK_CNT_W+:CS_PER_CH*TRK_CNT_W]),
      .dt_fails(dt_fails[1*CS_PER_CH*TRK_CNT_W+:CS_PER_CH*TRK_CNT_W]),
      .dt_starved(dt_starved[1*CS_PER_CH*TRK_CNT_W+:CS_PER_CH*TRK_CNT_W]),
      .dt_err(dt_err[3:2]),
      .dt_rate(dt_rate[1*CS_PER_CH*TRK_RATE_W+:CS_PER_CH*TRK_RATE_W]),
      .dt_kref_e(dt_kref_e[1*CS_PER_CH*EDGE_FX_W+:CS_PER_CH*EDGE_FX_W]),
      .dt_kref_l(dt_kref_l[1*CS_PER_CH*EDGE_FX_W+:CS_PER_CH*EDGE_FX_W]),
      .dt_kref_ok(dt_kref_ok[1*CS_PER_CH*2+:CS_PER_CH*2]),
      .dt_offset(dt_offset[1*CS_PER_CH*TRKE_OFFSET_W+:CS_PER_CH*TRKE_OFFSET_W]),
      .dt_acq(dt_acq[3:2]),
      .ma_allow_level(ma_allow_level[1*ALLOW_LEVEL_W+:ALLOW_LEVEL_W]),
      .pd_en(rg_pd_en),
      .pd_valid(pd_valid),
      .pd_src(pd_src),
      .pd_ch(pd_ch),
      .pd_tag(pd_tag),
      .pd_code(pd_code),
      .pd_value(pd_value),
      .pd_reload(pd_reload),
      .pd_last_code(pd_last_code),
      .dt_pd_req(dt_pd_req[1]),
      .dt_pd_tag(dt_pd_tag[1]),
      .dt_pd_code(dt_pd_code[1*TEMP_W+:TEMP_W]),
      .pd_req_ready(pd_req_ready[1]),
      .pm_block(pm_block[3:2]),
      .pm_op_valid(pm_op_valid[1]),
      .pm_op_ready(pm_op_ready[1]),
      .pm_op_kind(pm_op_kind[1*OP_KIND_W+:OP_KIND_W]),
      .pm_op_cs(pm_op_cs[1]),
      .pm_op_tmpl(pm_op_tmpl[1*TMPL_IDX_W+:TMPL_IDX_W]),
      .pm_op_done(pm_op_done[1]),
      .pm_apply(pm_apply[3:2]),
      .pm_hold(pm_hold[1]),
      .pm_close(pm_close),
      .timeout_evt(ch_timeout_evt[1]),
      .phy_ck_en(phy_ck_en[1]),
      .phy_ck_div(phy_ck_div[1]),
      .phy_cs_n(phy_cs_n[1*CS_PER_CH+:CS_PER_CH]),
      .phy_dq_out(phy_dq_out[1*PHY_DQ_W+:PHY_DQ_W]),
      .phy_dq_oe(phy_dq_oe[1]),
      .phy_rwds_out(phy_rwds_out[1*PHY_RWDS_W+:PHY_RWDS_W]),
      .phy_rwds_oe(phy_rwds_oe[1]),
      .phy_rx_valid(phy_rx_valid[1]),
      .phy_rwds_in(phy_rwds_in[1*PHY_RWDS_W+:PHY_RWDS_W]),
      .phy_dq_in(phy_dq_in[1*PHY_DQ_W+:PHY_DQ_W]),
      .phy_strobe_code(phy_strobe_code[1*STROBE_W+:STROBE_W]),
      .phy_deskew_code(phy_deskew_code[1*DESKEW_BUS_W+:DESKEW_BUS_W])
  );

  // PHY PINS
  assign phy0_ck_en = phy_ck_en[0];
  assign phy0_ck_div = phy_ck_div[0];
  assign phy0_cs_n = phy_cs_n[1:0];
  assign phy0_dq_out = phy_dq_out[15:0];
  assign phy0_dq_oe = phy_dq_oe[0];
  assign phy0_rwds_out = phy_rwds_out[1:0];
  assign phy0_rwds_oe = phy_rwds_oe[0];
  assign phy0_strobe_code = phy_strobe_code[7:0];
  assign phy0_deskew_code = phy_deskew_code[39:0];
  assign phy1_ck_en = phy_ck_en[1];
  assign phy1_ck_div = phy_ck_div[1];
  assign phy1_cs_n = phy_cs_n[3:2];
  assign phy1_dq_out = phy_dq_out[31:16];
  assign phy1_dq_oe = phy_dq_oe[1];
  assign phy1_rwds_out = phy_rwds_out[3:2];
  assign phy1_rwds_oe = phy_rwds_oe[1];
  assign phy1_strobe_code = phy_strobe_code[15:8];
  assign phy1_deskew_code = phy_deskew_code[79:40];
  assign phy_rx_valid = {phy1_rx_valid, phy0_rx_valid};
  assign phy_rwds_in = {phy1_rwds_in, phy0_rwds_in};
  assign phy_dq_in = {phy1_dq_in, phy0_dq_in};

endmodule
