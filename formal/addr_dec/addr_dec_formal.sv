// Formal harness of the address decoder's enqueue arbitration: three sources that hold their requests, free channel queues and CS state.
module els_addr_dec_formal (
    clk,
    rg_cs_en,
    rg_cs_valid,
    rg_hold,
    rg_wr_hold,
    pm_close,
    sp_rrq_valid,
    sp_rrq_cs,
    sp_rrq_addr,
    sp_rrq_len,
    sp_rrq_id,
    sp_wrq_valid,
    sp_wrq_cs,
    sp_wrq_addr,
    sp_wrq_len,
    sp_wrq_wrap_lg,
    sp_wrq_id,
    xb_xrq_valid,
    xb_xrq_cs,
    xb_xrq_addr,
    xb_xrq_prefetch,
    xb_xrq_line,
    xb_xrq_region,
    ch_enq_ready
);

  `include "els_defs.vh"

  localparam integer WAIT_W = 4;
  localparam integer PASS_MAX = 3;  // entries of other sources that may pass a waiting one
  localparam integer OPEN_MAX = 3;  // open channel cycles a request may wait

  input logic clk;
  input logic [NUM_CS-1:0] rg_cs_en;
  input logic [NUM_CS-1:0] rg_cs_valid;
  input logic [NUM_CH-1:0] rg_hold;
  input logic [NUM_CH-1:0] rg_wr_hold;
  input logic pm_close;
  input logic sp_rrq_valid;
  input logic [CS_IDX_W-1:0] sp_rrq_cs;
  input logic [11:0] sp_rrq_addr;
  input logic [LEN_W-1:0] sp_rrq_len;
  input logic [SYS_ID_W-1:0] sp_rrq_id;
  input logic sp_wrq_valid;
  input logic [CS_IDX_W-1:0] sp_wrq_cs;
  input logic [11:0] sp_wrq_addr;
  input logic [LEN_W-1:0] sp_wrq_len;
  input logic [WRAP_LG_W-1:0] sp_wrq_wrap_lg;
  input logic [SYS_ID_W-1:0] sp_wrq_id;
  input logic xb_xrq_valid;
  input logic [CS_IDX_W-1:0] xb_xrq_cs;
  input logic [11:0] xb_xrq_addr;
  input logic xb_xrq_prefetch;
  input logic [XIP_LINE_W-1:0] xb_xrq_line;
  input logic [1:0] xb_xrq_region;  // 4 KB region of the line, another CS's for a stray prefetch
  input logic [NUM_CH-1:0] ch_enq_ready;

  // DESIGN
  logic rst_n;
  logic ad_rrq_ready;
  logic ad_rrq_refused;
  logic [NUM_CS-1:0] ad_cs_ok;
  logic [NUM_CS-1:0] ad_cs_held;
  logic ad_wrq_ready;
  logic ad_xrq_ready;
  logic ad_xrq_drop;
  logic ad_inv_valid;
  logic [AXI_ADDR_W-1:0] ad_inv_addr;
  logic [LEN_W-1:0] ad_inv_len;
  logic [NUM_CH-1:0] ad_enq_valid;
  logic [NUM_CH-1:0] ad_enq_write;
  logic [NUM_CH*SRC_W-1:0] ad_enq_src;
  logic [NUM_CH*TAG_W-1:0] ad_enq_tag;
  logic [NUM_CH-1:0] ad_enq_cs;
  logic [NUM_CH*DEV_ADDR_W-1:0] ad_enq_addr;
  logic [NUM_CH*LEN_W-1:0] ad_enq_len;
  logic [NUM_CH*WRAP_LG_W-1:0] ad_enq_wrap_lg;
  logic ad_arl_hit, ad_arl_ok, ad_awl_hit, ad_awl_ok, ad_xl_hit, ad_xl_ok;
  logic [CS_IDX_W-1:0] ad_arl_cs, ad_awl_cs, ad_xl_cs;

  // Four 4 KB regions at 0, 4, 8 and 12 KB. EN and VALID change freely.
  els_addr_dec u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rg_cs_base     ({20'd3, 20'd2, 20'd1, 20'd0}),
      .rg_cs_size_lg  (16'd0),
      .rg_cs_en       (rg_cs_en),
      .rg_cs_valid    (rg_cs_valid),
      .rg_hold        (rg_hold),
      .rg_wr_hold     (rg_wr_hold),
      .pm_close       (pm_close),
      .sp_arl_addr    (32'd0),
      .ad_arl_hit     (ad_arl_hit),
      .ad_arl_ok      (ad_arl_ok),
      .ad_arl_cs      (ad_arl_cs),
      .sp_awl_addr    (32'd0),
      .ad_awl_hit     (ad_awl_hit),
      .ad_awl_ok      (ad_awl_ok),
      .ad_awl_cs      (ad_awl_cs),
      .xp_xl_addr     (32'd0),
      .ad_xl_hit      (ad_xl_hit),
      .ad_xl_ok       (ad_xl_ok),
      .ad_xl_cs       (ad_xl_cs),
      .sp_rrq_valid   (sp_rrq_valid),
      .ad_rrq_ready   (ad_rrq_ready),
      .ad_rrq_refused (ad_rrq_refused),
      .sp_rrq_cs      (sp_rrq_cs),
      .sp_rrq_addr    ({18'd0, sp_rrq_cs, sp_rrq_addr}),
      .sp_rrq_len     (sp_rrq_len),
      .sp_rrq_wrap_lg (3'd0),
      .sp_rrq_id      (sp_rrq_id),
      .sp_wrq_valid   (sp_wrq_valid),
      .ad_wrq_ready   (ad_wrq_ready),
      .sp_wrq_cs      (sp_wrq_cs),
      .sp_wrq_addr    ({18'd0, sp_wrq_cs, sp_wrq_addr}),
      .sp_wrq_len     (sp_wrq_len),
      .sp_wrq_wrap_lg (sp_wrq_wrap_lg),
      .sp_wrq_id      (sp_wrq_id),
      .ad_cs_ok       (ad_cs_ok),
      .ad_cs_held     (ad_cs_held),
      .xb_xrq_valid   (xb_xrq_valid),
      .ad_xrq_ready   (ad_xrq_ready),
      .ad_xrq_drop    (ad_xrq_drop),
      .xb_xrq_cs      (xb_xrq_cs),
      .xb_xrq_addr    ({18'd0, xb_xrq_region, xb_xrq_addr}),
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

  // RESET IN THE FIRST CYCLE ONLY
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;
  wire run = !init_q;

  // SOURCES HOLD A REQUEST UNTIL IT IS TAKEN
  logic rrq_q, wrq_q, xrq_q;
  logic [CS_IDX_W+12+LEN_W+SYS_ID_W-1:0] rrq_pl_q;
  logic [CS_IDX_W+12+LEN_W+WRAP_LG_W+SYS_ID_W-1:0] wrq_pl_q;
  logic [CS_IDX_W+12+1+XIP_LINE_W-1:0] xrq_pl_q;
  wire [CS_IDX_W+12+LEN_W+SYS_ID_W-1:0] rrq_pl = {sp_rrq_cs, sp_rrq_addr, sp_rrq_len, sp_rrq_id};
  wire [CS_IDX_W+12+LEN_W+WRAP_LG_W+SYS_ID_W-1:0] wrq_pl = {
    sp_wrq_cs, sp_wrq_addr, sp_wrq_len, sp_wrq_wrap_lg, sp_wrq_id
  };
  wire [CS_IDX_W+12+1+XIP_LINE_W-1:0] xrq_pl = {
    xb_xrq_cs, xb_xrq_addr, xb_xrq_prefetch, xb_xrq_line
  };
  always_comb assume (xb_xrq_prefetch || xb_xrq_region == xb_xrq_cs);
  always_ff @(posedge clk) begin
    rrq_q <= run && sp_rrq_valid && !ad_rrq_ready && !ad_rrq_refused;
    wrq_q <= run && sp_wrq_valid && !ad_wrq_ready;
    xrq_q <= run && xb_xrq_valid && !ad_xrq_ready;
    rrq_pl_q <= rrq_pl;
    wrq_pl_q <= wrq_pl;
    xrq_pl_q <= xrq_pl;
  end
  always_comb begin
    assume (!rrq_q || (sp_rrq_valid && rrq_pl == rrq_pl_q));
    assume (!wrq_q || (sp_wrq_valid && wrq_pl == wrq_pl_q));
    assume (!xrq_q || (xb_xrq_valid && xrq_pl == xrq_pl_q));
    assume (sp_wrq_wrap_lg == 3'd0 || (sp_wrq_wrap_lg >= 3'd4 && 32'(sp_wrq_len) == (1 << sp_wrq_wrap_lg) - 1));
    assume (32'(sp_wrq_addr[8:0]) + 32'(sp_wrq_len) < 512 || sp_wrq_wrap_lg != 3'd0);
  end

  // WHAT EACH CHANNEL TAKES
  wire [NUM_CH-1:0] take = ad_enq_valid & ch_enq_ready;
  wire rd_ch = sp_rrq_cs[CS_IDX_W-1];
  wire wr_ch = sp_wrq_cs[CS_IDX_W-1];
  wire xp_ch = xb_xrq_cs[CS_IDX_W-1];
  wire [NUM_CS-1:0] usable = rg_cs_en & rg_cs_valid;
  function automatic logic [SRC_W-1:0] src_of(input int c);
    src_of = ad_enq_src[c*SRC_W+:SRC_W];
  endfunction
  function automatic logic [TAG_W-1:0] tag_of(input int c);
    tag_of = ad_enq_tag[c*TAG_W+:TAG_W];
  endfunction
  function automatic logic [DEV_ADDR_W-1:0] addr_of(input int c);
    addr_of = ad_enq_addr[c*DEV_ADDR_W+:DEV_ADDR_W];
  endfunction
  function automatic logic [LEN_W-1:0] len_of(input int c);
    len_of = ad_enq_len[c*LEN_W+:LEN_W];
  endfunction

  // EACH REQUEST ENTERS ITS OWN CHANNEL ONCE, WITH ITS OWN FIELDS
  // Every source hands over one request at a time and a request leaves its source exactly
  // in the cycle its entry is taken, so the order of each source is kept.
  always_ff @(posedge clk) begin
    if (run) begin
      assert (ad_rrq_ready == (take[rd_ch] && !ad_enq_write[rd_ch] && src_of(
          rd_ch
      ) == SRC_SYS && sp_rrq_valid));
      assert (!ad_rrq_ready || (tag_of(
          rd_ch
      ) == TAG_W'(sp_rrq_id) && addr_of(
          rd_ch
      ) == DEV_ADDR_W'(sp_rrq_addr) && len_of(
          rd_ch
      ) == sp_rrq_len && ad_enq_cs[rd_ch] == sp_rrq_cs[0]));
      assert (ad_wrq_ready == (take[wr_ch] && ad_enq_write[wr_ch] && sp_wrq_valid));
      assert (!ad_wrq_ready || (tag_of(
          wr_ch
      ) == TAG_W'(sp_wrq_id) && addr_of(
          wr_ch
      ) == DEV_ADDR_W'(sp_wrq_addr) && len_of(
          wr_ch
      ) == sp_wrq_len && ad_enq_cs[wr_ch] == sp_wrq_cs[0]));
      assert ((ad_xrq_ready && !ad_xrq_drop) == (take[xp_ch] && src_of(
          xp_ch
      ) != SRC_SYS && xb_xrq_valid));
      assert (!(ad_xrq_ready && !ad_xrq_drop) || (tag_of(
          xp_ch
      ) == TAG_W'(xb_xrq_line) && addr_of(
          xp_ch
      ) == DEV_ADDR_W'(xb_xrq_addr) && src_of(
          xp_ch
      ) == (xb_xrq_prefetch ? SRC_XIP_PF : SRC_XIP_FILL)));
      assert (!ad_xrq_drop || xb_xrq_valid);
      assert (!ad_xrq_drop || xb_xrq_prefetch || !usable[xb_xrq_cs]);
      assert ($countones(
          take
      ) == 32'(ad_rrq_ready) + 32'(ad_wrq_ready) + 32'(ad_xrq_ready && !ad_xrq_drop));
      assert (ad_inv_valid == ad_wrq_ready);
    end
  end

  // CS STATE AT ENQUEUE
  // Reads and fills enter only for a usable CS. One of an unusable CS is refused exactly
  // when its channel is not held, and never taken in the same cycle.
  always_ff @(posedge clk) begin
    if (run) begin
      assert (!ad_rrq_ready || usable[sp_rrq_cs]);
      assert (ad_rrq_refused == (sp_rrq_valid && !usable[sp_rrq_cs] && !rg_hold[rd_ch]));
      assert (!(ad_xrq_ready && !ad_xrq_drop) || usable[xb_xrq_cs]);
      assert (!(xb_xrq_valid && !xb_xrq_prefetch) ||
              ad_xrq_drop == (!usable[xb_xrq_cs] && !rg_hold[xp_ch]));
      assert (ad_cs_ok == usable);
      assert (ad_cs_held == {{CS_PER_CH{rg_wr_hold[1]}}, {CS_PER_CH{rg_wr_hold[0]}}});
    end
  end

  // PROGRESS
  // A waiting request is taken by the third cycle in which its channel is ready and not
  // held, and at most two entries of other sources pass it. Prefetches take only idle
  // slots, so only fills count on the XIP side.
  logic [WAIT_W-1:0] rd_open_q, wr_open_q, xp_open_q;
  logic [WAIT_W-1:0] rd_pass_q, wr_pass_q, xp_pass_q;
  wire xp_counted = xb_xrq_valid && !xb_xrq_prefetch;
  wire [NUM_CH-1:0] open = ch_enq_ready & ~rg_hold;
  always_ff @(posedge clk) begin
    if (!run) begin
      rd_open_q <= '0;
      wr_open_q <= '0;
      xp_open_q <= '0;
      rd_pass_q <= '0;
      wr_pass_q <= '0;
      xp_pass_q <= '0;
    end else begin
      rd_open_q <= (sp_rrq_valid && !ad_rrq_ready && !ad_rrq_refused) ? rd_open_q + 4'(open[rd_ch]) : '0;
      wr_open_q <= (sp_wrq_valid && !ad_wrq_ready) ? wr_open_q + 4'(open[wr_ch]) : '0;
      xp_open_q <= (xp_counted && !ad_xrq_ready) ? xp_open_q + 4'(open[xp_ch]) : '0;
      rd_pass_q <= (sp_rrq_valid && !ad_rrq_ready && !ad_rrq_refused) ? rd_pass_q + 4'(take[rd_ch]) : '0;
      wr_pass_q <= (sp_wrq_valid && !ad_wrq_ready) ? wr_pass_q + 4'(take[wr_ch]) : '0;
      xp_pass_q <= (xp_counted && !ad_xrq_ready) ? xp_pass_q + 4'(take[xp_ch]) : '0;
    end
  end
  always_ff @(posedge clk) begin
    if (run) begin
      assert (rd_open_q < OPEN_MAX && wr_open_q < OPEN_MAX && xp_open_q < OPEN_MAX);
      assert (rd_pass_q < PASS_MAX && wr_pass_q < PASS_MAX && xp_pass_q < PASS_MAX);
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (run) begin
      cover (sp_rrq_valid && sp_wrq_valid && xp_counted && rd_ch == wr_ch && wr_ch == xp_ch &&
             rd_pass_q == 4'(PASS_MAX - 1));
      cover (xp_pass_q == 4'(PASS_MAX - 1));
      cover (ad_xrq_drop);
      cover (ad_xrq_drop && !xb_xrq_prefetch);
      cover (ad_rrq_refused);
      cover (rd_open_q == 4'(OPEN_MAX - 1));
      cover (&take && ad_rrq_ready && ad_wrq_ready);
    end
  end

endmodule
