// Assertions for the system AXI4 port.
// Assertions sample the asynchronous reset on the clock, which is intended here
/* verilator lint_off SYNCASYNCNET */
module els_sys_port_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] s_awid,
    input logic [31:0] s_awaddr,
    input logic [ 7:0] s_awlen,
    input logic [ 2:0] s_awsize,
    input logic [ 1:0] s_awburst,
    input logic        s_awvalid,
    input logic        s_awready,
    input logic [63:0] s_wdata,
    input logic [ 7:0] s_wstrb,
    input logic        s_wlast,
    input logic        s_wvalid,
    input logic        s_wready,
    input logic [ 2:0] s_bid,
    input logic [ 1:0] s_bresp,
    input logic        s_bvalid,
    input logic        s_bready,
    input logic [ 2:0] s_arid,
    input logic [31:0] s_araddr,
    input logic [ 7:0] s_arlen,
    input logic [ 2:0] s_arsize,
    input logic [ 1:0] s_arburst,
    input logic        s_arvalid,
    input logic        s_arready,
    input logic [ 2:0] s_rid,
    input logic [63:0] s_rdata,
    input logic [ 1:0] s_rresp,
    input logic        s_rlast,
    input logic        s_rvalid,
    input logic        s_rready,
    input logic        pm_close,
    input logic        sp_idle,
    input logic        sp_rrq_valid,
    input logic        ad_rrq_ready,
    input logic        ad_rrq_refused,
    input logic [ 1:0] sp_rrq_cs,
    input logic [31:0] sp_rrq_addr,
    input logic [10:0] sp_rrq_len,
    input logic [ 2:0] sp_rrq_wrap_lg,
    input logic [ 2:0] sp_rrq_id,
    input logic        sp_wrq_valid,
    input logic        ad_wrq_ready,
    input logic [ 1:0] sp_wrq_cs,
    input logic [31:0] sp_wrq_addr,
    input logic [10:0] sp_wrq_len,
    input logic [ 2:0] sp_wrq_wrap_lg,
    input logic [ 2:0] sp_wrq_id,
    input logic        sp_chunk_skipped,
    input logic [ 3:0] ad_cs_held,
    input logic [ 1:0] sp_chunk_start,
    input logic [ 1:0] sp_wr_open,
    input logic [ 1:0] sp_wb_push,
    input logic [ 1:0] wb_ready,
    input logic [ 1:0] rb_valid,
    input logic [ 1:0] sp_rb_pop,
    input logic        sp_ar_in_ready,
    input logic        sp_ar_s2_valid_q,
    input logic        sp_ar_s2_fire,
    input logic        sp_ar_s2_clear,
    input logic        sp_ar_s2_err,
    input logic [ 2:0] sp_ar_s2_id_q,
    input logic [ 1:0] sp_ar_s2_resp_q,
    input logic [ 1:0] sp_rd_path_q    [8],
    input logic        sp_aw_s2_valid_q,
    input logic        sp_aw_s2_fire,
    input logic        sp_aw_s2_clear,
    input logic        sp_aw_s2_drop,
    input logic [ 1:0] sp_wr_path_q    [8],
    input logic [ 2:0] sp_aw_s2_id_q,
    input logic [ 1:0] sp_aw_s2_resp_q,
    input logic        sp_aw_s2_wrap_q,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] sp_aw_s2_raddr_q,     // 512-byte block bits only
    input logic [11:0] sp_aw_s2_rend_q       // 512-byte block bits only
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Failures are counted as well as reported, so the testbench can fail on them
  int fail_count;
  initial fail_count = 0;

  // HANDSHAKE HOLD
  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_hold :
  assert property (p_hold(s_awvalid, s_awready, {s_awid, s_awaddr, s_awlen, s_awsize, s_awburst}))
  else begin
    fail_count++;
    $error("%m");
  end
  a_w_hold :
  assert property (p_hold(s_wvalid, s_wready, {s_wdata, s_wstrb, s_wlast}))
  else begin
    fail_count++;
    $error("%m");
  end
  a_b_hold :
  assert property (p_hold(s_bvalid, s_bready, {s_bid, s_bresp}))
  else begin
    fail_count++;
    $error("%m");
  end
  a_ar_hold :
  assert property (p_hold(s_arvalid, s_arready, {s_arid, s_araddr, s_arlen, s_arsize, s_arburst}))
  else begin
    fail_count++;
    $error("%m");
  end
  a_r_hold :
  assert property (p_hold(s_rvalid, s_rready, {s_rid, s_rdata, s_rresp, s_rlast}))
  else begin
    fail_count++;
    $error("%m");
  end
  // A refused read leaves the request port without a handshake
  a_rrq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_rrq_valid && !ad_rrq_ready && !ad_rrq_refused |=> sp_rrq_valid &&
      $stable(
      {sp_rrq_cs, sp_rrq_addr, sp_rrq_len, sp_rrq_wrap_lg, sp_rrq_id}
  ))
  else begin
    fail_count++;
    $error("%m");
  end
  a_wrq_hold :
  assert property (p_hold(
      sp_wrq_valid, ad_wrq_ready, {sp_wrq_cs, sp_wrq_addr, sp_wrq_len, sp_wrq_wrap_lg, sp_wrq_id}
  ))
  else begin
    fail_count++;
    $error("%m");
  end

  // READY DURING RESET AND CLOSE
  // A start from random register values may hold the reset net low with no falling
  // edge, so the flops clear only at the first clock edge; that edge is not judged.
  logic chk_started_q = 1'b0;
  always @(posedge clk) chk_started_q <= 1'b1;
  a_reset_closed :
  assert property (@(posedge clk) chk_started_q && !rst_n |-> !s_awready && !s_arready)
  else begin
    fail_count++;
    $error("%m");
  end
  a_close_aw :
  assert property (@(posedge clk) disable iff (!rst_n) pm_close |-> !s_awready)
  else begin
    fail_count++;
    $error("%m");
  end

  // BUFFER PORTS
  a_wb_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sp_wb_push))
  else begin
    fail_count++;
    $error("%m");
  end
  a_wb_full :
  assert property (@(posedge clk) disable iff (!rst_n) (sp_wb_push & ~wb_ready) == 2'b00)
  else begin
    fail_count++;
    $error("%m");
  end
  a_rb_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (sp_rb_pop & ~rb_valid) == 2'b00)
  else begin
    fail_count++;
    $error("%m");
  end

  // OUTSTANDING TRANSACTIONS
  wire ar_hs = s_arvalid && s_arready;
  wire aw_hs = s_awvalid && s_awready;
  wire r_hs = s_rvalid && s_rready;
  wire rlast_hs = r_hs && s_rlast;
  wire b_hs = s_bvalid && s_bready;

  int rd_out;
  int wr_out;
  int rd_id_out[8];
  int wr_id_out[8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out <= 0;
      wr_out <= 0;
      for (int k = 0; k < 8; k++) begin
        rd_id_out[k] <= 0;
        wr_id_out[k] <= 0;
      end
    end else begin
      rd_out <= rd_out + int'(ar_hs) - int'(rlast_hs);
      wr_out <= wr_out + int'(aw_hs) - int'(b_hs);
      for (int k = 0; k < 8; k++) begin
        rd_id_out[k] <= rd_id_out[k] + int'(ar_hs && int'(s_arid) == k) - int'(rlast_hs && int'(s_rid) == k);
        wr_id_out[k] <= wr_id_out[k] + int'(aw_hs && int'(s_awid) == k) - int'(b_hs && int'(s_bid) == k);
      end
    end
  end

  a_rd_max :
  assert property (@(posedge clk) disable iff (!rst_n) rd_out <= 8)
  else begin
    fail_count++;
    $error("%m");
  end
  a_wr_max :
  assert property (@(posedge clk) disable iff (!rst_n) wr_out <= 8)
  else begin
    fail_count++;
    $error("%m");
  end
  a_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n) s_rvalid |-> rd_id_out[s_rid] > 0)
  else begin
    fail_count++;
    $error("%m");
  end
  a_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) s_bvalid |-> wr_id_out[s_bid] > 0)
  else begin
    fail_count++;
    $error("%m");
  end

  // IDLE
  int  w_owed;
  wire wlast_hs = s_wvalid && s_wready && s_wlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_owed <= 0;
    end else begin
      w_owed <= w_owed + int'(aw_hs) - int'(wlast_hs);
    end
  end

  wire nothing_open = (rd_out == 0) && (wr_out == 0) && (w_owed == 0);

  a_idle_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) ar_hs |=> !sp_idle)
  else begin
    fail_count++;
    $error("%m");
  end
  a_idle_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) aw_hs |=> !sp_idle)
  else begin
    fail_count++;
    $error("%m");
  end
  a_idle_nothing_open :
  assert property (@(posedge clk) disable iff (!rst_n) sp_idle |-> nothing_open)
  else begin
    fail_count++;
    $error("%m");
  end
  a_idle_rises :
  assert property (@(posedge clk) disable iff (!rst_n) nothing_open |-> sp_idle)
  else begin
    fail_count++;
    $error("%m");
  end

  c_idle_rises :
  cover property (@(posedge clk) disable iff (!rst_n) !sp_idle ##1 sp_idle);
  c_eight_reads :
  cover property (@(posedge clk) disable iff (!rst_n) rd_out == 8);
  c_eight_writes :
  cover property (@(posedge clk) disable iff (!rst_n) wr_out == 8);

  // WRITE BUFFER WORDS BEFORE THEIR CHUNK
  // Per channel, every chunk request finds all of its words already pushed and not yet claimed
  int wb_pushed[2];
  int wb_claimed[2];
  int wrq_words;
  wire wrq_hs = sp_wrq_valid && ad_wrq_ready;
  wire wrq_ch = sp_wrq_cs[1];

  always_comb begin
    if (sp_wrq_wrap_lg == 3'd0) begin
      wrq_words = ((int'(sp_wrq_addr[2:0]) + int'(sp_wrq_len)) >> 3) + 1;
    end else begin
      wrq_words = ((int'(sp_wrq_len) + 1) >> 3) + int'(sp_wrq_addr[2:0] != 3'd0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_pushed  <= '{0, 0};
      wb_claimed <= '{0, 0};
    end else begin
      for (int k = 0; k < 2; k++) begin
        wb_pushed[k]  <= wb_pushed[k] + int'(sp_wb_push[k]);
        wb_claimed[k] <= wb_claimed[k] + ((wrq_hs && int'(wrq_ch) == k) ? wrq_words : 0);
      end
    end
  end

  a_wrq_words_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrq_hs |-> wb_pushed[wrq_ch] - wb_claimed[wrq_ch] >= wrq_words)
  else begin
    fail_count++;
    $error("%m");
  end

  // STARTED CHUNKS NOT YET QUEUED
  // A chunk counts from its first beat to its request's handshake, so a waiting request and
  // words not yet claimed always show, and a chunk never starts while its channel is held.
  a_open_request :
  assert property (@(posedge clk) disable iff (!rst_n) sp_wrq_valid |-> sp_wr_open[wrq_ch])
  else begin
    fail_count++;
    $error("%m");
  end

  for (genvar k = 0; k < 2; k++) begin : g_open
    a_open_words :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_pushed[k] != wb_claimed[k] |-> sp_wr_open[k])
    else begin
      fail_count++;
      $error("%m");
    end
    a_open_rises :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        sp_wr_open[k]
    ) |-> $past(
        sp_chunk_start[k]
    ))
    else begin
      fail_count++;
      $error("%m");
    end
    a_open_falls :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        sp_wr_open[k]
    ) |-> $past(
        wrq_hs && int'(wrq_ch) == k
    ))
    else begin
      fail_count++;
      $error("%m");
    end
    a_start_not_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        sp_chunk_start[k] |-> !(ad_cs_held[2*k] && ad_cs_held[2*k+1]))
    else begin
      fail_count++;
      $error("%m");
    end
    c_open_two :
    cover property (@(posedge clk) disable iff (!rst_n) sp_wr_open[k] && sp_wrq_valid && wrq_ch != k);
  end

  // R BEAT ORDER
  // Lengths are kept per ID in AR order, which is the order R returns them for that ID
  logic [7:0] len_mem[8][8];
  logic [2:0] len_wr[8];
  logic [2:0] len_rd[8];
  logic in_burst;
  logic [2:0] burst_id;
  logic [7:0] beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 8; k++) begin
        len_wr[k] <= 3'd0;
        len_rd[k] <= 3'd0;
      end
      in_burst <= 1'b0;
      burst_id <= 3'd0;
      beat <= 8'd0;
    end else begin
      if (ar_hs) begin
        len_mem[s_arid][len_wr[s_arid]] <= s_arlen;
        len_wr[s_arid] <= len_wr[s_arid] + 3'd1;
      end
      if (r_hs) begin
        in_burst <= !s_rlast;
        burst_id <= s_rid;
        beat <= s_rlast ? 8'd0 : beat + 8'd1;
        if (s_rlast) begin
          len_rd[s_rid] <= len_rd[s_rid] + 3'd1;
        end
      end
    end
  end

  a_r_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) s_rvalid && in_burst |-> s_rid == burst_id)
  else begin
    fail_count++;
    $error("%m");
  end
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rvalid && rd_id_out[s_rid] > 0 |-> s_rlast == (beat == len_mem[s_rid][len_rd[s_rid]]))
  else begin
    fail_count++;
    $error("%m");
  end

  // LOCAL ERRORS KEEP THEIR PLACE PER ID
  // The response each read is decoded to is kept per ID in order. A read answered locally
  // returns exactly that response, a read served by a channel OKAY or SLVERR.
  logic [1:0] resp_mem[8] [8];
  logic [2:0] resp_wr [8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 8; k++) resp_wr[k] <= 3'd0;
    end else if (sp_ar_s2_fire) begin
      resp_mem[sp_ar_s2_id_q][resp_wr[sp_ar_s2_id_q]] <= sp_ar_s2_resp_q;
      resp_wr[sp_ar_s2_id_q] <= resp_wr[sp_ar_s2_id_q] + 3'd1;
    end
  end

  wire [1:0] r_want = resp_mem[s_rid][len_rd[s_rid]];
  a_r_local_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rvalid && rd_id_out[s_rid] > 0 |->
      (r_want != 2'd0 ? s_rresp == r_want : (s_rresp == 2'd0 || s_rresp == 2'd2)))
  else begin
    fail_count++;
    $error("%m");
  end

  // REFUSED READS
  // A read that the decoder refuses at enqueue moves to the local error path with SLVERR
  a_refused_to_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_rrq_valid && ad_rrq_refused |=> sp_ar_s2_valid_q && sp_ar_s2_err && sp_ar_s2_resp_q == 2'd2)
  else begin
    fail_count++;
    $error("%m");
  end
  c_refused_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      sp_rrq_valid && ad_rrq_refused ##1 !sp_ar_s2_clear);

  // CHUNKS AND B
  // Each write is entered in AW order with the number of 512-byte chunks it owes, none for
  // a write answered locally. A chunk request must be owed by some write, the oldest that
  // still owes one, and B comes in AW order only once its write owes none. A chunk refused
  // for its CS pays its debt without a request and turns the B of its write into SLVERR.
  logic [2:0] wq_id[8];
  logic [1:0] wq_resp[8];
  logic [3:0] wq_left[8];
  logic [2:0] wq_head;
  int wq_count;
  logic [3:0] aw_chunks;
  logic chunk_found;
  logic [2:0] chunk_at;

  always_comb begin
    if (sp_aw_s2_drop) aw_chunks = 4'd0;
    else if (sp_aw_s2_wrap_q) aw_chunks = 4'd1;
    else aw_chunks = 4'(sp_aw_s2_rend_q[11:9] - sp_aw_s2_raddr_q[11:9]) + 4'd1;
    chunk_found = 1'b0;
    chunk_at = wq_head;
    for (int k = 0; k < 8; k++) begin
      if (!chunk_found && k < wq_count && wq_left[3'(wq_head+k)] != 4'd0) begin
        chunk_found = 1'b1;
        chunk_at = 3'(wq_head + k);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_head  <= 3'd0;
      wq_count <= 0;
      for (int k = 0; k < 8; k++) wq_left[k] <= 4'd0;
    end else begin
      if (sp_aw_s2_fire) begin
        wq_id[3'(wq_head+wq_count)]   <= sp_aw_s2_id_q;
        wq_resp[3'(wq_head+wq_count)] <= sp_aw_s2_drop ? sp_aw_s2_resp_q : 2'd0;
        wq_left[3'(wq_head+wq_count)] <= aw_chunks;
      end
      if ((wrq_hs || sp_chunk_skipped) && chunk_found)
        wq_left[chunk_at] <= wq_left[chunk_at] - 4'd1;
      if (sp_chunk_skipped && chunk_found) wq_resp[chunk_at] <= 2'd2;
      if (b_hs) wq_head <= wq_head + 3'd1;
      wq_count <= wq_count + int'(sp_aw_s2_fire) - int'(b_hs);
    end
  end

  a_chunk_owed :
  assert property (@(posedge clk) disable iff (!rst_n) wrq_hs || sp_chunk_skipped |-> chunk_found)
  else begin
    fail_count++;
    $error("%m");
  end
  a_skip_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sp_chunk_skipped |-> !sp_wrq_valid)
  else begin
    fail_count++;
    $error("%m");
  end
  a_chunk_id :
  assert property (@(posedge clk) disable iff (!rst_n) wrq_hs |-> sp_wrq_id == wq_id[chunk_at])
  else begin
    fail_count++;
    $error("%m");
  end
  a_b_after_chunks :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_bvalid |-> wq_count > 0 && wq_left[wq_head] == 4'd0)
  else begin
    fail_count++;
    $error("%m");
  end
  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_bvalid && wq_count > 0 |-> s_bid == wq_id[wq_head] && s_bresp == wq_resp[wq_head])
  else begin
    fail_count++;
    $error("%m");
  end

  // CLOSE RULE
  // AR stays open under a close while an accepted write is owed W data, and closes once
  // none is.
  a_close_ar_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      pm_close && w_owed > 0 && rd_out < 8 && sp_ar_in_ready |-> s_arready)
  else begin
    fail_count++;
    $error("%m");
  end
  a_close_ar_shut :
  assert property (@(posedge clk) disable iff (!rst_n) pm_close && w_owed == 0 |-> !s_arready)
  else begin
    fail_count++;
    $error("%m");
  end

  // COVER
  c_same_id_hold_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      sp_ar_s2_valid_q && !sp_ar_s2_clear && !sp_ar_s2_err && sp_rd_path_q[sp_ar_s2_id_q] != 2'd2);
  c_same_id_hold_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      sp_aw_s2_valid_q && !sp_aw_s2_clear && !sp_aw_s2_drop && sp_wr_path_q[sp_aw_s2_id_q] != 2'd2);
  c_local_error_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      sp_ar_s2_valid_q && sp_ar_s2_err && !sp_ar_s2_clear);
  c_close_with_w_owed :
  cover property (@(posedge clk) disable iff (!rst_n) pm_close && w_owed > 0 && s_arready);

endmodule

bind els_sys_port els_sys_port_chk u_chk (.*);
