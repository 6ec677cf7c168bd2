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

    // Power manager and predictor are not built yet, so these inputs have no load
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire       pwr_req,
    output wire       pwr_ack,
    input  wire [9:0] temp_code,
    input  wire       temp_valid,
    /* verilator lint_on UNUSEDSIGNAL */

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
  wire [NUM_CS-1:0] rg_cs_valid;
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
  // Wake times wait for the power manager
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_CS*WAKE_TIME_W-1:0] rg_cs_wake_time;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_CS*STROBE_W-1:0] rg_cs_strobe;
  wire [NUM_CS*DESKEW_BUS_W-1:0] rg_cs_deskew;
  wire [NUM_CH*RXDLY_W-1:0] rg_ch_rxdly;
  wire [PF_DEPTH_W-1:0] rg_pf_depth;
  wire [AGE_W-1:0] rg_wr_age;
  wire [QUEUE_CNT_W-1:0] rg_wr_wmark;
  wire [127:0] rg_pattern;
  wire [NUM_CH-1:0] rg_hold;
  wire rg_xip_flush;
  wire [NUM_CH-1:0] rg_mt_valid;
  wire [NUM_CH*OP_KIND_W-1:0] rg_mt_kind;
  wire [NUM_CH-1:0] rg_mt_cs;
  wire [NUM_CH*TMPL_IDX_W-1:0] rg_mt_tmpl;
  wire [NUM_CH*TMPL_ENTRY_W-1:0] rg_tt_entry;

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

  // No power manager yet, so the ports never close and pwr_req is not acknowledged
  wire pm_close = 1'b0;
  assign pwr_ack = 1'b0;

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
  els_xip u_xip (
      .clk            (clk),
      .rst_n          (rst_n_sync),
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
      .pf_depth       (rg_pf_depth),
      .rg_xip_flush   (rg_xip_flush),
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
      .rg_cs_valid    (rg_cs_valid),
      .rg_hold        (rg_hold),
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
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .paddr           (apb_paddr),
      .psel            (apb_psel),
      .penable         (apb_penable),
      .pwrite          (apb_pwrite),
      .pwdata          (apb_pwdata),
      .pstrb           (apb_pstrb),
      .pprot           (apb_pprot),
      .prdata          (apb_prdata),
      .pready          (apb_pready),
      .pslverr         (apb_pslverr),
      .irq             (irq),
      .rg_cs_base      (rg_cs_base),
      .rg_cs_size_lg   (rg_cs_size_lg),
      .rg_cs_en        (rg_cs_en),
      .rg_cs_valid     (rg_cs_valid),
      .rg_cs_var_lat   (rg_cs_var_lat),
      .rg_cs_lat       (rg_cs_lat),
      .rg_cs_wrap_mode (rg_cs_wrap_mode),
      .rg_cs_wrap_lg   (rg_cs_wrap_lg),
      .rg_cs_ck_div    (rg_cs_ck_div),
      .rg_cs_page_lg   (rg_cs_page_lg),
      .rg_cs_cs_max    (rg_cs_cs_max),
      .rg_cs_hmin      (rg_cs_hmin),
      .rg_cs_timeout   (rg_cs_timeout),
      .rg_cs_wake_pulse(rg_cs_wake_pulse),
      .rg_cs_wake_time (rg_cs_wake_time),
      .rg_cs_strobe    (rg_cs_strobe),
      .rg_cs_deskew    (rg_cs_deskew),
      .rg_ch_rxdly     (rg_ch_rxdly),
      .rg_pf_depth     (rg_pf_depth),
      .rg_wr_age       (rg_wr_age),
      .rg_wr_wmark     (rg_wr_wmark),
      .rg_pattern      (rg_pattern),
      .rg_hold         (rg_hold),
      .ch_idle         (ch_idle),
      .rg_xip_flush    (rg_xip_flush),
      .rg_mt_valid     (rg_mt_valid),
      .ch_mt_ready     (ch_mt_ready),
      .rg_mt_kind      (rg_mt_kind),
      .rg_mt_cs        (rg_mt_cs),
      .rg_mt_tmpl      (rg_mt_tmpl),
      .ch_mt_done      (ch_mt_done),
      .ch_timeout_evt  (ch_timeout_evt),
      .ch_tt_idx       (ch_tt_idx),
      .rg_tt_entry     (rg_tt_entry)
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
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_chan
      els_chan u_chan (
          .clk            (clk),
          .rst_n          (rst_n_sync),
          .dft_cg_enable  (dft_cg_enable),
          .cfg_var_lat    (rg_cs_var_lat[ch*CS_PER_CH+:CS_PER_CH]),
          .cfg_lat        (rg_cs_lat[ch*CS_PER_CH*LAT_W+:CS_PER_CH*LAT_W]),
          .cfg_wrap_mode  (rg_cs_wrap_mode[ch*CS_PER_CH+:CS_PER_CH]),
          .cfg_wrap_lg    (rg_cs_wrap_lg[ch*CS_PER_CH*WRAP_LG_W+:CS_PER_CH*WRAP_LG_W]),
          .cfg_ck_div     (rg_cs_ck_div[ch*CS_PER_CH+:CS_PER_CH]),
          .cfg_page_lg    (rg_cs_page_lg[ch*CS_PER_CH*PAGE_LG_W+:CS_PER_CH*PAGE_LG_W]),
          .cfg_cs_max     (rg_cs_cs_max[ch*CS_PER_CH*CS_MAX_W+:CS_PER_CH*CS_MAX_W]),
          .cfg_hmin       (rg_cs_hmin[ch*CS_PER_CH*CS_HMIN_W+:CS_PER_CH*CS_HMIN_W]),
          .cfg_timeout    (rg_cs_timeout[ch*CS_PER_CH*TIMEOUT_W+:CS_PER_CH*TIMEOUT_W]),
          .cfg_wake_pulse (rg_cs_wake_pulse[ch*CS_PER_CH*WAKE_PULSE_W+:CS_PER_CH*WAKE_PULSE_W]),
          .cfg_strobe     (rg_cs_strobe[ch*CS_PER_CH*STROBE_W+:CS_PER_CH*STROBE_W]),
          .cfg_deskew     (rg_cs_deskew[ch*CS_PER_CH*DESKEW_BUS_W+:CS_PER_CH*DESKEW_BUS_W]),
          .cfg_rxdly      (rg_ch_rxdly[ch*RXDLY_W+:RXDLY_W]),
          .cfg_wr_age     (rg_wr_age),
          .cfg_wr_wmark   (rg_wr_wmark),
          .cfg_pattern    (rg_pattern),
          .ch_tt_idx      (ch_tt_idx[ch*TMPL_IDX_W+:TMPL_IDX_W]),
          .tt_entry       (rg_tt_entry[ch*TMPL_ENTRY_W+:TMPL_ENTRY_W]),
          .enq_valid      (ad_enq_valid[ch]),
          .enq_ready      (ch_enq_ready[ch]),
          .enq_write      (ad_enq_write[ch]),
          .enq_src        (ad_enq_src[ch*SRC_W+:SRC_W]),
          .enq_tag        (ad_enq_tag[ch*TAG_W+:TAG_W]),
          .enq_cs         (ad_enq_cs[ch]),
          .enq_addr       (ad_enq_addr[ch*DEV_ADDR_W+:DEV_ADDR_W]),
          .enq_len        (ad_enq_len[ch*LEN_W+:LEN_W]),
          .enq_wrap_lg    (ad_enq_wrap_lg[ch*WRAP_LG_W+:WRAP_LG_W]),
          .ch_free        (ch_free[ch*QUEUE_CNT_W+:QUEUE_CNT_W]),
          .ch_idle        (ch_idle[ch]),
          .wb_push        (sp_wb_push[ch]),
          .wb_data        (sp_wb_data),
          .wb_strb        (sp_wb_strb),
          .wb_ready       (ch_wb_ready[ch]),
          .rb_valid       (ch_rb_valid[ch]),
          .rb_data        (ch_rb_data[ch*AXI_DATA_W+:AXI_DATA_W]),
          .rb_err         (ch_rb_err[ch]),
          .rb_pop         (sp_rb_pop[ch]),
          .xw_valid       (ch_xw_valid[ch]),
          .xw_line        (ch_xw_line[ch*XIP_LINE_W+:XIP_LINE_W]),
          .xw_word        (ch_xw_word[ch*XIP_WORD_W+:XIP_WORD_W]),
          .xw_data        (ch_xw_data[ch*AXI_DATA_W+:AXI_DATA_W]),
          .xw_err         (ch_xw_err[ch]),
          .mt_valid       (rg_mt_valid[ch]),
          .mt_ready       (ch_mt_ready[ch]),
          .mt_kind        (rg_mt_kind[ch*OP_KIND_W+:OP_KIND_W]),
          .mt_cs          (rg_mt_cs[ch]),
          .mt_tmpl        (rg_mt_tmpl[ch*TMPL_IDX_W+:TMPL_IDX_W]),
          .mt_done        (ch_mt_done[ch]),
          .timeout_evt    (ch_timeout_evt[ch]),
          .phy_ck_en      (phy_ck_en[ch]),
          .phy_ck_div     (phy_ck_div[ch]),
          .phy_cs_n       (phy_cs_n[ch*CS_PER_CH+:CS_PER_CH]),
          .phy_dq_out     (phy_dq_out[ch*PHY_DQ_W+:PHY_DQ_W]),
          .phy_dq_oe      (phy_dq_oe[ch]),
          .phy_rwds_out   (phy_rwds_out[ch*PHY_RWDS_W+:PHY_RWDS_W]),
          .phy_rwds_oe    (phy_rwds_oe[ch]),
          .phy_rx_valid   (phy_rx_valid[ch]),
          .phy_rwds_in    (phy_rwds_in[ch*PHY_RWDS_W+:PHY_RWDS_W]),
          .phy_dq_in      (phy_dq_in[ch*PHY_DQ_W+:PHY_DQ_W]),
          .phy_strobe_code(phy_strobe_code[ch*STROBE_W+:STROBE_W]),
          .phy_deskew_code(phy_deskew_code[ch*DESKEW_BUS_W+:DESKEW_BUS_W])
      );
    end
  endgenerate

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
