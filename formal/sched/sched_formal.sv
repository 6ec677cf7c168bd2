// Scheduler formal harness: free entries, maintenance ops, sequencer and completions.
`ifdef SCHED_BMC
`define SCHED_CHAIN_ORDER
`endif
`ifdef SCHED_CHAIN
`define SCHED_CHAIN_ORDER
`endif

module els_sched_formal (
    clk,
    rst_n,
    enq_valid,
    enq_write,
    enq_src,
    enq_cs,
    enq_addr,
    enq_len,
    enq_wrap_lg,
    rb_return,
    sq_op_ready,
    sq_burst_open,
    sq_idle,
    rp_cpl_valid,
    rp_cpl_status,
    rp_cpl_bytes,
    mt_valid,
    mt_kind,
    mt_cs,
    mt_tmpl,
    mt_addr,
    mt_len,
    mt_dest,
    mt_strobe,
    mt_deskew,
    sc_hold,
    sc_block,
    in_lat,
    in_ck_div,
    in_cs_max
);

  `include "els_defs.vh"

  localparam integer TAGS = 8;
  localparam integer OFF_W = 6;  // entries of up to 32 bytes
  localparam integer SPAN_W = 9;  // addresses below 256 plus an entry
  localparam integer ADDR_LO_W = 8;
  localparam integer FIFO_D = 8;

  input logic clk;
  input logic rst_n;
  input logic enq_valid;
  input logic enq_write;
  input logic [SRC_W-1:0] enq_src;
  input logic enq_cs;
  input logic [ADDR_LO_W-1:0] enq_addr;
  input logic [4:0] enq_len;
  input logic [WRAP_LG_W-1:0] enq_wrap_lg;
  input logic [BUF_CNT_W-1:0] rb_return;
  input logic sq_op_ready;
  input logic sq_burst_open;
  input logic sq_idle;
  input logic rp_cpl_valid;
  input logic [CPL_W-1:0] rp_cpl_status;
  input logic [OFF_W-1:0] rp_cpl_bytes;
  input logic mt_valid;
  input logic [OP_KIND_W-1:0] mt_kind;
  input logic mt_cs;
  input logic [TMPL_IDX_W-1:0] mt_tmpl;
  input logic [DEV_ADDR_W-1:0] mt_addr;
  input logic [LEN_W-1:0] mt_len;
  input logic [DEST_W-1:0] mt_dest;
  input logic [STROBE_W-1:0] mt_strobe;
  input logic [DESKEW_BUS_W-1:0] mt_deskew;
  input logic sc_hold;
  input logic [CS_PER_CH-1:0] sc_block;
  input logic [CS_PER_CH*LAT_W-1:0] in_lat;
  input logic [CS_PER_CH-1:0] in_ck_div;
  input logic [CS_PER_CH*CS_MAX_W-1:0] in_cs_max;

  // DESIGN
  logic enq_ready;
  logic [QUEUE_CNT_W-1:0] sc_free;
  logic sc_idle;
  logic [BUF_CNT_W-1:0] rb_free;
  logic sc_rsv_valid;
  logic [BUF_CNT_W-1:0] sc_rsv_words;
  logic sc_op_valid;
  logic [OP_KIND_W-1:0] sc_op_kind;
  logic sc_op_chain;
  logic sc_op_cs;
  logic [TMPL_IDX_W-1:0] sc_op_tmpl;
  logic [DEV_ADDR_W-1:0] sc_op_addr;
  logic [LEN_W-1:0] sc_op_len;
  logic [DEST_W-1:0] sc_op_dest;
  logic [TAG_W-1:0] sc_op_tag;
  logic sc_op_first;
  logic sc_op_last;
  logic [BUF_CNT_W-1:0] sc_op_rsv;
  logic [STROBE_W-1:0] sc_op_strobe;
  logic [DESKEW_BUS_W-1:0] sc_op_deskew;
  logic mt_ready;
  logic [TAG_W-1:0] tag_q;

  // CONFIGURATION
  // Two CS with 16-byte device wraps on CS0 and 128-byte pages. The split
  // task takes latency, ratio and CS# limit per CS in the reset cycle and
  // holds them, otherwise each burst carries 24 data bytes.
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;

`ifdef SCHED_SPLIT
  logic [CS_PER_CH*LAT_W-1:0] lat_q;
  logic [CS_PER_CH-1:0] ck_div_q;
  logic [CS_PER_CH*CS_MAX_W-1:0] cs_max_q;
  always_ff @(posedge clk) begin
    if (init_q) begin
      lat_q <= in_lat;
      ck_div_q <= in_ck_div;
      cs_max_q <= in_cs_max;
    end
  end
  wire [CS_PER_CH*LAT_W-1:0] cfg_lat = lat_q;
  wire [CS_PER_CH-1:0] cfg_ck_div = ck_div_q;
  wire [CS_PER_CH*CS_MAX_W-1:0] cfg_cs_max = cs_max_q;
