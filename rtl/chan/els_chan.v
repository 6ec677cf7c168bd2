// One PSRAM channel: queue and splitter, buffers, sequencer, read and write paths.
module els_chan (
    clk,
    rst_n,
    dft_cg_enable,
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
    cfg_strobe,
    cfg_deskew,
    cfg_rxdly,
    cfg_wr_age,
    cfg_wr_wmark,
    cfg_pattern,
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

  input wire clk;
  input wire rst_n;
  input wire dft_cg_enable;

  // ACTIVE CONFIGURATION OF THE TWO CS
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
  input wire [CS_PER_CH*STROBE_W-1:0] cfg_strobe;
  input wire [CS_PER_CH*DESKEW_BUS_W-1:0] cfg_deskew;
  /* verilator lint_off UNUSEDSIGNAL */
  // The sequencer counts returned words, so the receive delay is not needed in this channel
  input wire [RXDLY_W-1:0] cfg_rxdly;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AGE_W-1:0] cfg_wr_age;
  input wire [QUEUE_CNT_W-1:0] cfg_wr_wmark;
  input wire [127:0] cfg_pattern;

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

  localparam integer HOLD_W = 5;
  localparam [HOLD_W-1:0] GATE_HOLD = 5'd16;  // cycles the datapath clock stays on after activity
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
  wire rp_drained;
  wire [1:0] rp_ret_bytes;
  wire rp_timeout;

  // READ PATH OUTPUTS
  wire rp_push;
  wire [AXI_DATA_W-1:0] rp_push_data;
  wire rp_push_err;
  wire rp_rel_valid;
  wire [BUF_CNT_W-1:0] rp_rel_words;
  wire rp_cpl_valid;
  wire [CPL_W-1:0] rp_cpl_status;
  wire [LEN_W+1-1:0] rp_cpl_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  // The compare result has no consumer until the training engine lands
  wire rp_cmp_valid;
  wire [DQ_BITS-1:0] rp_cmp_fail;
  /* verilator lint_on UNUSEDSIGNAL */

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
  reg ch_mt_pend_q;
  reg ch_mt_done_q;

  // DATAPATH CLOCK GATE
  wire gclk;
  reg [HOLD_W-1:0] ch_hold_q;
  wire ch_active = !sc_idle || !sq_idle || !rp_drained || !wp_idle || wb_push || !wb_empty ||
      !rb_empty || rb_pop || mt_valid || phy_rx_valid;
  wire ch_gate_en = ch_active || (ch_hold_q != {HOLD_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_hold_q <= GATE_HOLD;
    end else if (ch_active) begin
      ch_hold_q <= GATE_HOLD;
    end else if (ch_hold_q != {HOLD_W{1'b0}}) begin
      ch_hold_q <= ch_hold_q - 1'b1;
    end
  end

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
      .cfg_strobe   (cfg_strobe),
      .cfg_deskew   (cfg_deskew),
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
      .mt_valid     (mt_valid),
      .mt_ready     (sc_mt_ready),
      .mt_kind      (mt_kind),
      .mt_cs        (mt_cs),
      .mt_tmpl      (mt_tmpl),
      .mt_addr      ({DEV_ADDR_W{1'b0}}),
      .mt_len       ({LEN_W{1'b0}}),
      .mt_dest      (DEST_NONE),
      .mt_strobe    (cfg_strobe[mt_cs*STROBE_W+:STROBE_W]),
      .mt_deskew    (cfg_deskew[mt_cs*DESKEW_BUS_W+:DESKEW_BUS_W])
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
  els_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_var_lat    (cfg_var_lat),
      .cfg_lat        (cfg_lat),
      .cfg_ck_div     (cfg_ck_div),
      .cfg_wrap_lg    (cfg_wrap_lg),
      .cfg_page_lg    (cfg_page_lg),
      .cfg_cs_max     (cfg_cs_max),
      .cfg_hmin       (cfg_hmin),
      .cfg_timeout    (cfg_timeout),
      .cfg_wake_pulse (cfg_wake_pulse),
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
      .rp_drained     (rp_drained),
      .rp_ret_bytes   (rp_ret_bytes),
      .rp_timeout     (rp_timeout),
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
      .rp_drained     (rp_drained),
      .rp_ret_bytes   (rp_ret_bytes),
      .rp_timeout     (rp_timeout),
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

  // MAINTENANCE ADAPTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_mt_pend_q <= 1'b0;
      ch_mt_done_q <= 1'b0;
    end else begin
      ch_mt_done_q <= ch_mt_pend_q && sq_mt_end;
      if (mt_valid && sc_mt_ready) begin
        ch_mt_pend_q <= 1'b1;
      end else if (sq_mt_end) begin
        ch_mt_pend_q <= 1'b0;
      end
    end
  end

  assign mt_ready = sc_mt_ready;
  assign mt_done = ch_mt_done_q;
  assign timeout_evt = rp_timeout;
  assign ch_idle = sc_idle;

endmodule
