// Assertions for the address decoder's enqueue arbitration and invalidation.
module els_addr_dec_chk (
    clk,
    rst_n,
    rg_hold,
    pm_close,
    sp_rrq_valid,
    ad_rrq_ready,
    sp_wrq_valid,
    ad_wrq_ready,
    sp_wrq_addr,
    sp_wrq_len,
    sp_wrq_wrap_lg,
    xb_xrq_valid,
    xb_xrq_prefetch,
    ad_xrq_ready,
    ad_xrq_drop,
    ad_inv_valid,
    ad_inv_addr,
    ad_inv_len,
    ad_enq_valid,
    ch_enq_ready,
    ad_enq_write,
    ad_enq_src,
    ad_enq_len,
    ad_enq_wrap_lg,
    ad_acc_rd,
    ad_acc_wr,
    ad_acc_xip
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_CH-1:0] rg_hold;
  input logic pm_close;
  input logic sp_rrq_valid;
  input logic ad_rrq_ready;
  input logic sp_wrq_valid;
  input logic ad_wrq_ready;
  input logic [AXI_ADDR_W-1:0] sp_wrq_addr;
  input logic [LEN_W-1:0] sp_wrq_len;
  input logic [WRAP_LG_W-1:0] sp_wrq_wrap_lg;
  input logic xb_xrq_valid;
  input logic xb_xrq_prefetch;
  input logic ad_xrq_ready;
  input logic ad_xrq_drop;
  input logic ad_inv_valid;
  input logic [AXI_ADDR_W-1:0] ad_inv_addr;
  input logic [LEN_W-1:0] ad_inv_len;
  input logic [NUM_CH-1:0] ad_enq_valid;
  input logic [NUM_CH-1:0] ch_enq_ready;
  input logic [NUM_CH-1:0] ad_enq_write;
  input logic [NUM_CH*SRC_W-1:0] ad_enq_src;
  input logic [NUM_CH*LEN_W-1:0] ad_enq_len;
  input logic [NUM_CH*WRAP_LG_W-1:0] ad_enq_wrap_lg;
  input logic [NUM_CH-1:0] ad_acc_rd;
  input logic [NUM_CH-1:0] ad_acc_wr;
  input logic [NUM_CH-1:0] ad_acc_xip;

  localparam [LEN_W-1:0] XIP_LEN = 11'd63;
  localparam [WRAP_LG_W-1:0] XIP_WRAP_LG = XIP_LINE_LG[WRAP_LG_W-1:0];

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [NUM_CH-1:0] enq_write_taken = ad_enq_valid & ch_enq_ready & ad_enq_write;

  // SOURCES
  a_rd_one_channel :
  assert property ($onehot0(ad_acc_rd));
  a_wr_one_channel :
  assert property ($onehot0(ad_acc_wr));
  a_xip_one_channel :
  assert property ($onehot0(ad_acc_xip));
  a_rd_ready_valid :
  assert property (ad_rrq_ready |-> sp_rrq_valid);
  a_wr_ready_valid :
  assert property (ad_wrq_ready |-> sp_wrq_valid);
  a_xrq_ready_valid :
  assert property (ad_xrq_ready |-> xb_xrq_valid);
  a_drop_prefetch_only :
  assert property (ad_xrq_drop |-> ad_xrq_ready && xb_xrq_prefetch);
  a_drop_not_queued :
  assert property (ad_xrq_drop |-> ad_acc_xip == '0);

  // INVALIDATION ONLY WITH AN ACCEPTED WRITE CHUNK
  a_inv_with_write :
  assert property (ad_inv_valid == (sp_wrq_valid && ad_wrq_ready));
  a_inv_enqueued :
  assert property (ad_inv_valid |-> $onehot(enq_write_taken));
  a_inv_fields :
  assert property (ad_inv_valid |-> ad_inv_len == sp_wrq_len &&
                   (ad_inv_addr >> sp_wrq_wrap_lg) == (sp_wrq_addr >> sp_wrq_wrap_lg) &&
                   (ad_inv_addr & ((32'd1 << sp_wrq_wrap_lg) - 32'd1)) == 32'd0);

  // PER CHANNEL
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_ch
      wire [SRC_W-1:0] src = ad_enq_src[ch*SRC_W+:SRC_W];

      a_one_enqueue :
      assert property ($onehot0({ad_acc_rd[ch], ad_acc_wr[ch], ad_acc_xip[ch]}));
      a_enqueue_is_valid :
      assert property ((ad_acc_rd[ch] || ad_acc_wr[ch] || ad_acc_xip[ch]) |->
                       ad_enq_valid[ch] && ch_enq_ready[ch]);
      a_hold :
      assert property (rg_hold[ch] |-> !ad_enq_valid[ch]);
      a_closed_prefetch :
      assert property (ad_enq_valid[ch] && src == SRC_XIP_PF |-> !pm_close);
      a_xip_shape :
      assert property (ad_enq_valid[ch] && src != SRC_SYS |->
                       ad_enq_len[ch*LEN_W+:LEN_W] == XIP_LEN &&
                       ad_enq_wrap_lg[ch*WRAP_LG_W+:WRAP_LG_W] == XIP_WRAP_LG);
    end
  endgenerate

endmodule

bind els_addr_dec els_addr_dec_chk u_chk (.*);