`else
  wire [CS_PER_CH*LAT_W-1:0] cfg_lat = {5'd3, 5'd3};
  wire [CS_PER_CH-1:0] cfg_ck_div = 2'b00;
  wire [CS_PER_CH*CS_MAX_W-1:0] cfg_cs_max = {12'd46, 12'd46};
`endif

  els_sched u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_lat      (cfg_lat),
      .cfg_wrap_mode(2'b01),
      .cfg_wrap_lg  ({3'd4, 3'd4}),
      .cfg_ck_div   (cfg_ck_div),
      .cfg_page_lg  ({4'd7, 4'd7}),
      .cfg_cs_max   (cfg_cs_max),
      .cfg_wr_age   (8'd1),
      .cfg_wr_wmark (4'd3),
      .enq_valid    (enq_valid),
      .enq_ready    (enq_ready),
      .enq_write    (enq_write),
      .enq_src      (enq_src),
      .enq_tag      (tag_q),
      .enq_cs       (enq_cs),
      .enq_addr     ({20'd0, enq_addr}),
      .enq_len      ({6'd0, enq_len}),
      .enq_wrap_lg  (enq_wrap_lg),
      .sc_free      (sc_free),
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
      .rp_cpl_bytes ({6'd0, rp_cpl_bytes}),
      .mt_valid     (mt_valid),
      .mt_ready     (mt_ready),
      .mt_kind      (mt_kind),
      .mt_cs        (mt_cs),
      .mt_tmpl      (mt_tmpl),
      .mt_addr      (mt_addr),
      .mt_len       (mt_len),
      .mt_dest      (mt_dest),
      .mt_strobe    (mt_strobe),
      .mt_deskew    (mt_deskew),
      .sc_hold      (sc_hold),
      .sc_block     (sc_block)
  );

  // RESET IN THE FIRST CYCLE ONLY
  always_comb assume (rst_n == !init_q);

  wire enq_fire = enq_valid & enq_ready;
  wire op_fire = sc_op_valid & sq_op_ready;
  wire mt_fire = mt_valid & mt_ready;
  logic mt_wait_q;  // maintenance op taken, not yet issued
  wire op_mt = op_fire & mt_wait_q;
  wire op_traffic = op_fire & ~mt_wait_q;
  wire op_rdclass = op_fire & (sc_op_kind == OP_RD || sc_op_kind == OP_PAT || sc_op_kind == OP_SKIP);
  wire [OFF_W-1:0] op_n = OFF_W'(sc_op_len) + 1'b1;

  // REQUESTS
  // Entries are small and below 256, a wrap covers a 16-byte container, and
  // each entry carries its own tag, so the harness can follow it.
  always_comb begin
    assume (enq_wrap_lg == 3'd0 || (enq_wrap_lg == 3'd4 && enq_len == 5'd15 && !enq_write));
    assume (enq_src != 2'd3);
    assume (!enq_valid || tag_q < TAGS - 1);
    assume (rp_cpl_status != 2'd3);
  end

  // MAINTENANCE OPS
  // Requests and their fields are left free in every cycle. The arbiter
  // hides a shown request when its owner drops it, so a request need not be
  // held until taken, and the scheduler copies the fields only when it
  // takes one.
  logic [OP_KIND_W-1:0] mt_kind_q;
  logic mt_cs_q;
  logic [TMPL_IDX_W-1:0] mt_tmpl_q;
  logic [DEV_ADDR_W-1:0] mt_addr_q;
  logic [LEN_W-1:0] mt_len_q;
  logic [DEST_W-1:0] mt_dest_q;
  logic [STROBE_W-1:0] mt_strobe_q;
  logic [DESKEW_BUS_W-1:0] mt_deskew_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_wait_q <= 1'b0;
      mt_kind_q <= '0;
      mt_cs_q <= 1'b0;
      mt_tmpl_q <= '0;
      mt_addr_q <= '0;
      mt_len_q <= '0;
      mt_dest_q <= '0;
      mt_strobe_q <= '0;
      mt_deskew_q <= '0;
    end else if (mt_fire) begin
      mt_wait_q <= 1'b1;
      mt_kind_q <= mt_kind;
      mt_cs_q <= mt_cs;
      mt_tmpl_q <= mt_tmpl;
      mt_addr_q <= mt_addr;
      mt_len_q <= mt_len;
      mt_dest_q <= mt_dest;
      mt_strobe_q <= mt_strobe;
      mt_deskew_q <= mt_deskew;
    end else if (op_mt) begin
      mt_wait_q <= 1'b0;
    end
  end

  logic mt_last_q;  // the last op issued was a maintenance op
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mt_last_q <= 1'b0;
    else if (op_fire) mt_last_q <= op_mt;
  end

  // A taken maintenance op is the next op issued, once, as one unchained
  // op with its own fields and no buffer space, and nothing chains onto it.
  // Every other op is traffic. These hold unbounded in the prove task and
  // are left out of the bounded tasks, which they would slow down.
`ifdef SCHED_PROVE
  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      if (mt_ready) assert (!mt_wait_q && !sc_op_valid);
      if (op_fire) assert (u_dut.u_issue.sc_op_mt_q == mt_wait_q);
      if (op_mt) begin
        assert (!sc_op_chain && sc_op_first && sc_op_last && sc_op_rsv == '0);
        assert (sc_op_kind == mt_kind_q && sc_op_cs == mt_cs_q && sc_op_tmpl == mt_tmpl_q);
        assert (sc_op_addr == mt_addr_q && sc_op_len == mt_len_q && sc_op_dest == mt_dest_q);
        assert (sc_op_strobe == mt_strobe_q && sc_op_deskew == mt_deskew_q);
      end
      if (op_traffic) assert (sc_op_kind == OP_RD || sc_op_kind == OP_WR || sc_op_kind == OP_SKIP);
      if (op_traffic && sc_op_chain) assert (!mt_last_q);
    end
  end
`endif

  // SEQUENCER
  // A chained op is taken only while the burst is open, a new op only between bursts.
  always_comb begin
    assume (!(sq_op_ready && sc_op_chain && !sq_burst_open));
    assume (!(sq_op_ready && !sc_op_chain && sq_burst_open));
  end

  // READ BUFFER SPACE
  logic [BUF_CNT_W-1:0] rb_q;
  wire  [BUF_CNT_W-1:0] rb_after = rb_q - (sc_rsv_valid ? sc_rsv_words : 8'd0);
  always_comb assume (rb_return == 8'd0 || 32'(rb_after) + 32'(rb_return) == 128);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rb_q <= 8'd128;
    else rb_q <= rb_after + rb_return;
  end
  assign rb_free = rb_q;

  // ENTRIES AS SEEN AT THE PORTS
  logic [TAGS-1:0] seen_q;
  logic [TAGS-1:0] done_q;
  logic [SPAN_W-1:0] start_q[TAGS];
  logic [OFF_W-1:0] count_q[TAGS];
  logic [TAGS-1:0] wrap_q;
  logic [OFF_W-1:0] issued_q[TAGS];
  logic [OFF_W-1:0] deliv_q[TAGS];
  logic [4:0] done_count_q;

  // read pieces awaiting completion, in issue order
  logic [TAG_W-1:0] pf_tag_q[FIFO_D];
  logic [OFF_W-1:0] pf_off_q[FIFO_D];
  logic [OFF_W-1:0] pf_n_q[FIFO_D];
  logic [FIFO_D-1:0] pf_entry_q;
  logic [3:0] pf_count_q;
  logic cpl_v_q;
  logic [CPL_W-1:0] cpl_status_q;
  logic [OFF_W-1:0] cpl_bytes_q;

  function automatic logic [SPAN_W-1:0] byte_addr(input logic [TAG_W-1:0] t,
                                                  input logic [OFF_W-1:0] off);
    logic [SPAN_W-1:0] lin;
    lin = start_q[t] + SPAN_W'(off);
    byte_addr = wrap_q[t] ? {start_q[t][SPAN_W-1:4], lin[3:0]} : lin;
  endfunction

  wire [TAG_W-1:0] ot = sc_op_tag;
  wire [OFF_W-1:0] op_off = issued_q[ot];
  wire [TAG_W-1:0] ct = pf_tag_q[0];
  wire cpl_short = (cpl_status_q == CPL_CUT) && (cpl_bytes_q < pf_n_q[0]);
  wire [OFF_W-1:0] cpl_got = cpl_short ? cpl_bytes_q : pf_n_q[0];
  wire cpl_entry = cpl_v_q && pf_entry_q[0];
  wire cpl_done = cpl_entry && (pf_off_q[0] == deliv_q[ct]) && (deliv_q[ct] + cpl_got == count_q[ct]);
  wire wr_done = op_traffic && sc_op_kind == OP_WR && sc_op_last;

  always_comb begin
    assume (!rp_cpl_valid || 32'(pf_count_q) > 32'(cpl_v_q));
  end

  integer k;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      seen_q <= '0;
      done_q <= '0;
      wrap_q <= '0;
      done_count_q <= '0;
      pf_count_q <= '0;
      pf_entry_q <= '0;
      cpl_v_q <= 1'b0;
      cpl_status_q <= '0;
      cpl_bytes_q <= '0;
      for (k = 0; k < TAGS; k++) begin
        start_q[k]  <= '0;
        count_q[k]  <= '0;
        issued_q[k] <= '0;
        deliv_q[k]  <= '0;
      end
      for (k = 0; k < FIFO_D; k++) begin
        pf_tag_q[k] <= '0;
        pf_off_q[k] <= '0;
        pf_n_q[k]   <= '0;
      end
    end else begin
      cpl_v_q <= rp_cpl_valid;
      cpl_status_q <= rp_cpl_status;
      cpl_bytes_q <= rp_cpl_bytes;

      if (enq_fire) begin
        tag_q <= tag_q + 1'b1;
        seen_q[tag_q] <= 1'b1;
        start_q[tag_q] <= SPAN_W'(enq_addr);
        count_q[tag_q] <= OFF_W'(enq_len) + 1'b1;
        wrap_q[tag_q] <= (enq_wrap_lg != 3'd0);
      end

      if (op_traffic) issued_q[ot] <= op_off + op_n;

      // completion of the oldest read piece, one cycle late like the design
      if (cpl_entry) begin
        if (pf_off_q[0] == deliv_q[ct]) deliv_q[ct] <= deliv_q[ct] + cpl_got;
        if (cpl_short && pf_off_q[0] + cpl_got < issued_q[ct])
          issued_q[ct] <= pf_off_q[0] + cpl_got;
      end
      if (cpl_done) done_q[ct] <= 1'b1;
      if (wr_done) done_q[ot] <= 1'b1;
      done_count_q <= done_count_q + 5'(cpl_done) + 5'(wr_done);

      // piece FIFO
      for (k = 0; k < FIFO_D; k++) begin
        if (cpl_v_q) begin
          if (k < FIFO_D - 1) begin
            pf_tag_q[k] <= pf_tag_q[k+1];
            pf_off_q[k] <= pf_off_q[k+1];
            pf_n_q[k] <= pf_n_q[k+1];
            pf_entry_q[k] <= pf_entry_q[k+1];
          end
        end
        if (op_rdclass && 32'(pf_count_q) - 32'(cpl_v_q) == k) begin
          pf_tag_q[k] <= ot;
          pf_off_q[k] <= op_off;
          pf_n_q[k] <= op_n;
          pf_entry_q[k] <= op_traffic;
        end
      end
      pf_count_q <= pf_count_q + 4'(op_rdclass) - 4'(cpl_v_q);
    end
  end

  // NOTHING LOST OR DUPLICATED
  // Every piece of an entry starts at its first byte not yet issued, never
  // runs past its end, and no piece follows the completion of the entry.
`ifdef SCHED_BMC
  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      if (op_traffic) begin
        assert (seen_q[ot]);
        assert (!done_q[ot]);
        assert (9'(sc_op_addr) == byte_addr(ot, op_off));
        assert (7'(op_off) + 7'(op_n) <= 7'(count_q[ot]));
        assert (sc_op_last == (op_off + op_n == count_q[ot]));
      end
      assert (32'(tag_q) == 32'(done_count_q) + 32'($countones(u_dut.u_table.sc_alloc_q)));
      assert (pf_count_q <= 4'd8);
    end
  end
`endif

  // QUEUE COUNT
  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      assert (32'(sc_free) + 32'($countones(u_dut.u_table.sc_alloc_q)) == QUEUE_DEPTH);
      assert (!sc_idle || u_dut.u_table.sc_alloc_q == '0);
`ifdef SCHED_BMC
      assert ((u_dut.u_table.sc_valid_q & ~u_dut.u_table.sc_alloc_q) == '0);
`endif
    end
  end

  // TRAFFIC STOPS
  // A traffic op taken while the hold or the block of its CS is seen was
  // already shown, unchained, in the cycle before.
  logic hold_q;
  logic [CS_PER_CH-1:0] block_q;
  logic shown_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q  <= 1'b0;
      block_q <= '0;
      shown_q <= 1'b0;
    end else begin
      hold_q  <= sc_hold;
      block_q <= sc_block;
      shown_q <= sc_op_valid && !sq_op_ready;
    end
  end
  always_ff @(posedge clk) begin
    if (rst_n && !init_q && op_traffic && (hold_q || block_q[sc_op_cs])) begin
      assert (!sc_op_chain && shown_q);
    end
  end

  // DEPENDENCIES POINT AT VALID OLDER ENTRIES
  wire [QUEUE_DEPTH-1:0] valid = u_dut.u_table.sc_valid_q;
  for (genvar g = 0; g < QUEUE_DEPTH; g++) begin : g_rows
    always_ff @(posedge clk) begin
      if (rst_n && !init_q) begin
        assert (!valid[g] || (u_dut.u_table.sc_dep_q[g] & ~valid) == '0);
        assert (!valid[g] || (u_dut.u_table.sc_dep_q[g] & ~u_dut.u_table.sc_older_q[g]) == '0);
      end
    end
  end

  // PIECES OF ONE ENTRY BEFORE THE NEXT
  // A chained piece continues the entry of the running piece, or starts
  // another entry once the running piece was the last of its own.
`ifdef SCHED_CHAIN_ORDER
  logic [TAG_W-1:0] run_tag_q;
  logic run_done_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_tag_q  <= '0;
      run_done_q <= 1'b1;
    end else if (op_traffic) begin
      run_tag_q  <= ot;
      run_done_q <= sc_op_last;
    end
  end
  always_ff @(posedge clk) begin
    if (rst_n && !init_q && op_traffic && sc_op_chain) begin
      assert (run_done_q || ot == run_tag_q);
    end
  end
`endif

  // NO ISSUE WITH A PENDING DEPENDENCY, ORDER WITHIN EACH DIRECTION
  wire [QUEUE_IDX_W-1:0] oi = u_dut.u_issue.sc_op_idx_q;
  wire [QUEUE_DEPTH-1:0] op_older = u_dut.u_table.sc_older_q[oi];
  wire [QUEUE_DEPTH-1:0] pend = u_dut.u_table.sc_pend;
  wire [QUEUE_DEPTH-1:0] wr = u_dut.u_table.sc_write_q;
`ifdef SCHED_BMC
  always_ff @(posedge clk) begin
    if (rst_n && !init_q && op_traffic) begin
      assert ((u_dut.u_table.sc_dep_q[oi] & u_dut.u_table.sc_valid_q) == '0);
      assert (sc_op_kind == OP_WR || (op_older & pend & ~wr) == '0);
      assert (sc_op_kind != OP_WR || (op_older & pend & wr) == '0);
    end
  end

  // PIPELINE INVARIANTS
  // A dependency row gains bits only when its own entry is written, so a row
  // that was clear when the entry became ready stays clear until the issue.
  wire [QUEUE_IDX_W-1:0] pi = u_dut.u_issue.sc_pk_idx_q;
  wire [QUEUE_IDX_W-1:0] fi = u_dut.u_issue.sc_f_idx_q;
  wire fetched = u_dut.u_issue.sc_busy_q & ~u_dut.u_issue.sc_pk_v_q;
  wire staged = u_dut.u_issue.sc_op_v_q & ~u_dut.u_issue.sc_op_mt_q;
  for (genvar g = 0; g < QUEUE_DEPTH; g++) begin : g_ready
    always_ff @(posedge clk) begin
      if (rst_n && !init_q) begin
        assert (!u_dut.u_table.sc_rd_rdy_q[g] || (u_dut.u_table.sc_dep_q[g] & valid) == '0);
        assert (!u_dut.u_table.sc_wr_rdy_q[g] || (u_dut.u_table.sc_dep_q[g] & valid) == '0);
      end
    end
  end
  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      assert (!u_dut.u_issue.sc_pk_v_q || (u_dut.u_table.sc_dep_q[pi] & valid) == '0);
      assert (!u_dut.u_issue.sc_pk_v_q || u_dut.u_table.sc_alloc_q[pi]);
      assert (!fetched || (u_dut.u_table.sc_dep_q[fi] & valid) == '0);
      assert (!fetched || valid[fi]);
      assert (!staged || (u_dut.u_table.sc_dep_q[oi] & valid) == '0);
      assert (!staged || valid[oi]);
      assert (!u_dut.u_table.sc_e1_v_q || !valid[u_dut.u_table.sc_e1_idx_q]);
      assert (!u_dut.u_table.sc_e2_v_q || !valid[u_dut.u_table.sc_e2_idx_q]);
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      cover (op_traffic && sc_op_chain && sc_op_kind == OP_RD);
      cover (op_traffic && sc_op_chain && sc_op_kind == OP_WR);
      cover (op_traffic && sc_op_chain && ot != run_tag_q);
      cover (op_traffic && sc_op_kind == OP_SKIP);
      cover (cpl_done && cpl_short == 1'b0 && done_count_q == 5'd1);
      cover (u_dut.u_table.sc_e2_v_q && !u_dut.u_table.sc_e2_write_q && u_dut.u_table.sc_e2_dep != '0);
      cover (op_mt && !run_done_q);
      cover (op_traffic && mt_last_q && op_off != '0);
      cover (cpl_v_q && !pf_entry_q[0] && cpl_short && !run_done_q);
    end
  end
`endif

`ifdef SCHED_SPLIT
  // CS# LOW TIME OF EVERY BURST
  // Counted as the sequencer counts it: the longest CA phase, twice the
  // latency and one period per device word, chained pieces included. The
  // commit accepts only a limit that leaves one data period.
  wire [LAT_W-1:0] op_lat = cfg_lat[sc_op_cs*LAT_W+:LAT_W];
  wire op_ck_div = cfg_ck_div[sc_op_cs];
  wire [CS_MAX_W-1:0] op_cs_max = cfg_cs_max[sc_op_cs*CS_MAX_W+:CS_MAX_W];
  logic [13:0] bu_bytes_q;
  wire [13:0] bu_bytes = sc_op_chain ? bu_bytes_q + 14'(op_n) : 14'(op_n) + 14'(sc_op_addr[0]);
  wire [13:0] bu_periods = 14'(CA_PERIODS_MAX) + 14'({op_lat, 1'b0}) + ((bu_bytes + 1'b1) >> 1);
  wire [15:0] cs_low = 16'(bu_periods) << (1 + op_ck_div);

  for (genvar c = 0; c < CS_PER_CH; c++) begin : g_cfg
    wire [LAT_W-1:0] lat = cfg_lat[c*LAT_W+:LAT_W];
    wire [CS_MAX_W-1:0] per = cfg_cs_max[c*CS_MAX_W+:CS_MAX_W] >> (1 + cfg_ck_div[c]);
    always_comb begin
      if (!init_q) begin
        assume (lat >= 5'd3 && lat <= 5'd16);
        assume (13'(per) > 13'(CA_PERIODS_MAX + TAIL_PERIODS) + 13'({lat, 1'b0}));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bu_bytes_q <= '0;
    else if (op_traffic) bu_bytes_q <= bu_bytes;
  end

  // Every piece runs from the entry's first byte not issued, in wrap order
  // for a wrap, and the last one ends the entry.
  always_ff @(posedge clk) begin
    if (rst_n && !init_q && op_traffic) begin
      assert (cs_low + 1'b1 <= 16'(op_cs_max));
      assert (sc_op_len < 11'd32);
      assert (9'(sc_op_addr) == byte_addr(ot, op_off));
      assert (7'(op_off) + 7'(op_n) <= 7'(count_q[ot]));
      assert (sc_op_last == (op_off + op_n == count_q[ot]));
    end
  end

  // a wrap command cut at the CS# limit and resumed, and a chain at the limit
  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      cover (op_traffic && sc_op_tmpl == TMPL_WRAP_RD && op_off != '0);
      cover (op_traffic && sc_op_tmpl == TMPL_WRAP_RD && op_off != '0 && sc_op_last);
      cover (op_traffic && mt_last_q && op_off != '0);
      cover (op_traffic && sc_op_chain && 14'((bu_bytes + 1'b1) >> 1) + 14'(CA_PERIODS_MAX + TAIL_PERIODS) +
             14'({op_lat, 1'b0}) == 14'(op_cs_max >> (1 + op_ck_div)));
    end
  end
`endif

endmodule
