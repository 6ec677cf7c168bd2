// Formal harness of the piece splitter: one request at a time, cut into pieces and joined into bursts.
module els_split_formal (
    clk,
    rst_n,
    in_ck_div,
    in_lat,
    in_var_lat,
    in_cs_max,
    in_page_lg,
    new_valid,
    new_start,
    new_count,
    new_wrap_lg,
    new_dev_wrap,
    new_rb_apply,
    go,
    chain_sel,
    flush,
    take,
    close,
    rewind,
    rewind_off,
    rb_in,
    ca_periods,
    collision
);

  `include "els_defs.vh"

  localparam integer POS_W = DEV_ADDR_W + 1;
  localparam integer CNT_W = LEN_W + 1;
  localparam integer OFF_W = 12;  // starts below 2048 plus a request of up to 2048 bytes
  localparam integer ROOM_W = 14;

  input logic clk;
  input logic rst_n;
  input logic in_ck_div;
  input logic [LAT_W-1:0] in_lat;
  input logic in_var_lat;
  input logic [CS_MAX_W-1:0] in_cs_max;
  input logic [PAGE_LG_W-1:0] in_page_lg;
  input logic new_valid;
  input logic [OFF_W-2:0] new_start;
  input logic [CNT_W-1:0] new_count;
  input logic [WRAP_LG_W-1:0] new_wrap_lg;
  input logic new_dev_wrap;
  input logic new_rb_apply;
  input logic go;
  input logic chain_sel;
  input logic flush;
  input logic take;
  input logic close;
  input logic rewind;
  input logic [CNT_W-1:0] rewind_off;
  input logic [BUF_CNT_W-1:0] rb_in;
  input logic [2:0] ca_periods;
  input logic collision;

  // RESET IN THE FIRST CYCLE ONLY
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (rst_n == !init_q);

  // CONFIGURATION
  // Taken in the reset cycle and held. Latency 3 to 16 at either ratio, and
  // a CS# limit that the commit accepts, so a burst has one data period.
  logic ck_div_q;
  logic [LAT_W-1:0] lat_q;
  logic var_lat_q;
  logic [CS_MAX_W-1:0] cs_max_q;
  logic [PAGE_LG_W-1:0] page_lg_q;
  always_ff @(posedge clk) begin
    if (init_q) begin
      ck_div_q <= in_ck_div;
      lat_q <= in_lat;
      var_lat_q <= in_var_lat;
      cs_max_q <= in_cs_max;
      page_lg_q <= in_page_lg;
    end
  end

  wire [ROOM_W-1:0] per_max = ROOM_W'(cs_max_q >> (1 + ck_div_q));
  wire [ROOM_W-1:0] overhead = ROOM_W'(CA_PERIODS_MAX + TAIL_PERIODS) + ROOM_W'({lat_q, 1'b0});
  wire [ROOM_W-1:0] data_max = per_max - overhead;
  wire [ROOM_W-1:0] cs_room = {data_max[ROOM_W-2:0], 1'b0};
  wire [15:0] page_size = 16'd1 << page_lg_q;

  always_comb begin
    if (!init_q) begin
      assume (lat_q >= 5'd3 && lat_q <= 5'd16);
      assume (page_lg_q >= 4'd7 && page_lg_q <= 4'd15);
      assume (per_max > overhead);
    end
  end

  // REQUEST
  // A linear request of 1 to 2048 bytes, or a wrap of exactly its container
  // of 2 to 128 bytes, run as a device wrap command or as linear pieces.
  logic req_v_q;
  logic [OFF_W-1:0] start_q;
  logic [CNT_W-1:0] count_q;
  logic [WRAP_LG_W-1:0] wlg_q;
  logic dwrap_q;
  logic rb_apply_q;
  logic [CNT_W-1:0] off_q;  // bytes issued, in request order
  logic [OFF_W-1:0] pos_q;  // unrolled position fed back from the splitter
  logic [CNT_W-1:0] rem_q;

  wire [7:0] cont_size = 8'd1 << wlg_q;
  wire [OFF_W-1:0] cont_mask = OFF_W'(cont_size - 8'd1);
  wire [OFF_W-1:0] cont_base = start_q & ~cont_mask;
  wire is_wrap = (wlg_q != '0);

  // first byte of the piece as the table forms it, and in wrap order
  wire [OFF_W-1:0] cand_addr = is_wrap ? (cont_base | (pos_q & cont_mask)) : pos_q;
  wire [OFF_W-1:0] lin_addr = start_q + OFF_W'(off_q);
  wire [OFF_W-1:0] wrap_addr = cont_base | (lin_addr & cont_mask);

  // RUNNING BURST
  logic bu_open_q;
  logic bu_dwrap_q;
  logic [OFF_W-1:0] bu_next_q;
  logic [CS_MAX_W-1:0] bu_room_q;
  logic [ROOM_W-1:0] bu_bytes_q;  // counted from the burst's even start
  logic [ROOM_W-1:0] bu_per_q;  // data periods

  // PIECE IN FLIGHT
  logic [3:0] st_q;
  logic chain_q;
  logic [BUF_CNT_W-1:0] rb_q;
  wire busy = |st_q;
  wire start = go & req_v_q & ~busy;
  wire chain_now = start ? (chain_sel & bu_open_q) : chain_q;
  wire [BUF_CNT_W-1:0] rb_free = start ? rb_in : rb_q;

  // SPLITTER
  logic sl_done;
  logic [CNT_W-1:0] sl_n;
  logic [LEN_W-1:0] sl_len;
  logic [BUF_CNT_W-1:0] sl_words;
  logic sl_last;
  logic [POS_W-1:0] sl_pos_next;
  logic [CNT_W-1:0] sl_rem_next;
  logic [DEV_ADDR_W-1:0] sl_addr_next;
  logic [CS_MAX_W-1:0] sl_room_next;

  els_split u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .sl_start    (start),
      .sl_flush    (flush),
      .sl_pos      (POS_W'(pos_q)),
      .sl_rem      (rem_q),
      .sl_addr     (DEV_ADDR_W'(cand_addr)),
      .sl_wrap_lg  (wlg_q),
      .sl_dev_wrap (dwrap_q),
      .sl_rb_apply (rb_apply_q),
      .sl_chain    (chain_now),
      .sl_page_lg  (page_lg_q),
      .sl_cs_room  (CS_MAX_W'(cs_room)),
      .sl_bu_room  (bu_room_q),
      .rb_free     (rb_free),
      .sl_done     (sl_done),
      .sl_n        (sl_n),
      .sl_len      (sl_len),
      .sl_words    (sl_words),
      .sl_last     (sl_last),
      .sl_pos_next (sl_pos_next),
      .sl_rem_next (sl_rem_next),
      .sl_addr_next(sl_addr_next),
      .sl_room_next(sl_room_next)
  );

  // A piece joins the burst only as the scheduler allows: an even start
  // right after the burst's end, no wrap command on either side, not on a
  // page start.
  wire [15:0] page_off = 16'(cand_addr) & (page_size - 16'd1);
  wire join_ok = bu_open_q && !bu_dwrap_q && !dwrap_q && !cand_addr[0] && cand_addr == bu_next_q &&
      page_off != 16'd0;
  wire taken = sl_done && take && sl_n != '0 && (!chain_q || join_ok);
  wire [ROOM_W-1:0] counted = chain_q ? ROOM_W'(sl_n) : ROOM_W'(sl_n) + ROOM_W'(pos_q[0]);
  wire [ROOM_W-1:0] bytes_now = chain_q ? bu_bytes_q + counted : counted;
  wire [ROOM_W-1:0] per_now = (bytes_now + 1'b1) >> 1;
  wire [ROOM_W-1:0] lat_per = (var_lat_q && !collision) ? ROOM_W'(lat_q) : ROOM_W'({lat_q, 1'b0});
  wire [ROOM_W+1:0] cs_low = (ROOM_W + 2)'(ROOM_W'(ca_periods) + lat_per + per_now) << (1 + ck_div_q);

  always_comb begin
    assume (ca_periods >= 3'd1 && ca_periods <= 3'(CA_PERIODS_MAX));
    if (new_valid && !req_v_q && !busy) begin
      assume (new_count != '0 && new_count <= CNT_W'(2048));
      assume (new_wrap_lg == '0 || new_count == CNT_W'(1 << new_wrap_lg));
      assume (!new_dev_wrap || new_wrap_lg != '0);
    end
  end

  // HARNESS STATE
  logic [CNT_W-1:0] lp_off_q;  // first byte of the last piece taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= '0;
      chain_q <= 1'b0;
      rb_q <= '0;
      req_v_q <= 1'b0;
      start_q <= '0;
      count_q <= '0;
      wlg_q <= '0;
      dwrap_q <= 1'b0;
      rb_apply_q <= 1'b0;
      off_q <= '0;
      pos_q <= '0;
      rem_q <= '0;
      lp_off_q <= '0;
      bu_open_q <= 1'b0;
      bu_dwrap_q <= 1'b0;
      bu_next_q <= '0;
      bu_room_q <= '0;
      bu_bytes_q <= '0;
      bu_per_q <= '0;
    end else begin
      st_q <= {st_q[2:0] & ~{3{flush}}, start & ~flush};
      rb_q <= rb_free;
      if (start) chain_q <= chain_sel & bu_open_q;

      // new request, or a piece cut short that resumes at its first byte not returned
      if (new_valid && !req_v_q && !busy) begin
        req_v_q <= 1'b1;
        start_q <= {1'b0, new_start};
        count_q <= new_count;
        wlg_q <= new_wrap_lg;
        dwrap_q <= new_dev_wrap;
        rb_apply_q <= new_rb_apply;
        off_q <= '0;
        pos_q <= {1'b0, new_start};
        rem_q <= new_count;
        lp_off_q <= '0;
      end else if (rewind && !start && !busy && !bu_open_q && rewind_off >= lp_off_q && rewind_off < off_q) begin
        req_v_q <= 1'b1;
        off_q <= rewind_off;
        pos_q <= start_q + OFF_W'(rewind_off);
        rem_q <= count_q - rewind_off;
      end

      if (close && !busy) bu_open_q <= 1'b0;

      if (taken) begin
        req_v_q <= !sl_last;
        off_q <= off_q + sl_n;
        lp_off_q <= off_q;
        pos_q <= sl_pos_next[OFF_W-1:0];
        rem_q <= sl_rem_next;
        bu_open_q <= 1'b1;
        bu_dwrap_q <= dwrap_q;
        bu_next_q <= cand_addr + OFF_W'(sl_n);
        bu_room_q <= sl_room_next;
        bu_bytes_q <= bytes_now;
        bu_per_q <= per_now;
      end
    end
  end

  // PROPERTIES
  wire [15:0] piece_end = page_off + 16'(sl_n);
  wire [CNT_W-1:0] cont_off = CNT_W'(pos_q & cont_mask);
  wire [ROOM_W-1:0] room_in = chain_q ? ROOM_W'(bu_room_q) : cs_room;
  wire [CNT_W-1:0] span = CNT_W'(pos_q[2:0]) + sl_n + CNT_W'(7);

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      // the splitter follows the harness's piece in flight
      assert (u_dut.sl_v1_q == st_q[0]);
      assert (u_dut.sl_v2_q == st_q[1]);
      assert (u_dut.sl_v3_q == st_q[2]);
      assert (sl_done == st_q[3]);

      // request state
      assert (!req_v_q || off_q < count_q);
      assert (off_q <= count_q);
      assert (lp_off_q <= off_q);
      assert (pos_q == start_q + OFF_W'(off_q));
      assert (rem_q == count_q - off_q);
      assert (count_q <= CNT_W'(2048) && start_q < 12'd2048);
      assert (!is_wrap || count_q == CNT_W'(cont_size));
      assert (!dwrap_q || is_wrap);

      // burst state: the room left is what the limit allows past the bytes counted
      assert (!bu_open_q || 32'(bu_room_q) + 32'(bu_bytes_q) == 32'(cs_room));
      assert (bu_per_q == (bu_bytes_q + 1'b1) >> 1);
      assert (!bu_open_q || bu_per_q <= data_max);

      if (sl_done) begin
        // pieces within their limits
        assert (dwrap_q || piece_end <= page_size);
        assert (dwrap_q || !is_wrap || cont_off + sl_n <= CNT_W'(cont_size));
        assert (!dwrap_q || off_q + sl_n <= CNT_W'(cont_size));
        assert (32'(counted) <= 32'(room_in));
        assert (32'(sl_room_next) == 32'(room_in) - 32'(counted));
        assert (sl_words == span[BUF_CNT_W+2:3] && sl_words <= 8'd128);
        assert (!rb_apply_q || sl_n == '0 || sl_words <= rb_q);

        // cover the request once and in order
        assert (sl_n <= rem_q);
        assert (sl_len == LEN_W'(sl_n - 1'b1));
        assert (sl_rem_next == rem_q - sl_n);
        assert (sl_pos_next == POS_W'(pos_q) + POS_W'(sl_n));
        assert (sl_last == (sl_n == rem_q));

        // no empty piece while every limit leaves room
        assert (sl_n != '0 || (rb_apply_q && rb_q == '0) || (chain_q && bu_room_q == '0));
      end

      if (taken) begin
        // the burst holds CS# low within the limit, as the sequencer counts it
        assert (cs_low + 1'b1 <= (ROOM_W + 2)'(cs_max_q));

        // a wrap piece starts at its own byte in wrap order, and the last ends the wrap
        assert (!is_wrap || cand_addr == wrap_addr);
        assert (!sl_last || off_q + sl_n == count_q);
      end
    end
  end

  // REACHABILITY
  wire cut = taken && !sl_last;
  logic wrap_cut_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wrap_cut_q <= 1'b0;
    else if (new_valid && !req_v_q && !busy) wrap_cut_q <= 1'b0;
    else if (cut && dwrap_q && 32'(counted) == 32'(room_in)) wrap_cut_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      cover (cut && !dwrap_q && piece_end == page_size);
      cover (cut && !dwrap_q && is_wrap && cont_off + sl_n == CNT_W'(cont_size));
      cover (cut && 32'(counted) == 32'(room_in) && chain_q);
      cover (cut && rb_apply_q && sl_words == rb_q && rb_q != '0);
      cover (cut && sl_words == 8'd128);
      cover (taken && sl_last && dwrap_q && wrap_cut_q && off_q != '0);
      cover (taken && chain_q && off_q == '0);
      cover (taken && ck_div_q && var_lat_q && lat_q == 5'd16 && chain_q && per_now == data_max);
      cover (taken && !ck_div_q && !var_lat_q && lat_q == 5'd3 && pos_q[0]);
    end
  end

endmodule
