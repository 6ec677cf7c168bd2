// Formal harness of the system port: free master, decoder, buffers and channels with bounded stalls, every CS usable.
module els_sys_port_formal (
    clk,
    s_awid,
    s_awaddr,
    s_awlen,
    s_awburst,
    s_awvalid,
    s_wvalid,
    s_bready,
    s_arid,
    s_araddr,
    s_arlen,
    s_arburst,
    s_arvalid,
    s_rready,
    pm_close,
    ad_rrq_ready,
    ad_wrq_ready,
    wb_ready,
    rb_go
);

  `include "els_defs.vh"

  localparam integer ADDR_LO_W = 16;  // [15:14] lookup answer, [12] channel, [11:0] page offset
  localparam integer SER_W = 4;
  localparam integer OUT = 8;

  input logic clk;
  input logic s_awid;
  input logic [ADDR_LO_W-1:0] s_awaddr;
  input logic [1:0] s_awlen;
  input logic [AXI_BURST_W-1:0] s_awburst;
  input logic s_awvalid;
  input logic s_wvalid;
  input logic s_bready;
  input logic s_arid;
  input logic [ADDR_LO_W-1:0] s_araddr;
  input logic [1:0] s_arlen;
  input logic [AXI_BURST_W-1:0] s_arburst;
  input logic s_arvalid;
  input logic s_rready;
  input logic pm_close;
  input logic ad_rrq_ready;
  input logic ad_wrq_ready;
  input logic [NUM_CH-1:0] wb_ready;
  input logic [NUM_CH-1:0] rb_go;

  // DESIGN
  logic rst_n;
  logic s_wlast;
  logic s_awready, s_wready, s_bvalid, s_arready, s_rvalid, s_rlast, sp_idle;
  logic [NUM_CH-1:0] sp_wr_open;
  logic [SYS_ID_W-1:0] s_bid, s_rid;
  logic [AXI_RESP_W-1:0] s_bresp, s_rresp;
  logic [AXI_DATA_W-1:0] s_rdata;
  logic [AXI_ADDR_W-1:0] sp_arl_addr, sp_awl_addr;
  logic sp_rrq_valid, sp_wrq_valid;
  logic [CS_IDX_W-1:0] sp_rrq_cs, sp_wrq_cs;
  logic [AXI_ADDR_W-1:0] sp_rrq_addr, sp_wrq_addr;
  logic [LEN_W-1:0] sp_rrq_len, sp_wrq_len;
  logic [WRAP_LG_W-1:0] sp_rrq_wrap_lg, sp_wrq_wrap_lg;
  logic [SYS_ID_W-1:0] sp_rrq_id, sp_wrq_id;
  logic [NUM_CH-1:0] sp_wb_push;
  logic [AXI_DATA_W-1:0] sp_wb_data;
  logic [AXI_STRB_W-1:0] sp_wb_strb;
  logic [NUM_CH-1:0] rb_valid;
  logic [NUM_CH*AXI_DATA_W-1:0] rb_data;
  logic [NUM_CH-1:0] sp_rb_pop;

  // The lookup answers from the address alone: [15:14] 3 is DECERR, 2 is SLVERR.
  function automatic logic [AXI_RESP_W-1:0] resp_of(input logic [AXI_ADDR_W-1:0] a);
    resp_of = a[15:14] == 2'd3 ? RESP_DECERR : a[15:14] == 2'd2 ? RESP_SLVERR : RESP_OKAY;
  endfunction

  els_sys_port u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_awid        ({2'd0, s_awid}),
      .s_awaddr      ({16'd0, s_awaddr}),
      .s_awlen       ({6'd0, s_awlen}),
      .s_awsize      (3'd3),
      .s_awburst     (s_awburst),
      .s_awvalid     (s_awvalid),
      .s_awready     (s_awready),
      .s_wdata       ('0),
      .s_wstrb       (8'hff),
      .s_wlast       (s_wlast),
      .s_wvalid      (s_wvalid),
      .s_wready      (s_wready),
      .s_bid         (s_bid),
      .s_bresp       (s_bresp),
      .s_bvalid      (s_bvalid),
      .s_bready      (s_bready),
      .s_arid        ({2'd0, s_arid}),
      .s_araddr      ({16'd0, s_araddr}),
      .s_arlen       ({6'd0, s_arlen}),
      .s_arsize      (3'd3),
      .s_arburst     (s_arburst),
      .s_arvalid     (s_arvalid),
      .s_arready     (s_arready),
      .s_rid         (s_rid),
      .s_rdata       (s_rdata),
      .s_rresp       (s_rresp),
      .s_rlast       (s_rlast),
      .s_rvalid      (s_rvalid),
      .s_rready      (s_rready),
      .pm_close      (pm_close),
      .sp_idle       (sp_idle),
      .sp_arl_addr   (sp_arl_addr),
      .ad_arl_hit    (sp_arl_addr[15:14] != 2'd3),
      .ad_arl_ok     (sp_arl_addr[15:14] == 2'd0 || sp_arl_addr[15:14] == 2'd1),
      .ad_arl_cs     ({sp_arl_addr[12], 1'b0}),
      .sp_awl_addr   (sp_awl_addr),
      .ad_awl_hit    (sp_awl_addr[15:14] != 2'd3),
      .ad_awl_ok     (sp_awl_addr[15:14] == 2'd0 || sp_awl_addr[15:14] == 2'd1),
      .ad_awl_cs     ({sp_awl_addr[12], 1'b0}),
      .sp_rrq_valid  (sp_rrq_valid),
      .ad_rrq_ready  (ad_rrq_ready),
      .ad_rrq_refused(1'b0),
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
      .ad_cs_ok      ({NUM_CS{1'b1}}),
      .ad_cs_held    ({NUM_CS{1'b0}}),
      .sp_wr_open    (sp_wr_open),
      .sp_wb_push    (sp_wb_push),
      .sp_wb_data    (sp_wb_data),
      .sp_wb_strb    (sp_wb_strb),
      .wb_ready      (wb_ready),
      .rb_valid      (rb_valid),
      .rb_data       (rb_data),
      .rb_err        (2'b00),
      .sp_rb_pop     (sp_rb_pop)
  );

  // RESET IN THE FIRST CYCLE ONLY
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;
  wire run = !init_q;

  // MASTER
  // Eight-byte beats from word starts, INCR of 1 to 4 beats inside a 4 KB page or WRAP
  // of 2 or 4 beats, and every handshake held until taken.
  always_comb begin
    assume (s_arburst == BURST_INCR || (s_arburst == BURST_WRAP && s_arlen[0]));
    assume (s_awburst == BURST_INCR || (s_awburst == BURST_WRAP && s_awlen[0]));
    assume (s_araddr[13] == 1'b0 && s_araddr[11:0] == {4'd0, s_araddr[7:3], 3'd0});
    assume (s_awaddr[13] == 1'b0 && s_awaddr[11:0] == {3'd0, {4{s_awaddr[8]}}, s_awaddr[4:3], 3'd0});
  end

  logic ar_wait_q, aw_wait_q;
  logic [ADDR_LO_W+4-1:0] ar_pl_q, aw_pl_q;
  wire [ADDR_LO_W+4-1:0] ar_pl = {s_arid, s_araddr, s_arlen, s_arburst[1]};
  wire [ADDR_LO_W+4-1:0] aw_pl = {s_awid, s_awaddr, s_awlen, s_awburst[1]};
  always_ff @(posedge clk) begin
    ar_wait_q <= run && s_arvalid && !s_arready;
    aw_wait_q <= run && s_awvalid && !s_awready;
    ar_pl_q   <= ar_pl;
    aw_pl_q   <= aw_pl;
  end
  always_comb begin
    assume (!ar_wait_q || (s_arvalid && ar_pl == ar_pl_q));
    assume (!aw_wait_q || (s_awvalid && aw_pl == aw_pl_q));
  end

  // W BEATS IN AW ORDER, ONLY FOR ACCEPTED WRITES, HELD UNTIL TAKEN
  logic [1:0] w_len_q[OUT];
  logic [2:0] w_wr_q, w_rd_q;
  logic [3:0] w_cnt_q;  // accepted writes still owed W data
  logic [1:0] w_beat_q;
  logic w_wait_q;
  assign s_wlast = w_beat_q == w_len_q[w_rd_q];
  always_ff @(posedge clk) w_wait_q <= run && s_wvalid && !s_wready;
  always_comb begin
    assume (!s_wvalid || w_cnt_q != 0);
    assume (!w_wait_q || s_wvalid);
  end

  // HANDSHAKES
  wire ar_hs = s_arvalid && s_arready;
  wire aw_hs = s_awvalid && s_awready;
  wire w_hs = s_wvalid && s_wready;
  wire r_hs = s_rvalid && s_rready;
  wire b_hs = s_bvalid && s_bready;
  wire rrq_hs = sp_rrq_valid && ad_rrq_ready;
  wire wrq_hs = sp_wrq_valid && ad_wrq_ready;

  // READS
  // Each accepted read gets a serial number. A read that reaches a channel is queued there
  // and its words carry the serial and the word index.
  logic [SER_W-1:0] ar_ser_q;
  logic [SER_W-1:0] rd_ser_q[2][OUT];  // per ID, in AR order
  logic [1:0] rd_len_q[2][OUT];
  logic [AXI_RESP_W-1:0] rd_resp_q[2][OUT];
  logic [2:0] rd_head_q[2];
  logic [3:0] rd_cnt_q[2];
  logic [SER_W-1:0] fwd_ser_q[OUT];  // reads for the channels, in AR order
  logic [2:0] fwd_wr_q, fwd_rd_q;
  logic [SER_W-1:0] ch_ser_q[2][OUT];  // reads queued in each channel
  logic [1:0] ch_len_q[2][OUT];
  logic [2:0] ch_wr_q[2], ch_rd_q[2];
  logic [3:0] ch_cnt_q[2];
  logic [1:0] ch_word_q[2];
  logic [1:0] beat_q;
  wire [AXI_RESP_W-1:0] ar_resp = resp_of({16'd0, s_araddr});
  wire [2:0] ar_slot = rd_head_q[s_arid] + 3'(rd_cnt_q[s_arid]);
  wire r_id = s_rid[0];
  wire [2:0] r_slot = rd_head_q[r_id];
  wire rrq_ch = sp_rrq_cs[1];

  for (genvar c = 0; c < 2; c++) begin : g_rb
    wire [2:0] slot = ch_rd_q[c];
    assign rb_valid[c] = ch_cnt_q[c] != 0 && rb_go[c];
    assign rb_data[c*AXI_DATA_W+:AXI_DATA_W] = {58'd0, ch_ser_q[c][slot], ch_word_q[c]};
  end

  always_ff @(posedge clk) begin
    if (!run) begin
      ar_ser_q <= '0;
      fwd_wr_q <= '0;
      fwd_rd_q <= '0;
      beat_q   <= '0;
      for (int k = 0; k < 2; k++) begin
        rd_head_q[k] <= '0;
        rd_cnt_q[k]  <= '0;
        ch_wr_q[k]   <= '0;
        ch_rd_q[k]   <= '0;
        ch_cnt_q[k]  <= '0;
        ch_word_q[k] <= '0;
      end
    end else begin
      if (ar_hs) begin
        ar_ser_q <= ar_ser_q + 1'b1;
        rd_ser_q[s_arid][ar_slot] <= ar_ser_q;
        rd_len_q[s_arid][ar_slot] <= s_arlen;
        rd_resp_q[s_arid][ar_slot] <= ar_resp;
        if (ar_resp == RESP_OKAY) begin
          fwd_ser_q[fwd_wr_q] <= ar_ser_q;
          fwd_wr_q <= fwd_wr_q + 1'b1;
        end
      end
      if (rrq_hs) begin
        fwd_rd_q <= fwd_rd_q + 1'b1;
        ch_ser_q[rrq_ch][ch_wr_q[rrq_ch]] <= fwd_ser_q[fwd_rd_q];
        ch_len_q[rrq_ch][ch_wr_q[rrq_ch]] <= 2'(sp_rrq_len >> 3);
        ch_wr_q[rrq_ch] <= ch_wr_q[rrq_ch] + 1'b1;
      end
      for (int k = 0; k < 2; k++) begin
        if (sp_rb_pop[k]) begin
          ch_word_q[k] <= ch_word_q[k] == ch_len_q[k][ch_rd_q[k]] ? 2'd0 : ch_word_q[k] + 1'b1;
          if (ch_word_q[k] == ch_len_q[k][ch_rd_q[k]]) ch_rd_q[k] <= ch_rd_q[k] + 1'b1;
        end
        ch_cnt_q[k] <= ch_cnt_q[k] + 4'(rrq_hs && rrq_ch == k) -
            4'(sp_rb_pop[k] && ch_word_q[k] == ch_len_q[k][ch_rd_q[k]]);
        rd_cnt_q[k] <= rd_cnt_q[k] + 4'(ar_hs && s_arid == k) - 4'(r_hs && s_rlast && r_id == k);
        if (r_hs && s_rlast && r_id == k) rd_head_q[k] <= rd_head_q[k] + 1'b1;
      end
      if (r_hs) beat_q <= s_rlast ? 2'd0 : beat_q + 1'b1;
    end
  end

  // R IN ORDER PER ID
  // Every beat belongs to the oldest open read of its ID: a read served by a channel
  // carries that read's words in order, and a read answered locally its error response.
  wire [SER_W-1:0] want_ser = rd_ser_q[r_id][r_slot];
  wire [AXI_RESP_W-1:0] want_resp = rd_resp_q[r_id][r_slot];
  always_ff @(posedge clk) begin
    if (run && s_rvalid) begin
      assert (s_rid[2:1] == 2'd0 && rd_cnt_q[r_id] != 0);
      assert (s_rresp == want_resp);
      assert (want_resp != RESP_OKAY || s_rdata[5:0] == {want_ser, beat_q});
      assert (s_rlast == (beat_q == rd_len_q[r_id][r_slot]));
    end
  end

  // WRITES
  // Writes without a lookup error are expected as chunks in AW order, one per 512-byte
  // block they touch. B follows AW order over all IDs.
  logic [SER_W-1:0] aw_ser_q;
  logic wr_id_q[OUT];
  logic [AXI_RESP_W-1:0] wr_resp_q[OUT];
  logic [OUT-1:0] wr_done_q;
  logic [2:0] wr_head_q;
  logic [3:0] wr_cnt_q;
  logic [2:0] ck_ser_q[OUT];
  logic [11:0] ck_start_q[OUT];
  logic [11:0] ck_end_q[OUT];
  logic [OUT-1:0] ck_wrap_q;
  logic [OUT-1:0] ck_ch_q;
  logic [1:0] ck_len_q[OUT];
  logic [2:0] ck_wr_q, ck_rd_q;
  logic [3:0] ck_cnt_q;
  logic ck_next_q;  // the head write already gave its first chunk
  wire [11:0] aw_end = s_awaddr[11:0] + {s_awlen, 3'b111};
  wire [AXI_RESP_W-1:0] aw_resp = resp_of({16'd0, s_awaddr});
  wire [11:0] ck_start = ck_next_q ? {ck_end_q[ck_rd_q][11:9], 9'd0} : ck_start_q[ck_rd_q];
  wire ck_last = ck_wrap_q[ck_rd_q] || ck_start[11:9] == ck_end_q[ck_rd_q][11:9];
  wire [11:0] ck_stop = ck_last ? ck_end_q[ck_rd_q] : {ck_start[11:9], 9'h1ff};
  wire [2:0] wr_slot = wr_head_q + 3'(wr_cnt_q);

  // Words pushed into each write buffer, and words claimed by the chunks that entered
  logic [7:0] wb_pushed_q[2];
  logic [7:0] wb_claimed_q[2];
  logic [7:0] wb_owed_q[2];
  wire [7:0] ck_words = ck_wrap_q[ck_rd_q] ? 8'(ck_len_q[ck_rd_q]) + 8'd1 :
      8'((ck_stop - ck_start) >> 3) + 8'd1;

  always_ff @(posedge clk) begin
    if (!run) begin
      aw_ser_q  <= '0;
      wr_done_q <= '0;
      wr_head_q <= '0;
      wr_cnt_q  <= '0;
      ck_wr_q   <= '0;
      ck_rd_q   <= '0;
      ck_cnt_q  <= '0;
      ck_next_q <= 1'b0;
      for (int k = 0; k < 2; k++) begin
        wb_pushed_q[k] <= '0;
        wb_claimed_q[k] <= '0;
        wb_owed_q[k] <= '0;
      end
    end else begin
      if (aw_hs) begin
        aw_ser_q <= aw_ser_q + 1'b1;
        wr_id_q[wr_slot] <= s_awid;
        wr_resp_q[wr_slot] <= aw_resp;
        wr_done_q[wr_slot] <= aw_resp != RESP_OKAY;
        if (aw_resp == RESP_OKAY) begin
          ck_ser_q[ck_wr_q] <= wr_slot;
          ck_start_q[ck_wr_q] <= s_awaddr[11:0];
          ck_end_q[ck_wr_q] <= s_awburst == BURST_WRAP ? s_awaddr[11:0] | {s_awlen, 3'b111} : aw_end;
          ck_wrap_q[ck_wr_q] <= s_awburst == BURST_WRAP;
          ck_ch_q[ck_wr_q] <= s_awaddr[12];
          ck_len_q[ck_wr_q] <= s_awlen;
          ck_wr_q <= ck_wr_q + 1'b1;
        end
      end
      if (wrq_hs) begin
        ck_next_q <= !ck_last;
        if (ck_last) begin
          ck_rd_q <= ck_rd_q + 1'b1;
          wr_done_q[ck_ser_q[ck_rd_q]] <= 1'b1;
        end
      end
      ck_cnt_q <= ck_cnt_q + 4'(aw_hs && aw_resp == RESP_OKAY) - 4'(wrq_hs && ck_last);
      wr_cnt_q <= wr_cnt_q + 4'(aw_hs) - 4'(b_hs);
      if (b_hs) wr_head_q <= wr_head_q + 1'b1;
      for (int k = 0; k < 2; k++) begin
        wb_pushed_q[k] <= wb_pushed_q[k] + 8'(sp_wb_push[k]);
        wb_claimed_q[k] <= wb_claimed_q[k] + (wrq_hs && sp_wrq_cs[1] == k ? ck_words : 8'd0);
        wb_owed_q[k] <= wb_owed_q[k] +
            (aw_hs && aw_resp == RESP_OKAY && s_awaddr[12] == k ? 8'(s_awlen) + 8'd1 : 8'd0);
      end
    end
  end

  // CHUNKS NEITHER LOST NOR DUPLICATED
  // Each chunk is the next expected one of the oldest write still owing chunks, and all
  // of its words are already in its channel's buffer. No word is pushed that no write owes.
  always_ff @(posedge clk) begin
    if (run) begin
      if (sp_wrq_valid) begin
        assert (ck_cnt_q != 0);
        assert (sp_wrq_addr[11:0] == ck_start && sp_wrq_cs[1] == ck_ch_q[ck_rd_q]);
        assert (sp_wrq_id == {2'd0, wr_id_q[ck_ser_q[ck_rd_q]]});
        assert (sp_wrq_len == (ck_wrap_q[ck_rd_q] ? {6'd0, ck_len_q[ck_rd_q], 3'b111} :
                               11'(ck_stop - ck_start)));
        assert (wb_pushed_q[sp_wrq_cs[1]] - wb_claimed_q[sp_wrq_cs[1]] >= ck_words);
      end
      assert (wb_pushed_q[0] <= wb_owed_q[0] && wb_pushed_q[1] <= wb_owed_q[1]);
    end
  end

  // STARTED CHUNKS SHOW UNTIL QUEUED
  // A chunk waiting for the decoder, or words in a buffer that no queued chunk claimed, keep
  // sp_wr_open of their channel up. With nothing owed, no word buffered and no chunk waiting,
  // it is down.
  always_ff @(posedge clk) begin
    if (run) begin
      if (sp_wrq_valid) assert (sp_wr_open[sp_wrq_cs[1]]);
      for (int k = 0; k < 2; k++) begin
        if (wb_pushed_q[k] != wb_claimed_q[k]) assert (sp_wr_open[k]);
      end
      if (w_cnt_q == 0 && ck_cnt_q == 0) assert (sp_wr_open == '0);
    end
  end

  // B ONLY AFTER THE LAST CHUNK, IN AW ORDER
  always_ff @(posedge clk) begin
    if (run && s_bvalid) begin
      assert (wr_cnt_q != 0);
      assert (s_bid == {2'd0, wr_id_q[wr_head_q]} && s_bresp == wr_resp_q[wr_head_q]);
      assert (wr_done_q[wr_head_q]);
    end
  end

  // CLOSE RULE
  // AW closes at once. AR stays open while any accepted write is owed W data, and closes
  // once none is.
  logic [3:0] rd_out_q;
  always_ff @(posedge clk) begin
    if (!run) begin
      w_wr_q   <= '0;
      w_rd_q   <= '0;
      w_cnt_q  <= '0;
      w_beat_q <= '0;
      rd_out_q <= '0;
    end else begin
      if (aw_hs) begin
        w_len_q[w_wr_q] <= s_awlen;
        w_wr_q <= w_wr_q + 1'b1;
      end
      if (w_hs) begin
        w_beat_q <= s_wlast ? 2'd0 : w_beat_q + 1'b1;
        if (s_wlast) w_rd_q <= w_rd_q + 1'b1;
      end
      w_cnt_q  <= w_cnt_q + 4'(aw_hs) - 4'(w_hs && s_wlast);
      rd_out_q <= rd_out_q + 4'(ar_hs) - 4'(r_hs && s_rlast);
    end
  end
  always_ff @(posedge clk) begin
    if (run) begin
      assert (!(pm_close && s_awready));
      assert (!(pm_close && s_arready && w_cnt_q == 0));
      assert (!(pm_close && w_cnt_q != 0 && rd_out_q < 8 && u_dut.sp_ar_in_ready) || s_arready);
    end
  end

`ifdef SYS_COVER
  // REACHABILITY
  always_ff @(posedge clk) begin
    if (run) begin
      cover (rd_out_q == 4'd8);
      cover (wr_cnt_q == 4'd8);
      cover (wrq_hs && !ck_last);
      cover (r_hs && s_rresp != RESP_OKAY && rd_cnt_q[r_id] == 4'd2);
      cover (pm_close && s_arready);
      cover (sp_wr_open == 2'b11 && !sp_wrq_valid);
    end
  end
`endif

endmodule
