// XIP subsystem: read-only AXI4 port and the eight-line prefetch buffer.
module els_xip (
    clk,
    rst_n,
    dft_cg_enable,
    cfg_gate_hold,
    x_arid,
    x_araddr,
    x_arlen,
    x_arsize,
    x_arburst,
    x_arvalid,
    x_arready,
    x_rid,
    x_rdata,
    x_rresp,
    x_rlast,
    x_rvalid,
    x_rready,
    pm_close,
    xp_idle,
    pf_depth,
    rg_xip_flush,
    xp_xl_addr,
    ad_xl_hit,
    ad_xl_ok,
    ad_xl_cs,
    xb_xrq_valid,
    ad_xrq_ready,
    ad_xrq_drop,
    xb_xrq_cs,
    xb_xrq_addr,
    xb_xrq_prefetch,
    xb_xrq_line,
    ad_inv_valid,
    ad_inv_addr,
    ad_inv_len,
    sc_free,
    rp_xw_valid,
    rp_xw_line,
    rp_xw_word,
    rp_xw_data,
    rp_xw_err
);

  `include "els_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire dft_cg_enable;
  input wire [PWR_HOLD_W-1:0] cfg_gate_hold;

  // AXI AR
  input wire [XIP_ID_W-1:0] x_arid;
  input wire [AXI_ADDR_W-1:0] x_araddr;
  input wire [AXI_LEN_W-1:0] x_arlen;
  input wire [AXI_SIZE_W-1:0] x_arsize;
  input wire [AXI_BURST_W-1:0] x_arburst;
  input wire x_arvalid;
  output wire x_arready;

  // AXI R
  output wire [XIP_ID_W-1:0] x_rid;
  output wire [AXI_DATA_W-1:0] x_rdata;
  output wire [AXI_RESP_W-1:0] x_rresp;
  output wire x_rlast;
  output wire x_rvalid;
  input wire x_rready;

  // POWER MANAGER CLOSES AR AND PREFETCH, THEN WAITS FOR IDLE
  input wire pm_close;
  output wire xp_idle;  // no read outstanding and no line fill pending
  input wire [PF_DEPTH_W-1:0] pf_depth;

  // ADDRESS MAP MOVED OR DEVICE CONTENTS LOST
  input wire rg_xip_flush;

  // ADDRESS LOOKUP, COMBINATIONAL ANSWER
  output wire [AXI_ADDR_W-1:0] xp_xl_addr;
  input wire ad_xl_hit;
  input wire ad_xl_ok;
  input wire [CS_IDX_W-1:0] ad_xl_cs;

  // FILL AND PREFETCH REQUESTS
  output wire xb_xrq_valid;
  input wire ad_xrq_ready;
  input wire ad_xrq_drop;
  output wire [CS_IDX_W-1:0] xb_xrq_cs;
  output wire [AXI_ADDR_W-1:0] xb_xrq_addr;
  output wire xb_xrq_prefetch;
  output wire [XIP_LINE_W-1:0] xb_xrq_line;

  // INVALIDATION BY A SYSTEM WRITE CHUNK
  input wire ad_inv_valid;
  input wire [AXI_ADDR_W-1:0] ad_inv_addr;
  input wire [LEN_W-1:0] ad_inv_len;

  // FREE CHANNEL QUEUE ENTRIES
  input wire [NUM_CH*QUEUE_CNT_W-1:0] sc_free;

  // FILL WORDS FROM THE READ PATHS
  input wire [NUM_CH-1:0] rp_xw_valid;
  input wire [NUM_CH*XIP_LINE_W-1:0] rp_xw_line;
  input wire [NUM_CH*XIP_WORD_W-1:0] rp_xw_word;
  input wire [NUM_CH*AXI_DATA_W-1:0] rp_xw_data;
  input wire [NUM_CH-1:0] rp_xw_err;

  // PORT TO BUFFER
  wire xp_bt_valid;
  wire xb_bt_ready;
  wire [AXI_ADDR_W-1:0] xp_bt_addr;
  wire [CS_IDX_W-1:0] xp_bt_cs;
  wire [AXI_RESP_W-1:0] xp_bt_resp;
  wire xp_bt_first;
  wire xp_bt_end;
  wire [XIP_ID_W-1:0] xp_bt_id;
  wire xp_bt_last;
  wire xp_bt_pin;
  wire [XIP_LINE_W-1:0] xp_bt_pin_line;
  wire xp_bt_old;
  wire xp_bt_keep;
  wire xp_bt_revisit;
  wire xp_la_valid;
  wire [AXI_ADDR_W-1:0] xp_la_addr;
  wire [CS_IDX_W-1:0] xp_la_cs;
  wire xb_la_pin;
  wire [XIP_LINE_W-1:0] xb_la_line;
  wire xb_rd_valid;
  wire xp_rd_ready;
  wire [XIP_ID_W-1:0] xb_rd_id;
  wire [AXI_DATA_W-1:0] xb_rd_data;
  wire [AXI_RESP_W-1:0] xb_rd_resp;
  wire xb_rd_last;
  wire xp_ar_idle;
  wire xb_fill_idle;

  els_xip_port u_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .x_arid        (x_arid),
      .x_araddr      (x_araddr),
      .x_arlen       (x_arlen),
      .x_arsize      (x_arsize),
      .x_arburst     (x_arburst),
      .x_arvalid     (x_arvalid),
      .x_arready     (x_arready),
      .x_rid         (x_rid),
      .x_rdata       (x_rdata),
      .x_rresp       (x_rresp),
      .x_rlast       (x_rlast),
      .x_rvalid      (x_rvalid),
      .x_rready      (x_rready),
      .pm_close      (pm_close),
      .xp_ar_idle    (xp_ar_idle),
      .rg_xip_flush  (rg_xip_flush),
      .xp_xl_addr    (xp_xl_addr),
      .ad_xl_hit     (ad_xl_hit),
      .ad_xl_ok      (ad_xl_ok),
      .ad_xl_cs      (ad_xl_cs),
      .xp_bt_valid   (xp_bt_valid),
      .xb_bt_ready   (xb_bt_ready),
      .xp_bt_addr    (xp_bt_addr),
      .xp_bt_cs      (xp_bt_cs),
      .xp_bt_resp    (xp_bt_resp),
      .xp_bt_first   (xp_bt_first),
      .xp_bt_end     (xp_bt_end),
      .xp_bt_id      (xp_bt_id),
      .xp_bt_last    (xp_bt_last),
      .xp_bt_pin     (xp_bt_pin),
      .xp_bt_pin_line(xp_bt_pin_line),
      .xp_bt_old     (xp_bt_old),
      .xp_bt_keep    (xp_bt_keep),
      .xp_bt_revisit (xp_bt_revisit),
      .xp_la_valid   (xp_la_valid),
      .xp_la_addr    (xp_la_addr),
      .xp_la_cs      (xp_la_cs),
      .xb_la_pin     (xb_la_pin),
      .xb_la_line    (xb_la_line),
      .xb_rd_valid   (xb_rd_valid),
      .xp_rd_ready   (xp_rd_ready),
      .xb_rd_id      (xb_rd_id),
      .xb_rd_data    (xb_rd_data),
      .xb_rd_resp    (xb_rd_resp),
      .xb_rd_last    (xb_rd_last)
  );

  els_xip_buf u_buf (
      .clk            (clk),
      .rst_n          (rst_n),
      .dft_cg_enable  (dft_cg_enable),
      .cfg_gate_hold  (cfg_gate_hold),
      .pm_close       (pm_close),
      .xb_fill_idle   (xb_fill_idle),
      .pf_depth       (pf_depth),
      .rg_xip_flush   (rg_xip_flush),
      .xp_bt_valid    (xp_bt_valid),
      .xb_bt_ready    (xb_bt_ready),
      .xp_bt_addr     (xp_bt_addr),
      .xp_bt_cs       (xp_bt_cs),
      .xp_bt_resp     (xp_bt_resp),
      .xp_bt_first    (xp_bt_first),
      .xp_bt_end      (xp_bt_end),
      .xp_bt_id       (xp_bt_id),
      .xp_bt_last     (xp_bt_last),
      .xp_bt_pin      (xp_bt_pin),
      .xp_bt_pin_line (xp_bt_pin_line),
      .xp_bt_old      (xp_bt_old),
      .xp_bt_keep     (xp_bt_keep),
      .xp_bt_revisit  (xp_bt_revisit),
      .xp_la_valid    (xp_la_valid),
      .xp_la_addr     (xp_la_addr),
      .xp_la_cs       (xp_la_cs),
      .xb_la_pin      (xb_la_pin),
      .xb_la_line     (xb_la_line),
      .xb_rd_valid    (xb_rd_valid),
      .xp_rd_ready    (xp_rd_ready),
      .xb_rd_id       (xb_rd_id),
      .xb_rd_data     (xb_rd_data),
      .xb_rd_resp     (xb_rd_resp),
      .xb_rd_last     (xb_rd_last),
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
      .sc_free        (sc_free),
      .rp_xw_valid    (rp_xw_valid),
      .rp_xw_line     (rp_xw_line),
      .rp_xw_word     (rp_xw_word),
      .rp_xw_data     (rp_xw_data),
      .rp_xw_err      (rp_xw_err)
  );

  // IDLE
  // A prefetch walk still running is not counted, because the close cancels it before it
  // allocates a line.
  assign xp_idle = xp_ar_idle && xb_fill_idle;

endmodule
