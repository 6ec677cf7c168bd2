// System AXI4 port: bursts to byte ranges, W packing and routing, B and R merge.
module els_sys_port (
    clk,
    rst_n,
    s_awid,
    s_awaddr,
    s_awlen,
    s_awsize,
    s_awburst,
    s_awvalid,
    s_awready,
    s_wdata,
    s_wstrb,
    s_wlast,
    s_wvalid,
    s_wready,
    s_bid,
    s_bresp,
    s_bvalid,
    s_bready,
    s_arid,
    s_araddr,
    s_arlen,
    s_arsize,
    s_arburst,
    s_arvalid,
    s_arready,
    s_rid,
    s_rdata,
    s_rresp,
    s_rlast,
    s_rvalid,
    s_rready,
    pm_close,
    sp_idle,
    sp_arl_addr,
    ad_arl_hit,
    ad_arl_ok,
    ad_arl_cs,
    sp_awl_addr,
    ad_awl_hit,
    ad_awl_ok,
    ad_awl_cs,
    sp_rrq_valid,
    ad_rrq_ready,
    ad_rrq_refused,
    sp_rrq_cs,
    sp_rrq_addr,
    sp_rrq_len,
    sp_rrq_wrap_lg,
    sp_rrq_id,
    sp_wrq_valid,
    ad_wrq_ready,
    sp_wrq_cs,
    sp_wrq_addr,
    sp_wrq_len,
    sp_wrq_wrap_lg,
    sp_wrq_id,
    ad_cs_ok,
    ad_cs_held,
    sp_wr_open,
    sp_wb_load,
    sp_wb_push,
    sp_wb_data,
    sp_wb_strb,
    wb_ready,
    rb_valid,
    rb_data,
    rb_err,
    sp_rb_pop
);

  `include "els_defs.vh"

  input wire clk;
  input wire rst_n;

  // AXI AW
  input wire [SYS_ID_W-1:0] s_awid;
  input wire [AXI_ADDR_W-1:0] s_awaddr;
  input wire [AXI_LEN_W-1:0] s_awlen;
  input wire [AXI_SIZE_W-1:0] s_awsize;
  input wire [AXI_BURST_W-1:0] s_awburst;
  input wire s_awvalid;
  output wire s_awready;

  // AXI W
  input wire [AXI_DATA_W-1:0] s_wdata;
  input wire [AXI_STRB_W-1:0] s_wstrb;
  input wire s_wlast;
  input wire s_wvalid;
  output wire s_wready;

  // AXI B
  output wire [SYS_ID_W-1:0] s_bid;
  output wire [AXI_RESP_W-1:0] s_bresp;
  output wire s_bvalid;
  input wire s_bready;

  // AXI AR
  input wire [SYS_ID_W-1:0] s_arid;
  input wire [AXI_ADDR_W-1:0] s_araddr;
  input wire [AXI_LEN_W-1:0] s_arlen;
  input wire [AXI_SIZE_W-1:0] s_arsize;
  input wire [AXI_BURST_W-1:0] s_arburst;
  input wire s_arvalid;
  output wire s_arready;

  // AXI R
  output wire [SYS_ID_W-1:0] s_rid;
  output wire [AXI_DATA_W-1:0] s_rdata;
  output wire [AXI_RESP_W-1:0] s_rresp;
  output wire s_rlast;
  output wire s_rvalid;
  input wire s_rready;

  // POWER MANAGER CLOSES AW AND AR, THEN WAITS FOR IDLE
  input wire pm_close;
  output wire sp_idle;  // nothing accepted is still owed data or a response

  // READ ADDRESS LOOKUP, COMBINATIONAL ANSWER
  output wire [AXI_ADDR_W-1:0] sp_arl_addr;
  input wire ad_arl_hit;
  input wire ad_arl_ok;
  input wire [CS_IDX_W-1:0] ad_arl_cs;

  // WRITE ADDRESS LOOKUP, COMBINATIONAL ANSWER
  output wire [AXI_ADDR_W-1:0] sp_awl_addr;
  input wire ad_awl_hit;
  input wire ad_awl_ok;
  input wire [CS_IDX_W-1:0] ad_awl_cs;

  // READ REQUEST TO THE DECODER
  output wire sp_rrq_valid;
  input wire ad_rrq_ready;
  input wire ad_rrq_refused;  // CS no longer usable, answer with SLVERR
  output wire [CS_IDX_W-1:0] sp_rrq_cs;
  output wire [AXI_ADDR_W-1:0] sp_rrq_addr;
  output wire [LEN_W-1:0] sp_rrq_len;
  output wire [WRAP_LG_W-1:0] sp_rrq_wrap_lg;
  output wire [SYS_ID_W-1:0] sp_rrq_id;

  // WRITE CHUNK REQUEST TO THE DECODER
  output wire sp_wrq_valid;
  input wire ad_wrq_ready;
  output wire [CS_IDX_W-1:0] sp_wrq_cs;
  output wire [AXI_ADDR_W-1:0] sp_wrq_addr;
  output wire [LEN_W-1:0] sp_wrq_len;
  output wire [WRAP_LG_W-1:0] sp_wrq_wrap_lg;
  output wire [SYS_ID_W-1:0] sp_wrq_id;

  // CS STATE FOR WRITE DATA
  input wire [NUM_CS-1:0] ad_cs_ok;
  input wire [NUM_CS-1:0] ad_cs_held;
  output wire [NUM_CH-1:0] sp_wr_open;  // a chunk's data has started and it is not yet queued

  // PACKED WORDS INTO THE WRITE BUFFERS
  output wire [NUM_CH-1:0] sp_wb_load;
  output wire [NUM_CH-1:0] sp_wb_push;
  output wire [AXI_DATA_W-1:0] sp_wb_data;
  output wire [AXI_STRB_W-1:0] sp_wb_strb;
  input wire [NUM_CH-1:0] wb_ready;

  // WORDS FROM THE READ BUFFERS
  input wire [NUM_CH-1:0] rb_valid;
  input wire [NUM_CH*AXI_DATA_W-1:0] rb_data;
  input wire [NUM_CH-1:0] rb_err;
  output wire [NUM_CH-1:0] sp_rb_pop;

  // LOCAL ENCODINGS
  localparam integer PATH_W = 2;
  localparam [1:0] PATH_CH0 = 2'd0;
  localparam [1:0] PATH_ERR = 2'd2;
  localparam integer NUM_ID = 8;
  localparam integer OUT_W = 4;  // 0 to 8 transactions
  localparam [OUT_W-1:0] OUT_MAX = 4'd8;
  localparam integer PAGE_OFF_W = 12;
  localparam integer CHUNK_OFF_W = WRITE_CHUNK_LG;
  localparam integer OPEN_W = 6;  // up to 8 writes of 5 chunks

  // AR and AW slice payload
  localparam integer AX_W = SYS_ID_W + AXI_ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W;

  integer i;

  // ====================================================================
  // OUTSTANDING COUNTS
  // ====================================================================

  reg [OUT_W-1:0] sp_rd_total_q;
  reg [OUT_W-1:0] sp_wr_total_q;
  reg [OUT_W-1:0] sp_w_owed_q;  // accepted writes whose WLAST has not arrived
  reg sp_ar_open_q;
  reg sp_aw_open_q;
  reg sp_w_open_q;
  reg sp_idle_q;

  wire sp_ar_hs;
  wire sp_aw_hs;
  wire sp_wlast_hs;
  wire sp_rlast_hs;
  wire sp_b_hs;

  wire [OUT_W-1:0] sp_rd_total_d = sp_rd_total_q + {{(OUT_W - 1) {1'b0}}, sp_ar_hs} -
      {{(OUT_W - 1) {1'b0}}, sp_rlast_hs};
  wire [OUT_W-1:0] sp_wr_total_d = sp_wr_total_q + {{(OUT_W - 1) {1'b0}}, sp_aw_hs} -
      {{(OUT_W - 1) {1'b0}}, sp_b_hs};
  wire [OUT_W-1:0] sp_w_owed_d = sp_w_owed_q + {{(OUT_W - 1) {1'b0}}, sp_aw_hs} -
      {{(OUT_W - 1) {1'b0}}, sp_wlast_hs};

  // Idle is registered from the next counts, so it is low in the cycle after an AW or AR
  // handshake. It resets high, which is correct because nothing is outstanding after reset.
  wire sp_idle_d = (sp_rd_total_d == {OUT_W{1'b0}}) && (sp_wr_total_d == {OUT_W{1'b0}}) &&
      (sp_w_owed_d == {OUT_W{1'b0}});

  // Ready flops open one cycle after reset and close at eight outstanding
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_rd_total_q <= {OUT_W{1'b0}};
      sp_wr_total_q <= {OUT_W{1'b0}};
      sp_w_owed_q   <= {OUT_W{1'b0}};
      sp_ar_open_q  <= 1'b0;
      sp_aw_open_q  <= 1'b0;
      sp_w_open_q   <= 1'b0;
      sp_idle_q     <= 1'b1;
    end else begin
      sp_rd_total_q <= sp_rd_total_d;
      sp_wr_total_q <= sp_wr_total_d;
      sp_w_owed_q   <= sp_w_owed_d;
      sp_ar_open_q  <= (sp_rd_total_d != OUT_MAX);
      sp_aw_open_q  <= (sp_wr_total_d != OUT_MAX);
      sp_w_open_q   <= (sp_w_owed_d != {OUT_W{1'b0}});
      sp_idle_q     <= sp_idle_d;
    end
  end

  assign sp_idle = sp_idle_q;

  // ====================================================================
  // READ ADDRESS
  // ====================================================================

  // AR SLICE
  wire sp_ar_in_ready;
  // On close AR stays open while a write is owed W data, since the master may hold W for a read
  wire sp_ar_gate = sp_ar_open_q && !(pm_close && !sp_w_open_q);
  wire sp_ar_s1_valid;
  wire sp_ar_s1_ready;
  wire [AX_W-1:0] sp_ar_s1_data;

  assign s_arready = sp_ar_gate && sp_ar_in_ready;
  assign sp_ar_hs  = s_arvalid && s_arready;

  els_sys_slice #(
      .WIDTH(AX_W)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_arvalid && sp_ar_gate),
      .in_ready (sp_ar_in_ready),
      .in_data  ({s_arid, s_araddr, s_arlen, s_arsize, s_arburst}),
      .out_valid(sp_ar_s1_valid),
      .out_ready(sp_ar_s1_ready),
      .out_data (sp_ar_s1_data)
  );

  wire [SYS_ID_W-1:0] sp_ar_s1_id;
  wire [AXI_ADDR_W-1:0] sp_ar_s1_addr;
  wire [AXI_LEN_W-1:0] sp_ar_s1_len;
  wire [AXI_SIZE_W-1:0] sp_ar_s1_size;
  wire [AXI_BURST_W-1:0] sp_ar_s1_burst;
  assign {sp_ar_s1_id, sp_ar_s1_addr, sp_ar_s1_len, sp_ar_s1_size, sp_ar_s1_burst} = sp_ar_s1_data;

  // AR LOOKUP AND RANGE
  assign sp_arl_addr = sp_ar_s1_addr;

  wire sp_ar_s1_bad;
  wire sp_ar_s1_small;
  wire [AXI_ADDR_W-1:0] sp_ar_s1_raddr;
  wire [LEN_W-1:0] sp_ar_s1_rlen;
  wire [WRAP_LG_W-1:0] sp_ar_s1_rwrap;

  // Reads need neither the burst kind, the INCR end nor the lane mask
  /* verilator lint_off PINCONNECTEMPTY */
  els_sys_burst u_ar_burst (
      .addr         (sp_ar_s1_addr),
      .len          (sp_ar_s1_len),
      .size         (sp_ar_s1_size),
      .burst        (sp_ar_s1_burst),
      .bad          (sp_ar_s1_bad),
      .wrap         (),
      .one_word     (sp_ar_s1_small),
      .cmask_lo     (),
      .range_addr   (sp_ar_s1_raddr),
      .range_len    (sp_ar_s1_rlen),
      .range_wrap_lg(sp_ar_s1_rwrap),
      .range_end    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [AXI_RESP_W-1:0] sp_ar_s1_resp = !ad_arl_hit ? RESP_DECERR :
      (sp_ar_s1_bad || !ad_arl_ok) ? RESP_SLVERR : RESP_OKAY;
  wire [PATH_W-1:0] sp_ar_s1_path = (sp_ar_s1_resp != RESP_OKAY) ? PATH_ERR :
      {1'b0, ad_arl_cs[CS_IDX_W-1]};

  // AR STAGE 2
  reg sp_ar_s2_valid_q;
  reg [PATH_W-1:0] sp_ar_s2_path_q;
  reg [SYS_ID_W-1:0] sp_ar_s2_id_q;
  reg [AXI_RESP_W-1:0] sp_ar_s2_resp_q;
  reg [CS_IDX_W-1:0] sp_ar_s2_cs_q;
  reg [AXI_ADDR_W-1:0] sp_ar_s2_raddr_q;
  reg [LEN_W-1:0] sp_ar_s2_rlen_q;
  reg [WRAP_LG_W-1:0] sp_ar_s2_rwrap_q;
  reg [AXI_LEN_W-1:0] sp_ar_s2_len_q;
  reg [1:0] sp_ar_s2_size_q;
  reg [2:0] sp_ar_s2_lane_q;
  reg sp_ar_s2_small_q;

  reg [OUT_W-1:0] sp_rd_cnt_q[0:NUM_ID-1];
  reg [PATH_W-1:0] sp_rd_path_q[0:NUM_ID-1];

  // Same-ID order: wait while the ID has reads open on another channel or the error path
  wire sp_ar_s2_clear = (sp_rd_cnt_q[sp_ar_s2_id_q] == {OUT_W{1'b0}}) ||
      (sp_rd_path_q[sp_ar_s2_id_q] == sp_ar_s2_path_q);
  wire sp_ar_s2_err = (sp_ar_s2_path_q == PATH_ERR);
  wire sp_ar_s2_fire = sp_ar_s2_valid_q && sp_ar_s2_clear && (sp_ar_s2_err || ad_rrq_ready);
  assign sp_ar_s1_ready = !sp_ar_s2_valid_q || sp_ar_s2_fire;

  // A refused read moves to the error path and waits there for its ID's turn again
  wire sp_ar_s2_refuse = sp_rrq_valid && ad_rrq_refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_ar_s2_valid_q <= 1'b0;
      sp_ar_s2_path_q <= PATH_CH0;
      sp_ar_s2_id_q <= {SYS_ID_W{1'b0}};
    end else if (sp_ar_s1_ready) begin
      sp_ar_s2_valid_q <= sp_ar_s1_valid;
      if (sp_ar_s1_valid) begin
        sp_ar_s2_path_q <= sp_ar_s1_path;
        sp_ar_s2_id_q   <= sp_ar_s1_id;
      end
    end else if (sp_ar_s2_refuse) begin
      sp_ar_s2_path_q <= PATH_ERR;
    end
  end

  always @(posedge clk) begin
    if (sp_ar_s2_refuse) begin
      sp_ar_s2_resp_q <= RESP_SLVERR;
    end
    if (sp_ar_s1_ready && sp_ar_s1_valid) begin
      sp_ar_s2_resp_q <= sp_ar_s1_resp;
      sp_ar_s2_cs_q <= ad_arl_cs;
      sp_ar_s2_raddr_q <= sp_ar_s1_raddr;
      sp_ar_s2_rlen_q <= sp_ar_s1_rlen;
      sp_ar_s2_rwrap_q <= sp_ar_s1_rwrap;
      sp_ar_s2_len_q <= sp_ar_s1_len;
      sp_ar_s2_size_q <= sp_ar_s1_size[1:0];
      sp_ar_s2_lane_q <= sp_ar_s1_addr[2:0];
      sp_ar_s2_small_q <= sp_ar_s1_small;
    end
  end

  // READ REQUEST
  assign sp_rrq_valid = sp_ar_s2_valid_q && sp_ar_s2_clear && !sp_ar_s2_err;
  assign sp_rrq_cs = sp_ar_s2_cs_q;
  assign sp_rrq_addr = sp_ar_s2_raddr_q;
  assign sp_rrq_len = sp_ar_s2_rlen_q;
  assign sp_rrq_wrap_lg = sp_ar_s2_rwrap_q;
  assign sp_rrq_id = sp_ar_s2_id_q;

  // PER-ID READ PATH
  wire [NUM_ID-1:0] sp_rd_inc;
  wire [NUM_ID-1:0] sp_rd_dec;

  // Decoded with a compare per ID, so an unknown ID on an idle channel decodes to zero
  genvar g;
  generate
    for (g = 0; g < NUM_ID; g = g + 1) begin : g_rd_id
      localparam [SYS_ID_W-1:0] ID = g;
      assign sp_rd_inc[g] = sp_ar_s2_fire && (sp_ar_s2_id_q == ID);
      assign sp_rd_dec[g] = sp_rlast_hs && (s_rid == ID);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_ID; i = i + 1) begin
        sp_rd_cnt_q[i]  <= {OUT_W{1'b0}};
        sp_rd_path_q[i] <= PATH_CH0;
      end
    end else begin
      for (i = 0; i < NUM_ID; i = i + 1) begin
        if (sp_rd_inc[i] && !sp_rd_dec[i]) begin
          sp_rd_cnt_q[i] <= sp_rd_cnt_q[i] + 1'b1;
        end else if (!sp_rd_inc[i] && sp_rd_dec[i]) begin
          sp_rd_cnt_q[i] <= sp_rd_cnt_q[i] - 1'b1;
        end
        if (sp_rd_inc[i]) begin
          sp_rd_path_q[i] <= sp_ar_s2_path_q;
        end
      end
    end
  end

  // ====================================================================
  // R MERGE
  // ====================================================================

  els_sys_rmerge u_rmerge (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (sp_ar_s2_fire),
      .push_path    (sp_ar_s2_path_q),
      .push_id      (sp_ar_s2_id_q),
      .push_resp    (sp_ar_s2_resp_q),
      .push_len     (sp_ar_s2_len_q),
      .push_size    (sp_ar_s2_size_q),
      .push_lane    (sp_ar_s2_lane_q),
      .push_one_word(sp_ar_s2_small_q),
      .rb_valid     (rb_valid),
      .rb_data      (rb_data),
      .rb_err       (rb_err),
      .sp_rb_pop    (sp_rb_pop),
      .s_rid        (s_rid),
      .s_rdata      (s_rdata),
      .s_rresp      (s_rresp),
      .s_rlast      (s_rlast),
      .s_rvalid     (s_rvalid),
      .s_rready     (s_rready)
  );
  assign sp_rlast_hs = s_rvalid && s_rready && s_rlast;

  // ====================================================================
  // WRITE ADDRESS
  // ====================================================================

  // AW SLICE
  wire sp_aw_in_ready;
  wire sp_aw_gate = sp_aw_open_q && !pm_close;
  wire sp_aw_s1_valid;
  wire sp_aw_s1_ready;
  wire [AX_W-1:0] sp_aw_s1_data;

  assign s_awready = sp_aw_gate && sp_aw_in_ready;
  assign sp_aw_hs  = s_awvalid && s_awready;

  els_sys_slice #(
      .WIDTH(AX_W)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_awvalid && sp_aw_gate),
      .in_ready (sp_aw_in_ready),
      .in_data  ({s_awid, s_awaddr, s_awlen, s_awsize, s_awburst}),
      .out_valid(sp_aw_s1_valid),
      .out_ready(sp_aw_s1_ready),
      .out_data (sp_aw_s1_data)
  );

  wire [SYS_ID_W-1:0] sp_aw_s1_id;
  wire [AXI_ADDR_W-1:0] sp_aw_s1_addr;
  wire [AXI_LEN_W-1:0] sp_aw_s1_len;
  wire [AXI_SIZE_W-1:0] sp_aw_s1_size;
  wire [AXI_BURST_W-1:0] sp_aw_s1_burst;
  assign {sp_aw_s1_id, sp_aw_s1_addr, sp_aw_s1_len, sp_aw_s1_size, sp_aw_s1_burst} = sp_aw_s1_data;

  // AW LOOKUP AND RANGE
  assign sp_awl_addr = sp_aw_s1_addr;

  wire sp_aw_s1_bad;
  wire sp_aw_s1_wrap;
  wire sp_aw_s1_small;
  wire [2:0] sp_aw_s1_cmask;
  wire [AXI_ADDR_W-1:0] sp_aw_s1_raddr;
  wire [LEN_W-1:0] sp_aw_s1_rlen;
  wire [WRAP_LG_W-1:0] sp_aw_s1_rwrap;
  wire [PAGE_OFF_W-1:0] sp_aw_s1_rend;

  els_sys_burst u_aw_burst (
      .addr         (sp_aw_s1_addr),
      .len          (sp_aw_s1_len),
      .size         (sp_aw_s1_size),
      .burst        (sp_aw_s1_burst),
      .bad          (sp_aw_s1_bad),
      .wrap         (sp_aw_s1_wrap),
      .one_word     (sp_aw_s1_small),
      .cmask_lo     (sp_aw_s1_cmask),
      .range_addr   (sp_aw_s1_raddr),
      .range_len    (sp_aw_s1_rlen),
      .range_wrap_lg(sp_aw_s1_rwrap),
      .range_end    (sp_aw_s1_rend)
  );

  wire [AXI_RESP_W-1:0] sp_aw_s1_resp = !ad_awl_hit ? RESP_DECERR :
      (sp_aw_s1_bad || !ad_awl_ok) ? RESP_SLVERR : RESP_OKAY;
  wire sp_aw_s1_drop = (sp_aw_s1_resp != RESP_OKAY);
  wire [PATH_W-1:0] sp_aw_s1_path = sp_aw_s1_drop ? PATH_ERR : {1'b0, ad_awl_cs[CS_IDX_W-1]};

  // AW STAGE 2
  reg sp_aw_s2_valid_q;
  reg [PATH_W-1:0] sp_aw_s2_path_q;
  reg [SYS_ID_W-1:0] sp_aw_s2_id_q;
  reg [AXI_RESP_W-1:0] sp_aw_s2_resp_q;
  reg [CS_IDX_W-1:0] sp_aw_s2_cs_q;
  reg [CHUNK_OFF_W-1:0] sp_aw_s2_addr_q;
  reg [1:0] sp_aw_s2_size_q;
  reg [AXI_LEN_W-1:0] sp_aw_s2_len_q;
  reg sp_aw_s2_wrap_q;
  reg sp_aw_s2_small_q;
  reg [2:0] sp_aw_s2_cmask_q;
  reg [AXI_ADDR_W-1:0] sp_aw_s2_raddr_q;
  reg [LEN_W-1:0] sp_aw_s2_rlen_q;
  reg [WRAP_LG_W-1:0] sp_aw_s2_rwrap_q;
  reg [PAGE_OFF_W-1:0] sp_aw_s2_rend_q;

  reg [OUT_W-1:0] sp_wr_cnt_q[0:NUM_ID-1];
  reg [PATH_W-1:0] sp_wr_path_q[0:NUM_ID-1];

  // Same-ID order: wait while the ID has writes open on another channel or the error path
  wire sp_aw_s2_clear = (sp_wr_cnt_q[sp_aw_s2_id_q] == {OUT_W{1'b0}}) ||
      (sp_wr_path_q[sp_aw_s2_id_q] == sp_aw_s2_path_q);
  wire sp_aw_s2_fire = sp_aw_s2_valid_q && sp_aw_s2_clear;
  wire sp_aw_s2_drop = (sp_aw_s2_path_q == PATH_ERR);
  assign sp_aw_s1_ready = !sp_aw_s2_valid_q || sp_aw_s2_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_aw_s2_valid_q <= 1'b0;
      sp_aw_s2_path_q <= PATH_CH0;
      sp_aw_s2_id_q <= {SYS_ID_W{1'b0}};
    end else if (sp_aw_s1_ready) begin
      sp_aw_s2_valid_q <= sp_aw_s1_valid;
      if (sp_aw_s1_valid) begin
        sp_aw_s2_path_q <= sp_aw_s1_path;
        sp_aw_s2_id_q   <= sp_aw_s1_id;
      end
    end
  end

  always @(posedge clk) begin
    if (sp_aw_s1_ready && sp_aw_s1_valid) begin
      sp_aw_s2_resp_q <= sp_aw_s1_resp;
      sp_aw_s2_cs_q <= ad_awl_cs;
      sp_aw_s2_addr_q <= sp_aw_s1_addr[CHUNK_OFF_W-1:0];
      sp_aw_s2_size_q <= sp_aw_s1_size[1:0];
      sp_aw_s2_len_q <= sp_aw_s1_len;
      sp_aw_s2_wrap_q <= sp_aw_s1_wrap;
      sp_aw_s2_small_q <= sp_aw_s1_small;
      sp_aw_s2_cmask_q <= sp_aw_s1_cmask;
      sp_aw_s2_raddr_q <= sp_aw_s1_raddr;
      sp_aw_s2_rlen_q <= sp_aw_s1_rlen;
      sp_aw_s2_rwrap_q <= sp_aw_s1_rwrap;
      sp_aw_s2_rend_q <= sp_aw_s1_rend;
    end
  end

  // PER-ID WRITE PATH
  wire [NUM_ID-1:0] sp_wr_inc;
  wire [NUM_ID-1:0] sp_wr_dec;

  generate
    for (g = 0; g < NUM_ID; g = g + 1) begin : g_wr_id
      localparam [SYS_ID_W-1:0] ID = g;
      assign sp_wr_inc[g] = sp_aw_s2_fire && (sp_aw_s2_id_q == ID);
      assign sp_wr_dec[g] = sp_b_hs && (s_bid == ID);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_ID; i = i + 1) begin
        sp_wr_cnt_q[i]  <= {OUT_W{1'b0}};
        sp_wr_path_q[i] <= PATH_CH0;
      end
    end else begin
      for (i = 0; i < NUM_ID; i = i + 1) begin
        if (sp_wr_inc[i] && !sp_wr_dec[i]) begin
          sp_wr_cnt_q[i] <= sp_wr_cnt_q[i] + 1'b1;
        end else if (!sp_wr_inc[i] && sp_wr_dec[i]) begin
          sp_wr_cnt_q[i] <= sp_wr_cnt_q[i] - 1'b1;
        end
        if (sp_wr_inc[i]) begin
          sp_wr_path_q[i] <= sp_aw_s2_path_q;
        end
      end
    end
  end

  // ====================================================================
  // W PACKING, CHUNK REQUESTS AND B
  // ====================================================================

  wire [NUM_CH-1:0] sp_chunk_start;
  wire sp_chunk_done;
  wire sp_chunk_refused;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  wire sp_chunk_skipped;
  /* verilator lint_on UNUSEDSIGNAL */

  els_sys_wpack u_wpack (
      .clk          (clk),
      .rst_n        (rst_n),
      .w_open       (sp_w_open_q),
      .s_wdata      (s_wdata),
      .s_wstrb      (s_wstrb),
      .s_wvalid     (s_wvalid),
      .s_wready     (s_wready),
      .push_valid   (sp_aw_s2_fire),
      .push_drop    (sp_aw_s2_drop),
      .push_cs      (sp_aw_s2_cs_q),
      .push_addr    (sp_aw_s2_addr_q),
      .push_size    (sp_aw_s2_size_q),
      .push_len     (sp_aw_s2_len_q),
      .push_incr    (!sp_aw_s2_wrap_q),
      .push_one_word(sp_aw_s2_small_q),
      .push_cmask   (sp_aw_s2_cmask_q),
      .sp_wb_load   (sp_wb_load),
      .sp_wb_push   (sp_wb_push),
      .sp_wb_data   (sp_wb_data),
      .sp_wb_strb   (sp_wb_strb),
      .wb_ready     (wb_ready),
      .ad_cs_ok     (ad_cs_ok),
      .ad_cs_held   (ad_cs_held),
      .chunk_start  (sp_chunk_start),
      .chunk_done   (sp_chunk_done),
      .chunk_refused(sp_chunk_refused)
  );
  assign sp_wlast_hs = s_wvalid && s_wready && s_wlast;

  els_sys_wreq u_wreq (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (sp_aw_s2_fire),
      .push_err      (sp_aw_s2_drop),
      .push_resp     (sp_aw_s2_resp_q),
      .push_id       (sp_aw_s2_id_q),
      .push_cs       (sp_aw_s2_cs_q),
      .push_addr     (sp_aw_s2_raddr_q),
      .push_len      (sp_aw_s2_rlen_q),
      .push_wrap_lg  (sp_aw_s2_rwrap_q),
      .push_wrap     (sp_aw_s2_wrap_q),
      .push_end      (sp_aw_s2_rend_q),
      .chunk_done    (sp_chunk_done),
      .chunk_refused (sp_chunk_refused),
      .chunk_skipped (sp_chunk_skipped),
      .sp_wrq_valid  (sp_wrq_valid),
      .ad_wrq_ready  (ad_wrq_ready),
      .sp_wrq_cs     (sp_wrq_cs),
      .sp_wrq_addr   (sp_wrq_addr),
      .sp_wrq_len    (sp_wrq_len),
      .sp_wrq_wrap_lg(sp_wrq_wrap_lg),
      .sp_wrq_id     (sp_wrq_id),
      .s_bid         (s_bid),
      .s_bresp       (s_bresp),
      .s_bvalid      (s_bvalid),
      .s_bready      (s_bready)
  );
  assign sp_b_hs = s_bvalid && s_bready;

  // CHUNKS STARTED AND NOT YET QUEUED, PER CHANNEL
  // Their data passed the EN and VALID check when it started, so a commit lets them reach the
  // queue before it holds the channel.
  wire sp_wrq_hs = sp_wrq_valid && ad_wrq_ready;

  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_wr_open
      localparam [0:0] CH = g;
      wire inc = sp_chunk_start[g];
      wire dec = sp_wrq_hs && (sp_wrq_cs[CS_IDX_W-1] == CH);
      reg [OPEN_W-1:0] cnt_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_q <= {OPEN_W{1'b0}};
        end else if (inc && !dec) begin
          cnt_q <= cnt_q + 1'b1;
        end else if (!inc && dec) begin
          cnt_q <= cnt_q - 1'b1;
        end
      end

      assign sp_wr_open[g] = |cnt_q;
    end
  endgenerate

endmodule
