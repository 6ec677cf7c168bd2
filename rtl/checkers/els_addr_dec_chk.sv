// Assertions for the address decoder's enqueue arbitration and invalidation.
module els_addr_dec_chk (
    clk,
    rst_n,
    rg_cs_en,
    rg_cs_valid,
    rg_hold,
    rg_wr_hold,
    pm_close,
    sp_rrq_valid,
    ad_rrq_ready,
    ad_rrq_refused,
    sp_rrq_cs,
    sp_rrq_len,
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
    xb_xrq_cs,
    xb_xrq_prefetch,
    xb_xrq_line,
    ad_xrq_ready,
    ad_xrq_drop,
    ad_inv_valid,
    ad_inv_addr,
    ad_inv_len,
    ad_enq_valid,
    ch_enq_ready,
    ad_enq_write,
    ad_enq_src,
    ad_enq_tag,
    ad_enq_cs,
    ad_enq_len,
    ad_enq_wrap_lg,
    ad_acc_rd,
    ad_acc_wr,
    ad_acc_xip
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_CS-1:0] rg_cs_en;
  input logic [NUM_CS-1:0] rg_cs_valid;
  input logic [NUM_CH-1:0] rg_hold;
  input logic [NUM_CH-1:0] rg_wr_hold;
  input logic pm_close;
  input logic sp_rrq_valid;
  input logic ad_rrq_ready;
  input logic ad_rrq_refused;
  input logic [CS_IDX_W-1:0] sp_rrq_cs;
  input logic [LEN_W-1:0] sp_rrq_len;
  input logic [SYS_ID_W-1:0] sp_rrq_id;
  input logic sp_wrq_valid;
  input logic ad_wrq_ready;
  input logic [CS_IDX_W-1:0] sp_wrq_cs;
  input logic [AXI_ADDR_W-1:0] sp_wrq_addr;
  input logic [LEN_W-1:0] sp_wrq_len;
  input logic [WRAP_LG_W-1:0] sp_wrq_wrap_lg;
  input logic [SYS_ID_W-1:0] sp_wrq_id;
  input logic [NUM_CS-1:0] ad_cs_ok;
  input logic [NUM_CS-1:0] ad_cs_held;
  input logic xb_xrq_valid;
  input logic [CS_IDX_W-1:0] xb_xrq_cs;
  input logic xb_xrq_prefetch;
  input logic [XIP_LINE_W-1:0] xb_xrq_line;
  input logic ad_xrq_ready;
  input logic ad_xrq_drop;
  input logic ad_inv_valid;
  input logic [AXI_ADDR_W-1:0] ad_inv_addr;
  input logic [LEN_W-1:0] ad_inv_len;
  input logic [NUM_CH-1:0] ad_enq_valid;
  input logic [NUM_CH-1:0] ch_enq_ready;
  input logic [NUM_CH-1:0] ad_enq_write;
  input logic [NUM_CH*SRC_W-1:0] ad_enq_src;
  input logic [NUM_CH*TAG_W-1:0] ad_enq_tag;
  input logic [NUM_CH-1:0] ad_enq_cs;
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

  // Failures are counted as well as reported, so the testbench can fail on them
  int fail_count;
  initial fail_count = 0;

  wire [NUM_CH-1:0] enq_write_taken = ad_enq_valid & ch_enq_ready & ad_enq_write;

  // SOURCES
  a_rd_one_channel :
  assert property ($onehot0(ad_acc_rd))
  else begin
    fail_count++;
    $error("%m");
  end
  a_wr_one_channel :
  assert property ($onehot0(ad_acc_wr))
  else begin
    fail_count++;
    $error("%m");
  end
  a_xip_one_channel :
  assert property ($onehot0(ad_acc_xip))
  else begin
    fail_count++;
    $error("%m");
  end
  a_rd_ready_valid :
  assert property (ad_rrq_ready |-> sp_rrq_valid)
  else begin
    fail_count++;
    $error("%m");
  end
  a_wr_ready_valid :
  assert property (ad_wrq_ready |-> sp_wrq_valid)
  else begin
    fail_count++;
    $error("%m");
  end
  a_xrq_ready_valid :
  assert property (ad_xrq_ready |-> xb_xrq_valid)
  else begin
    fail_count++;
    $error("%m");
  end
  a_drop_answered :
  assert property (ad_xrq_drop |-> ad_xrq_ready)
  else begin
    fail_count++;
    $error("%m");
  end
  a_drop_not_queued :
  assert property (ad_xrq_drop |-> ad_acc_xip == '0)
  else begin
    fail_count++;
    $error("%m");
  end

  // CS STATE AT ENQUEUE
  // A read or fill enters its queue only while its CS is enabled and VALID, and is refused
  // only once its channel is free of a commit, since the commit may change both.
  wire [NUM_CS-1:0] usable = rg_cs_en & rg_cs_valid;
  wire rd_held = rg_hold[sp_rrq_cs[CS_IDX_W-1]];
  wire xp_held = rg_hold[xb_xrq_cs[CS_IDX_W-1]];

  a_cs_ok :
  assert property (ad_cs_ok == usable)
  else begin
    fail_count++;
    $error("%m");
  end
  a_cs_held :
  assert property (ad_cs_held == {{CS_PER_CH{rg_wr_hold[1]}}, {CS_PER_CH{rg_wr_hold[0]}}})
  else begin
    fail_count++;
    $error("%m");
  end
  a_rd_usable :
  assert property (ad_rrq_ready |-> usable[sp_rrq_cs])
  else begin
    fail_count++;
    $error("%m");
  end
  a_rd_refused :
  assert property (ad_rrq_refused == (sp_rrq_valid && !usable[sp_rrq_cs] && !rd_held))
  else begin
    fail_count++;
    $error("%m");
  end
  a_refused_not_taken :
  assert property (ad_rrq_refused |-> !ad_rrq_ready)
  else begin
    fail_count++;
    $error("%m");
  end
  a_fill_usable :
  assert property (ad_xrq_ready && !ad_xrq_drop |-> usable[xb_xrq_cs])
  else begin
    fail_count++;
    $error("%m");
  end
  a_fill_refused :
  assert property (xb_xrq_valid && !xb_xrq_prefetch |->
                   ad_xrq_drop == (!usable[xb_xrq_cs] && !xp_held))
  else begin
    fail_count++;
    $error("%m");
  end
  a_prefetch_dropped :
  assert property (xb_xrq_valid && xb_xrq_prefetch && !usable[xb_xrq_cs] |-> ad_xrq_drop)
  else begin
    fail_count++;
    $error("%m");
  end

  c_rd_refused :
  cover property (ad_rrq_refused);
  c_fill_refused :
  cover property (ad_xrq_drop && !xb_xrq_prefetch);
  c_held_unusable :
  cover property (sp_rrq_valid && rd_held && !usable[sp_rrq_cs]);

  // INVALIDATION ONLY WITH AN ACCEPTED WRITE CHUNK
  a_inv_with_write :
  assert property (ad_inv_valid == (sp_wrq_valid && ad_wrq_ready))
  else begin
    fail_count++;
    $error("%m");
  end
  a_inv_enqueued :
  assert property (ad_inv_valid |-> $onehot(enq_write_taken))
  else begin
    fail_count++;
    $error("%m");
  end
  a_inv_fields :
  assert property (ad_inv_valid |-> ad_inv_len == sp_wrq_len &&
                   (ad_inv_addr >> sp_wrq_wrap_lg) == (sp_wrq_addr >> sp_wrq_wrap_lg) &&
                   (ad_inv_addr & ((32'd1 << sp_wrq_wrap_lg) - 32'd1)) == 32'd0)
  else begin
    fail_count++;
    $error("%m");
  end

  // EACH REQUEST ENTERS ITS OWN CHANNEL ONCE, WITH ITS OWN FIELDS
  // A source hands over one request at a time and loses it exactly in the cycle its
  // entry is taken, so the order of each source is kept.
  wire [NUM_CH-1:0] take = ad_enq_valid & ch_enq_ready;
  wire rd_ch = sp_rrq_cs[CS_IDX_W-1];
  wire wr_ch = sp_wrq_cs[CS_IDX_W-1];
  wire xp_ch = xb_xrq_cs[CS_IDX_W-1];
  wire xp_taken = ad_xrq_ready && !ad_xrq_drop;
  wire [SRC_W-1:0] rd_src = ad_enq_src[rd_ch*SRC_W+:SRC_W];
  wire [SRC_W-1:0] xp_src = ad_enq_src[xp_ch*SRC_W+:SRC_W];

  a_rd_taken_once :
  assert property (ad_rrq_ready == (sp_rrq_valid && take[rd_ch] && !ad_enq_write[rd_ch] &&
                                    rd_src == SRC_SYS))
  else begin
    fail_count++;
    $error("%m");
  end
  a_rd_fields :
  assert property (ad_rrq_ready |-> ad_enq_tag[rd_ch*TAG_W+:TAG_W] == TAG_W'(sp_rrq_id) &&
                   ad_enq_len[rd_ch*LEN_W+:LEN_W] == sp_rrq_len && ad_enq_cs[rd_ch] == sp_rrq_cs[0])
  else begin
    fail_count++;
    $error("%m");
  end
  a_wr_taken_once :
  assert property (ad_wrq_ready == (sp_wrq_valid && take[wr_ch] && ad_enq_write[wr_ch]))
  else begin
    fail_count++;
    $error("%m");
  end
  a_wr_fields :
  assert property (ad_wrq_ready |-> ad_enq_tag[wr_ch*TAG_W+:TAG_W] == TAG_W'(sp_wrq_id) &&
                   ad_enq_len[wr_ch*LEN_W+:LEN_W] == sp_wrq_len && ad_enq_cs[wr_ch] == sp_wrq_cs[0])
  else begin
    fail_count++;
    $error("%m");
  end
  a_xip_taken_once :
  assert property (xp_taken == (xb_xrq_valid && take[xp_ch] && xp_src != SRC_SYS))
  else begin
    fail_count++;
    $error("%m");
  end
  a_xip_fields :
  assert property (xp_taken |-> ad_enq_tag[xp_ch*TAG_W+:TAG_W] == TAG_W'(xb_xrq_line) &&
                   xp_src == (xb_xrq_prefetch ? SRC_XIP_PF : SRC_XIP_FILL))
  else begin
    fail_count++;
    $error("%m");
  end
  a_taken_count :
  assert property ($countones(take) == int'(ad_rrq_ready) + int'(ad_wrq_ready) + int'(xp_taken))
  else begin
    fail_count++;
    $error("%m");
  end

  // PROGRESS
  // A waiting request is taken or refused by the third cycle in which its channel is ready
  // and not held, and at most two entries of other sources pass it. Prefetches take only idle
  // slots, so only fills are counted on the XIP side.
  wire [NUM_CH-1:0] open = ch_enq_ready & ~rg_hold;
  wire xp_counted = xb_xrq_valid && !xb_xrq_prefetch;
  int rd_open, wr_open, xp_open;
  int rd_pass, wr_pass, xp_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open <= 0;
      wr_open <= 0;
      xp_open <= 0;
      rd_pass <= 0;
      wr_pass <= 0;
      xp_pass <= 0;
    end else begin
      rd_open <= (sp_rrq_valid && !ad_rrq_ready && !ad_rrq_refused) ? rd_open + int'(open[rd_ch]) : 0;
      wr_open <= (sp_wrq_valid && !ad_wrq_ready) ? wr_open + int'(open[wr_ch]) : 0;
      xp_open <= (xp_counted && !ad_xrq_ready) ? xp_open + int'(open[xp_ch]) : 0;
      rd_pass <= (sp_rrq_valid && !ad_rrq_ready && !ad_rrq_refused) ? rd_pass + int'(take[rd_ch]) : 0;
      wr_pass <= (sp_wrq_valid && !ad_wrq_ready) ? wr_pass + int'(take[wr_ch]) : 0;
      xp_pass <= (xp_counted && !ad_xrq_ready) ? xp_pass + int'(take[xp_ch]) : 0;
    end
  end

  a_rd_progress :
  assert property (rd_open < 3 && rd_pass < 3)
  else begin
    fail_count++;
    $error("%m");
  end
  a_wr_progress :
  assert property (wr_open < 3 && wr_pass < 3)
  else begin
    fail_count++;
    $error("%m");
  end
  a_xip_progress :
  assert property (xp_open < 3 && xp_pass < 3)
  else begin
    fail_count++;
    $error("%m");
  end

  c_rd_passed_twice :
  cover property (rd_pass == 2);
  c_fill_passed_twice :
  cover property (xp_pass == 2);

  // PER CHANNEL
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_ch
      wire [SRC_W-1:0] src = ad_enq_src[ch*SRC_W+:SRC_W];

      a_one_enqueue :
      assert property ($onehot0({ad_acc_rd[ch], ad_acc_wr[ch], ad_acc_xip[ch]}))
      else begin
        fail_count++;
        $error("%m");
      end
      a_enqueue_is_valid :
      assert property ((ad_acc_rd[ch] || ad_acc_wr[ch] || ad_acc_xip[ch]) |->
                       ad_enq_valid[ch] && ch_enq_ready[ch])
      else begin
        fail_count++;
        $error("%m");
      end
      a_hold :
      assert property (rg_hold[ch] |-> !ad_enq_valid[ch])
      else begin
        fail_count++;
        $error("%m");
      end
      a_closed_prefetch :
      assert property (ad_enq_valid[ch] && src == SRC_XIP_PF |-> !pm_close)
      else begin
        fail_count++;
        $error("%m");
      end
      a_xip_shape :
      assert property (ad_enq_valid[ch] && src != SRC_SYS |->
                       ad_enq_len[ch*LEN_W+:LEN_W] == XIP_LEN &&
                       ad_enq_wrap_lg[ch*WRAP_LG_W+:WRAP_LG_W] == XIP_WRAP_LG)
      else begin
        fail_count++;
        $error("%m");
      end
    end
  endgenerate

endmodule

bind els_addr_dec els_addr_dec_chk u_chk (.*);
