// Address decoder: CS lookups, enqueue arbitration into the channel queues, XIP invalidation.
module els_addr_dec (
    clk,
    rst_n,
    rg_cs_base,
    rg_cs_size_lg,
    rg_cs_en,
    rg_cs_valid,
    rg_hold,
    rg_wr_hold,
    pm_close,
    sp_arl_addr,
    ad_arl_hit,
    ad_arl_ok,
    ad_arl_cs,
    sp_awl_addr,
    ad_awl_hit,
    ad_awl_ok,
    ad_awl_cs,
    xp_xl_addr,
    ad_xl_hit,
    ad_xl_ok,
    ad_xl_cs,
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
    ad_enq_valid,
    ch_enq_ready,
    ad_enq_write,
    ad_enq_src,
    ad_enq_tag,
    ad_enq_cs,
    ad_enq_addr,
    ad_enq_len,
    ad_enq_wrap_lg
);

  `include "els_defs.vh"

  input wire clk;
  input wire rst_n;

  // ACTIVE CS REGIONS
  input wire [NUM_CS*BASE_W-1:0] rg_cs_base;
  input wire [NUM_CS*SIZE_LG_W-1:0] rg_cs_size_lg;
  input wire [NUM_CS-1:0] rg_cs_en;
  input wire [NUM_CS-1:0] rg_cs_valid;

  // COMMIT DRAIN HOLDS EVERY SOURCE OF A CHANNEL
  input wire [NUM_CH-1:0] rg_hold;

  // A COMMIT HOLDS NEW WRITE CHUNKS OF A CHANNEL FROM ITS START ON
  input wire [NUM_CH-1:0] rg_wr_hold;

  // CLOSES INTERNAL SOURCES
  input wire pm_close;

  // LOOKUPS
  // Region lookups read only address bits [31:12]
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_ADDR_W-1:0] sp_arl_addr;
  output wire ad_arl_hit;
  output wire ad_arl_ok;
  output wire [CS_IDX_W-1:0] ad_arl_cs;
  input wire [AXI_ADDR_W-1:0] sp_awl_addr;
  output wire ad_awl_hit;
  output wire ad_awl_ok;
  output wire [CS_IDX_W-1:0] ad_awl_cs;
  input wire [AXI_ADDR_W-1:0] xp_xl_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire ad_xl_hit;
  output wire ad_xl_ok;
  output wire [CS_IDX_W-1:0] ad_xl_cs;

  // SYSTEM READS
  input wire sp_rrq_valid;
  output wire ad_rrq_ready;
  output wire ad_rrq_refused;  // CS disabled or untrained at enqueue, answered locally
  input wire [CS_IDX_W-1:0] sp_rrq_cs;
  // The request's CS is already decoded, so bits above the device offset go unused
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_ADDR_W-1:0] sp_rrq_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LEN_W-1:0] sp_rrq_len;
  input wire [WRAP_LG_W-1:0] sp_rrq_wrap_lg;
  input wire [SYS_ID_W-1:0] sp_rrq_id;

  // SYSTEM WRITE CHUNKS
  input wire sp_wrq_valid;
  output wire ad_wrq_ready;
  input wire [CS_IDX_W-1:0] sp_wrq_cs;
  input wire [AXI_ADDR_W-1:0] sp_wrq_addr;
  input wire [LEN_W-1:0] sp_wrq_len;
  input wire [WRAP_LG_W-1:0] sp_wrq_wrap_lg;
  input wire [SYS_ID_W-1:0] sp_wrq_id;

  // CS STATE FOR WRITE DATA
  output wire [NUM_CS-1:0] ad_cs_ok;  // enabled and VALID
  output wire [NUM_CS-1:0] ad_cs_held;  // a commit holds new chunks of its channel

  // XIP FILLS AND PREFETCHES
  input wire xb_xrq_valid;
  output wire ad_xrq_ready;
  output wire ad_xrq_drop;
  input wire [CS_IDX_W-1:0] xb_xrq_cs;
  input wire [AXI_ADDR_W-1:0] xb_xrq_addr;
  input wire xb_xrq_prefetch;
  input wire [XIP_LINE_W-1:0] xb_xrq_line;

  // INVALIDATION, IN THE CYCLE THE WRITE CHUNK ENTERS ITS QUEUE
  output wire ad_inv_valid;
  output wire [AXI_ADDR_W-1:0] ad_inv_addr;
  output wire [LEN_W-1:0] ad_inv_len;

  // QUEUE ENTRIES, ONE SLICE PER CHANNEL
  output wire [NUM_CH-1:0] ad_enq_valid;
  input wire [NUM_CH-1:0] ch_enq_ready;
  output wire [NUM_CH-1:0] ad_enq_write;
  output wire [NUM_CH*SRC_W-1:0] ad_enq_src;
  output wire [NUM_CH*TAG_W-1:0] ad_enq_tag;
  output wire [NUM_CH-1:0] ad_enq_cs;
  output wire [NUM_CH*DEV_ADDR_W-1:0] ad_enq_addr;
  output wire [NUM_CH*LEN_W-1:0] ad_enq_len;
  output wire [NUM_CH*WRAP_LG_W-1:0] ad_enq_wrap_lg;

  localparam integer NUM_SRC = 3;
  localparam integer SRC_RD = 0;  // system read
  localparam integer SRC_WR = 1;  // system write chunk
  localparam integer SRC_XIP = 2;  // XIP fill or prefetch
  localparam integer PTR_W = 2;
  localparam [PTR_W-1:0] FIRST_RD = 2'd0;  // round-robin pointer: source asked first
  localparam [PTR_W-1:0] FIRST_WR = 2'd1;
  localparam [PTR_W-1:0] FIRST_XIP = 2'd2;
  localparam [NUM_SRC-1:0] GRANT_NONE = 3'b000;
  localparam [NUM_SRC-1:0] GRANT_RD = 3'b001;
  localparam [NUM_SRC-1:0] GRANT_WR = 3'b010;
  localparam [NUM_SRC-1:0] GRANT_XIP = 3'b100;
  localparam [LEN_W-1:0] XIP_LEN = 11'd63;
  localparam [WRAP_LG_W-1:0] XIP_WRAP_LG = XIP_LINE_LG[WRAP_LG_W-1:0];
  localparam integer REGION_LSB = AXI_ADDR_W - BASE_W;  // 4 KB granule

  // LOOKUPS
  els_addr_dec_lookup u_arl (
      .region_addr  (sp_arl_addr[AXI_ADDR_W-1:REGION_LSB]),
      .rg_cs_base   (rg_cs_base),
      .rg_cs_size_lg(rg_cs_size_lg),
      .rg_cs_en     (rg_cs_en),
      .rg_cs_valid  (rg_cs_valid),
      .lk_hit       (ad_arl_hit),
      .lk_ok        (ad_arl_ok),
      .lk_cs        (ad_arl_cs)
  );

  els_addr_dec_lookup u_awl (
      .region_addr  (sp_awl_addr[AXI_ADDR_W-1:REGION_LSB]),
      .rg_cs_base   (rg_cs_base),
      .rg_cs_size_lg(rg_cs_size_lg),
      .rg_cs_en     (rg_cs_en),
      .rg_cs_valid  (rg_cs_valid),
      .lk_hit       (ad_awl_hit),
      .lk_ok        (ad_awl_ok),
      .lk_cs        (ad_awl_cs)
  );

  els_addr_dec_lookup u_xl (
      .region_addr  (xp_xl_addr[AXI_ADDR_W-1:REGION_LSB]),
      .rg_cs_base   (rg_cs_base),
      .rg_cs_size_lg(rg_cs_size_lg),
      .rg_cs_en     (rg_cs_en),
      .rg_cs_valid  (rg_cs_valid),
      .lk_hit       (ad_xl_hit),
      .lk_ok        (ad_xl_ok),
      .lk_cs        (ad_xl_cs)
  );

  // PREFETCH TARGET CHECK
  wire ad_pf_hit;
  wire ad_pf_ok;
  wire [CS_IDX_W-1:0] ad_pf_cs;

  els_addr_dec_lookup u_pfl (
      .region_addr  (xb_xrq_addr[AXI_ADDR_W-1:REGION_LSB]),
      .rg_cs_base   (rg_cs_base),
      .rg_cs_size_lg(rg_cs_size_lg),
      .rg_cs_en     (rg_cs_en),
      .rg_cs_valid  (rg_cs_valid),
      .lk_hit       (ad_pf_hit),
      .lk_ok        (ad_pf_ok),
      .lk_cs        (ad_pf_cs)
  );

  // A prefetch that leaves its CS, or arrives while internal sources are
  // closed, is answered at once so the XIP buffer frees its line.
  wire ad_pf_same = ad_pf_hit & ad_pf_ok & (ad_pf_cs == xb_xrq_cs);
  wire ad_pf_drop = xb_xrq_valid & xb_xrq_prefetch & (pm_close | ~ad_pf_same);

  // CS STATE AT ENQUEUE
  // Fills and system reads were decoded when their AR was taken, and a ratio switch or a
  // commit may have cleared EN or VALID since. They are checked again here and refused
  // rather than run with codes of another ratio.
  wire [NUM_CS-1:0] ad_cs_use = rg_cs_en & rg_cs_valid;
  wire rd_usable = ad_cs_use[sp_rrq_cs];
  wire xip_usable = ad_cs_use[xb_xrq_cs];

  genvar cs;
  generate
    for (cs = 0; cs < NUM_CS; cs = cs + 1) begin : g_cs
      assign ad_cs_held[cs] = rg_wr_hold[cs/CS_PER_CH];
    end
  endgenerate
  assign ad_cs_ok = ad_cs_use;

  // A demand fill of an unusable CS is refused once its channel is free of a commit
  wire ad_fill_drop = xb_xrq_valid & ~xb_xrq_prefetch & ~xip_usable &
      ~rg_hold[xb_xrq_cs[CS_IDX_W-1]];
  assign ad_rrq_refused = sp_rrq_valid & ~rd_usable & ~rg_hold[sp_rrq_cs[CS_IDX_W-1]];

  // REQUESTS PER CHANNEL
  wire [NUM_CH-1:0] ad_req_rd;
  wire [NUM_CH-1:0] ad_req_wr;
  wire [NUM_CH-1:0] ad_req_fill;
  wire [NUM_CH-1:0] ad_req_pf;
  wire [NUM_CH-1:0] ad_acc_rd;
  wire [NUM_CH-1:0] ad_acc_wr;
  wire [NUM_CH-1:0] ad_acc_xip;

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_chan
      wire rd_here = sp_rrq_valid & rd_usable & (sp_rrq_cs[CS_IDX_W-1] == ch) & ~rg_hold[ch];
      wire wr_here = sp_wrq_valid & (sp_wrq_cs[CS_IDX_W-1] == ch) & ~rg_hold[ch];
      wire xip_here = xb_xrq_valid & xip_usable & ~ad_pf_drop & (xb_xrq_cs[CS_IDX_W-1] == ch) &
          ~rg_hold[ch];

      assign ad_req_rd[ch]   = rd_here;
      assign ad_req_wr[ch]   = wr_here;
      assign ad_req_fill[ch] = xip_here & ~xb_xrq_prefetch;

      // Prefetches only take a slot nobody else wants
      assign ad_req_pf[ch]   = xip_here & xb_xrq_prefetch & ~rd_here & ~wr_here;

      // ROUND ROBIN
      reg  [  PTR_W-1:0] rr_ptr_q;
      reg  [NUM_SRC-1:0] grant;
      wire [NUM_SRC-1:0] req = {ad_req_fill[ch] | ad_req_pf[ch], ad_req_wr[ch], ad_req_rd[ch]};

      always @(*) begin
        case (rr_ptr_q)
          FIRST_WR: begin
            if (req[SRC_WR]) grant = GRANT_WR;
            else if (req[SRC_XIP]) grant = GRANT_XIP;
            else if (req[SRC_RD]) grant = GRANT_RD;
            else grant = GRANT_NONE;
          end
          FIRST_XIP: begin
            if (req[SRC_XIP]) grant = GRANT_XIP;
            else if (req[SRC_RD]) grant = GRANT_RD;
            else if (req[SRC_WR]) grant = GRANT_WR;
            else grant = GRANT_NONE;
          end
          default: begin
            if (req[SRC_RD]) grant = GRANT_RD;
            else if (req[SRC_WR]) grant = GRANT_WR;
            else if (req[SRC_XIP]) grant = GRANT_XIP;
            else grant = GRANT_NONE;
          end
        endcase
      end

      wire accept = (|grant) & ch_enq_ready[ch];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rr_ptr_q <= FIRST_RD;
        end else if (accept) begin
          if (grant[SRC_RD]) rr_ptr_q <= FIRST_WR;
          else if (grant[SRC_WR]) rr_ptr_q <= FIRST_XIP;
          else rr_ptr_q <= FIRST_RD;
        end
      end

      assign ad_acc_rd[ch]  = grant[SRC_RD] & ch_enq_ready[ch];
      assign ad_acc_wr[ch]  = grant[SRC_WR] & ch_enq_ready[ch];
      assign ad_acc_xip[ch] = grant[SRC_XIP] & ch_enq_ready[ch];

      // ENTRY FIELDS
      reg [DEV_ADDR_W-1:0] sel_addr;
      reg [CS_IDX_W-1:0] sel_cs;
      reg [SRC_W-1:0] sel_src;
      reg [TAG_W-1:0] sel_tag;
      reg [LEN_W-1:0] sel_len;
      reg [WRAP_LG_W-1:0] sel_wrap_lg;

      always @(*) begin
        if (grant[SRC_WR]) begin
          sel_addr = sp_wrq_addr[DEV_ADDR_W-1:0];
          sel_cs = sp_wrq_cs;
          sel_src = SRC_SYS;
          sel_tag = {{(TAG_W - SYS_ID_W) {1'b0}}, sp_wrq_id};
          sel_len = sp_wrq_len;
          sel_wrap_lg = sp_wrq_wrap_lg;
        end else if (grant[SRC_XIP]) begin
          sel_addr = xb_xrq_addr[DEV_ADDR_W-1:0];
          sel_cs = xb_xrq_cs;
          sel_src = xb_xrq_prefetch ? SRC_XIP_PF : SRC_XIP_FILL;
          sel_tag = {{(TAG_W - XIP_LINE_W) {1'b0}}, xb_xrq_line};
          sel_len = XIP_LEN;
          sel_wrap_lg = XIP_WRAP_LG;
        end else begin
          sel_addr = sp_rrq_addr[DEV_ADDR_W-1:0];
          sel_cs = sp_rrq_cs;
          sel_src = SRC_SYS;
          sel_tag = {{(TAG_W - SYS_ID_W) {1'b0}}, sp_rrq_id};
          sel_len = sp_rrq_len;
          sel_wrap_lg = sp_rrq_wrap_lg;
        end
      end

      // Device offset keeps the address bits below the CS size
      wire [SIZE_LG_W-1:0] sel_size_lg = rg_cs_size_lg[sel_cs*SIZE_LG_W+:SIZE_LG_W];
      wire [DEV_ADDR_W-REGION_LSB-1:0] size_mask = ~({(DEV_ADDR_W - REGION_LSB) {1'b1}} << sel_size_lg);
      wire [DEV_ADDR_W-1:0] dev_mask = {size_mask, {REGION_LSB{1'b1}}};

      assign ad_enq_valid[ch] = |grant;
      assign ad_enq_write[ch] = grant[SRC_WR];
      assign ad_enq_src[ch*SRC_W+:SRC_W] = sel_src;
      assign ad_enq_tag[ch*TAG_W+:TAG_W] = sel_tag;
      assign ad_enq_cs[ch] = sel_cs[0];
      assign ad_enq_addr[ch*DEV_ADDR_W+:DEV_ADDR_W] = sel_addr & dev_mask;
      assign ad_enq_len[ch*LEN_W+:LEN_W] = sel_len;
      assign ad_enq_wrap_lg[ch*WRAP_LG_W+:WRAP_LG_W] = sel_wrap_lg;
    end
  endgenerate

  // SOURCE HANDSHAKES
  assign ad_rrq_ready = |ad_acc_rd;
  assign ad_wrq_ready = |ad_acc_wr;
  assign ad_xrq_ready = ad_pf_drop | ad_fill_drop | (|ad_acc_xip);
  assign ad_xrq_drop  = ad_pf_drop | ad_fill_drop;

  // XIP INVALIDATION, SAME CYCLE AS THE WRITE CHUNK ENTERS ITS QUEUE
  // A wrap chunk writes its whole container from a start inside it, so the
  // invalidated range starts at the container base.
  wire [AXI_ADDR_W-1:0] ad_inv_mask = {AXI_ADDR_W{1'b1}} << sp_wrq_wrap_lg;

  assign ad_inv_valid = sp_wrq_valid & ad_wrq_ready;
  assign ad_inv_addr  = sp_wrq_addr & ad_inv_mask;
  assign ad_inv_len   = sp_wrq_len;

endmodule
