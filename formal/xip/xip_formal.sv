// Formal harness of the XIP port and line buffer: free master, decoder and fill paths.
module els_xip_formal (
    clk,
    x_arid,
    x_araddr,
    x_arlen,
    x_arsize,
    x_arburst,
    x_arvalid,
    x_rready,
    pm_close,
    pf_depth,
    rg_xip_flush,
    ad_xl_hit,
    ad_xl_ok,
    ad_xl_cs,
    ad_xrq_ready,
    ad_xrq_drop,
    ad_inv_valid,
    ad_inv_addr,
    ad_inv_len,
    sc_free,
    rp_xw_valid,
    rp_xw_line,
    rp_xw_word,
    rp_xw_err
);

  `include "els_defs.vh"

  localparam integer ADDR_LO_W = 8;  // four lines of address space
  localparam integer READY_MAX = 2;  // cycles the decoder and the master may stall
  localparam integer STALL_MAX = 6;  // cycles the head read may wait on the XIP side alone
  localparam integer CNT_W = 6;

  input logic clk;
  input logic [XIP_ID_W-1:0] x_arid;
  input logic [ADDR_LO_W-1:0] x_araddr;
  input logic [3:0] x_arlen;
  input logic [AXI_SIZE_W-1:0] x_arsize;
  input logic [AXI_BURST_W-1:0] x_arburst;
  input logic x_arvalid;
  input logic x_rready;
  input logic pm_close;
  input logic [PF_DEPTH_W-1:0] pf_depth;
  input logic rg_xip_flush;
  input logic ad_xl_hit;
  input logic ad_xl_ok;
  input logic [CS_IDX_W-1:0] ad_xl_cs;
  input logic ad_xrq_ready;
  input logic ad_xrq_drop;
  input logic ad_inv_valid;
  input logic [ADDR_LO_W-1:0] ad_inv_addr;
  input logic [5:0] ad_inv_len;
  input logic [NUM_CH*QUEUE_CNT_W-1:0] sc_free;
  input logic [NUM_CH-1:0] rp_xw_valid;
  input logic [NUM_CH*XIP_LINE_W-1:0] rp_xw_line;
  input logic [NUM_CH*XIP_WORD_W-1:0] rp_xw_word;
  input logic [NUM_CH-1:0] rp_xw_err;

  // DESIGN
  logic rst_n;
  logic x_arready;
  logic [XIP_ID_W-1:0] x_rid;
  logic [AXI_DATA_W-1:0] x_rdata;
  logic [AXI_RESP_W-1:0] x_rresp;
  logic x_rlast;
  logic x_rvalid;
  logic xp_idle;
  logic [AXI_ADDR_W-1:0] xp_xl_addr;
  logic xb_xrq_valid;
  logic [CS_IDX_W-1:0] xb_xrq_cs;
  logic [AXI_ADDR_W-1:0] xb_xrq_addr;
  logic xb_xrq_prefetch;
  logic [XIP_LINE_W-1:0] xb_xrq_line;

  els_xip u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dft_cg_enable  (1'b0),
      .cfg_gate_hold  (8'd2),
      .x_arid         (x_arid),
      .x_araddr       ({23'd0, x_araddr}),
      .x_arlen        ({4'd0, x_arlen}),
      .x_arsize       (x_arsize),
      .x_arburst      (x_arburst),
      .x_arvalid      (x_arvalid),
      .x_arready      (x_arready),
      .x_rid          (x_rid),
      .x_rdata        (x_rdata),
      .x_rresp        (x_rresp),
      .x_rlast        (x_rlast),
      .x_rvalid       (x_rvalid),
      .x_rready       (x_rready),
      .pm_close       (pm_close),
      .xp_idle        (xp_idle),
      .pf_depth       (pf_depth),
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
      .ad_inv_addr    ({23'd0, ad_inv_addr}),
      .ad_inv_len     ({5'd0, ad_inv_len}),
      .sc_free        (sc_free),
      .rp_xw_valid    (rp_xw_valid),
      .rp_xw_line     (rp_xw_line),
      .rp_xw_word     (rp_xw_word),
      .rp_xw_data     ('0),
      .rp_xw_err      (rp_xw_err)
  );

  // RESET IN THE FIRST CYCLE ONLY
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;
  wire run = !init_q;

  // BUFFER STATE
  wire [1:0] line_state[XIP_LINES];
  wire [XIP_LINES-1:0] stale = u_dut.u_buf.line_stale_q;
  wire [XIP_LINES-1:0] reader = u_dut.u_buf.line_reader_q;
  wire [XIP_LINES-1:0] pin = u_dut.u_buf.line_pin_q;
  wire alloc_any = u_dut.u_buf.alloc_any;
  wire [XIP_LINE_W-1:0] victim = u_dut.u_buf.victim_idx;
  wire s1_bind = u_dut.u_buf.s1_bind;
  wire s1_rebind = u_dut.u_buf.s1_rebind;
  wire [XIP_LINE_W-1:0] bind_idx = u_dut.u_buf.s1_bind_idx;
  wire s2_release = u_dut.u_buf.s2_release;
  wire [XIP_LINE_W-1:0] s2_line = u_dut.u_buf.s2_line;
  for (genvar g = 0; g < XIP_LINES; g++) begin : g_state
    assign line_state[g] = u_dut.u_buf.line_state_q[g];
  end

  // MASTER REQUESTS
  // Eight-byte beats from word starts, INCR or WRAP, of 1 or 16 beats, four lines of
  // address space, no close and a prefetch depth of 0 or 1.
  always_comb begin
    assume (x_arsize == 3'd3);
    assume (x_araddr[2:0] == 3'd0);
    assume (x_arburst == BURST_INCR || x_arburst == BURST_WRAP);
    assume (x_arlen == 4'd0 || x_arlen == 4'd15);
    assume (!pm_close && pf_depth <= 2'd1);
  end

  // Flushes and error words mark lines stale as a write chunk does. The bounded check
  // leaves them out to reach the wrap revisit in time, and the covers keep them.
`ifndef XIP_COVER
  always_comb assume (!rg_xip_flush && rp_xw_err == 2'b00);
`endif

  // DECODER
  // A drop frees a prefetch or refuses a fill, and the decoder answers within READY_MAX cycles.
  wire xrq_fire = xb_xrq_valid && ad_xrq_ready;
  logic [CNT_W-1:0] xrq_wait_q;
  always_ff @(posedge clk) begin
    if (!run || !xb_xrq_valid || ad_xrq_ready) xrq_wait_q <= '0;
    else xrq_wait_q <= xrq_wait_q + 1'b1;
  end
  always_comb begin
    assume (!ad_xrq_drop || ad_xrq_ready);
    assume (!xb_xrq_valid || xrq_wait_q < READY_MAX || ad_xrq_ready);
  end

  // INVALIDATION CHUNKS STAY IN THEIR 512-BYTE BLOCK
  always_comb assume (!ad_inv_valid || 32'(ad_inv_addr) + 32'(ad_inv_len) < 512);

  // FILL PATHS
  // Words come only for a line whose fill the decoder took, once each, in any order and
  // on either channel, never for one line on both in the same cycle.
  logic [XIP_WORDS-1:0] owed_q[XIP_LINES];
  logic [XIP_LINES-1:0] owed_any;
  wire fill_taken = xrq_fire && !ad_xrq_drop;
  wire [XIP_LINE_W-1:0] w_line0 = rp_xw_line[0+:XIP_LINE_W];
  wire [XIP_LINE_W-1:0] w_line1 = rp_xw_line[XIP_LINE_W+:XIP_LINE_W];
  wire [XIP_WORD_W-1:0] w_word0 = rp_xw_word[0+:XIP_WORD_W];
  wire [XIP_WORD_W-1:0] w_word1 = rp_xw_word[XIP_WORD_W+:XIP_WORD_W];
  always_comb begin
    assume (!rp_xw_valid[0] || owed_q[w_line0][w_word0]);
    assume (!rp_xw_valid[1] || owed_q[w_line1][w_word1]);
    assume (rp_xw_valid != 2'b11 || w_line0 != w_line1);
    for (int k = 0; k < XIP_LINES; k++) owed_any[k] = owed_q[k] != '0;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < XIP_LINES; i++) begin
      if (!run) owed_q[i] <= '0;
      else if (fill_taken && xb_xrq_line == i) owed_q[i] <= '1;
      else begin
        if (rp_xw_valid[0] && w_line0 == i) owed_q[i][w_word0] <= 1'b0;
        if (rp_xw_valid[1] && w_line1 == i) owed_q[i][w_word1] <= 1'b0;
      end
    end
  end

  // MASTER TAKES R WITHIN READY_MAX CYCLES
  logic [CNT_W-1:0] r_wait_q;
  always_ff @(posedge clk) begin
    if (!run || !x_rvalid || x_rready) r_wait_q <= '0;
    else r_wait_q <= r_wait_q + 1'b1;
  end
  always_comb assume (!x_rvalid || r_wait_q < READY_MAX || x_rready);

  // The prefetch depth is set before traffic and kept
  logic [PF_DEPTH_W-1:0] pf_depth_q;
  always_ff @(posedge clk) pf_depth_q <= pf_depth;
  always_comb assume (init_q || pf_depth == pf_depth_q);

  // READS IN AR ORDER
  wire ar_fire = x_arvalid && x_arready;
  wire r_fire = x_rvalid && x_rready;
  wire env_owes = owed_any != '0 || xb_xrq_valid || (x_rvalid && !x_rready);
  logic [XIP_ID_W-1:0] ord_id_q[4];
  logic [3:0] ord_len_q[4];
  logic [1:0] ord_wr_q;
  logic [1:0] ord_rd_q;
  logic [2:0] ord_cnt_q;
  logic [3:0] beat_q;
  logic [CNT_W-1:0] stall_q;

  always_ff @(posedge clk) begin
    if (!run) begin
      ord_wr_q  <= '0;
      ord_rd_q  <= '0;
      ord_cnt_q <= '0;
      beat_q    <= '0;
      stall_q   <= '0;
    end else begin
      if (ar_fire) begin
        ord_id_q[ord_wr_q] <= x_arid;
        ord_len_q[ord_wr_q] <= x_arlen;
        ord_wr_q <= ord_wr_q + 1'b1;
      end
      if (r_fire) begin
        beat_q <= x_rlast ? '0 : beat_q + 1'b1;
        if (x_rlast) ord_rd_q <= ord_rd_q + 1'b1;
      end
      ord_cnt_q <= ord_cnt_q + 3'(ar_fire) - 3'(r_fire && x_rlast);
      stall_q   <= (r_fire || ord_cnt_q == 0 || env_owes) ? '0 : stall_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (run) begin
      assert (!x_rvalid || ord_cnt_q != 0);
      assert (!x_rvalid || x_rid == ord_id_q[ord_rd_q]);
      assert (!x_rvalid || x_rlast == (beat_q == ord_len_q[ord_rd_q]));
      assert (ord_cnt_q == u_dut.u_port.xp_out_cnt_q);
    end
  end

  // PROGRESS
  // The head read gets a beat within STALL_MAX cycles of the last one, or of its AR, not
  // counting cycles in which a fill word, the decoder or the master is awaited.
  always_ff @(posedge clk) begin
    if (run) assert (stall_q < STALL_MAX);
  end

  // LINE OWNERSHIP
  // A line is taken only from the free or idle valid lines, a line owed fill words
  // stays in its fill state, and a bound or pinned line is never free.
  always_ff @(posedge clk) begin
    if (run) begin
      assert (!alloc_any || line_state[victim] == 2'd0 ||
              (line_state[victim] == 2'd3 && !reader[victim] && !pin[victim] && !stale[victim]));
    end
  end
  for (genvar g = 0; g < XIP_LINES; g++) begin : g_own
    always_ff @(posedge clk) begin
      if (run) begin
        assert (owed_q[g] == '0 || line_state[g] == 2'd2);
        assert (line_state[g] != 2'd0 || (!reader[g] && !pin[g]));
      end
    end
  end

  // ONE READER PER LINE SEGMENT
  // A segment binds a line nobody reads and releases the line it bound, so no segment
  // is lost or read twice.
  always_ff @(posedge clk) begin
    if (run) begin
      assert (!(s1_bind && !s1_rebind) || !reader[bind_idx] || (s2_release && s2_line == bind_idx));
      assert (!s2_release || reader[s2_line]);
      assert (!(s1_bind && !s1_rebind && !u_dut.u_buf.s1_alloc) || !stale[bind_idx]);
    end
  end

  // WRAP REVISIT
  // A wrap that leaves its first line and comes back reads the same line entry and the
  // same fill, whether a write made it stale in between or not.
  logic [3:0] gen_q[XIP_LINES];
  always_ff @(posedge clk) begin
    for (int i = 0; i < XIP_LINES; i++) begin
      if (!run) gen_q[i] <= '0;
      else if (alloc_any && victim == i) gen_q[i] <= gen_q[i] + 1'b1;
    end
  end

  wire bt_fire = u_dut.xp_bt_valid && u_dut.xb_bt_ready;
  wire [AXI_ADDR_W-XIP_LINE_LG-1:0] bt_tag = u_dut.xp_bt_addr[AXI_ADDR_W-1:XIP_LINE_LG];
  logic first_seen_q;
  logic [AXI_ADDR_W-XIP_LINE_LG-1:0] first_tag_q;
  logic [XIP_LINE_W-1:0] first_idx_q;
  logic [3:0] first_gen_q;
  always_ff @(posedge clk) begin
    if (!run) begin
      first_seen_q <= 1'b0;
      first_tag_q  <= '0;
      first_idx_q  <= '0;
      first_gen_q  <= '0;
    end else if (bt_fire && u_dut.xp_bt_last) begin
      first_seen_q <= 1'b0;
    end else if (s1_bind && !first_seen_q) begin
      first_seen_q <= 1'b1;
      first_tag_q  <= bt_tag;
      first_idx_q  <= bind_idx;
      first_gen_q  <= alloc_any && victim == bind_idx ? gen_q[bind_idx] + 1'b1 : gen_q[bind_idx];
    end
  end

  wire revisit = s1_bind && first_seen_q && bt_tag == first_tag_q;
  always_ff @(posedge clk) begin
    if (run) begin
      assert (!revisit || (s1_rebind && bind_idx == first_idx_q && gen_q[first_idx_q] == first_gen_q));
      assert (!(s1_bind && s1_rebind) || revisit);
    end
  end

`ifdef XIP_COVER
  // REACHABILITY
  // The wrap revisit needs the longest trace, so that cover runs on 16-beat wraps alone.
`ifdef XIP_COVER_WRAP
  always_comb assume (x_arburst == BURST_WRAP && x_arlen == 4'd15 && pf_depth == 2'd0);
  always_ff @(posedge clk) begin
    if (run) cover (revisit && stale[first_idx_q]);
  end
`else
  always_ff @(posedge clk) begin
    if (run) begin
      cover (ord_cnt_q == 3'd4);
      cover (|(stale & reader));
      cover (|(stale & owed_any));
      cover (rg_xip_flush && |reader);
      cover (xrq_fire && ad_xrq_drop);
      cover (r_fire && x_rlast && x_rresp == RESP_SLVERR);
      cover (u_dut.u_buf.la_alloc && xrq_fire);
    end
  end
`endif
`endif

endmodule
