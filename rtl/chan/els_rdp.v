// Read path: RWDS-following byte capture, word assembly, steering, timeout and completions.
module els_rdp (
    clk,
    rst_n,
    cfg_pattern,
    tr_cmp_shift,
    sq_rp_push,
    sq_desc_kind,
    sq_desc_dest,
    sq_desc_tag,
    sq_desc_pos,
    sq_desc_len,
    sq_desc_first,
    sq_desc_last,
    sq_desc_rsv,
    sq_desc_wrap_lg,
    sq_desc_chain,
    rp_op_full,
    sq_rb_start,
    sq_rb_read,
    sq_rb_first,
    sq_rb_ca,
    sq_rb_lat,
    sq_rb_lat_long,
    sq_rb_timeout,
    sq_rb_end,
    sq_rb_periods,
    sq_rb_drop,
    rp_drained,
    rp_ret_bytes,
    rp_timeout,
    rp_resume_empty,
    phy_rx_valid,
    phy_rwds_in,
    phy_dq_in,
    rp_push,
    rp_push_data,
    rp_push_err,
    rp_rel_valid,
    rp_rel_words,
    rp_xw_valid,
    rp_xw_line,
    rp_xw_word,
    rp_xw_data,
    rp_xw_err,
    rp_cmp_valid,
    rp_cmp_fail,
    rp_cmp_pass,
    rp_cpl_valid,
    rp_cpl_status,
    rp_cpl_bytes
);

  `include "els_defs.vh"

  localparam integer CA_PER_W = 3;
  localparam integer PER_W = 13;
  localparam integer SKIP_W = 6;  // returned words before the window or the timeout start
  localparam integer POS_W = 8;
  localparam integer CNT_W = LEN_W + 1;
  localparam integer OP_W = OP_KIND_W + DEST_W + TAG_W + POS_W + LEN_W + 1 + 1 + BUF_CNT_W +
      WRAP_LG_W + 1;

  localparam [PASS_CNT_W-1:0] PASS_TOP = {PASS_CNT_W{1'b1}};

  localparam [1:0] OS_IDLE = 2'd0;
  localparam [1:0] OS_RUN = 2'd1;
  localparam [1:0] OS_FILL = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [127:0] cfg_pattern;
  input wire [CMP_SHIFT_W-1:0] tr_cmp_shift;  // taken with each op

  // OP DESCRIPTORS
  input wire sq_rp_push;
  input wire [OP_KIND_W-1:0] sq_desc_kind;
  input wire [DEST_W-1:0] sq_desc_dest;
  input wire [TAG_W-1:0] sq_desc_tag;
  input wire [POS_W-1:0] sq_desc_pos;
  input wire [LEN_W-1:0] sq_desc_len;
  input wire sq_desc_first;
  input wire sq_desc_last;
  input wire [BUF_CNT_W-1:0] sq_desc_rsv;
  input wire [WRAP_LG_W-1:0] sq_desc_wrap_lg;
  input wire sq_desc_chain;
  output wire rp_op_full;

  // BURST CONTEXT
  input wire sq_rb_start;
  input wire sq_rb_read;
  input wire sq_rb_first;
  input wire [CA_PER_W-1:0] sq_rb_ca;
  input wire [LAT_W-1:0] sq_rb_lat;
  input wire sq_rb_lat_long;  // the burst runs two latency counts
  input wire [TIMEOUT_W-1:0] sq_rb_timeout;
  input wire sq_rb_end;
  input wire [PER_W-1:0] sq_rb_periods;
  input wire [DROP_W-1:0] sq_rb_drop;  // bytes the burst brings ahead of its first piece
  output wire rp_drained;
  output wire [1:0] rp_ret_bytes;
  output wire rp_timeout;
  output wire rp_resume_empty;  // the last resume got no byte of its piece, so its count goes on

  // PHY RETURN
  input wire phy_rx_valid;
  input wire [PHY_RWDS_W-1:0] phy_rwds_in;
  input wire [PHY_DQ_W-1:0] phy_dq_in;

  // READ BUFFER
  output wire rp_push;
  output wire [AXI_DATA_W-1:0] rp_push_data;
  output wire rp_push_err;
  output wire rp_rel_valid;
  output wire [BUF_CNT_W-1:0] rp_rel_words;

  // XIP LINE
  output wire rp_xw_valid;
  output wire [XIP_LINE_W-1:0] rp_xw_line;
  output wire [XIP_WORD_W-1:0] rp_xw_word;
  output wire [AXI_DATA_W-1:0] rp_xw_data;
  output wire rp_xw_err;

  // PATTERN COMPARE
  output wire rp_cmp_valid;
  output wire [DQ_BITS-1:0] rp_cmp_fail;
  output wire [DQ_BITS*PASS_CNT_W-1:0] rp_cmp_pass;  // matched bytes per DQ

  // COMPLETIONS
  output wire rp_cpl_valid;
  output wire [CPL_W-1:0] rp_cpl_status;
  output wire [LEN_W+1-1:0] rp_cpl_bytes;

  // INTAKE

  reg rp_rx_valid_s1;
  reg [PHY_RWDS_W-1:0] rp_rx_rwds_s1;
  reg [PHY_DQ_W-1:0] rp_rx_dq_s1;

  reg rp_burst_q;
  reg rp_read_q;
  reg [SKIP_W-1:0] rp_win_wait_q;
  reg [SKIP_W-1:0] rp_tmo_wait_q;
  reg rp_tmo_ext_q;  // second latency count passed
  reg rp_prev_q;
  reg [TIMEOUT_W-1:0] rp_tmo_cnt_q;
  reg [TIMEOUT_W-1:0] rp_tmo_lim_q;
  reg [TIMEOUT_W-1:0] rp_tmo_save_q;  // count at the cut, for the resume
  reg rp_short_q;  // a traffic piece ended short, and the next later piece resumes it
  reg rp_resume_q;  // this burst resumes a piece that ended short
  reg rp_gain_q;  // a word of this burst brought a byte
  reg rp_carry_q;  // the saved count belongs to the cut piece that resumes next
  reg rp_settled_q;  // a piece of this burst already took the cut or the timeout
  reg rp_timed_out_q;
  reg rp_timeout_q;
  reg [PER_W-1:0] rp_words_q;
  reg rp_end_seen_q;
  reg [PER_W-1:0] rp_periods_q;
  reg rp_done_q;
  reg rp_hold_q;
  reg [7:0] rp_hold_byte_q;
  reg rp_flush_q;
  reg [1:0] rp_state_q;
  reg [DROP_W-1:0] rp_drop_q;  // bytes still to drop ahead of the piece

  // The timeout starts after the latency the sequencer used: one count in variable mode
  // without a collision, two otherwise.
  wire in_win = (rp_win_wait_q == {SKIP_W{1'b0}});
  wire tmo_ext = sq_rb_lat_long && !rp_tmo_ext_q && (sq_rb_lat != {LAT_W{1'b0}});
  wire in_tmo = (rp_tmo_wait_q == {SKIP_W{1'b0}}) && !tmo_ext;
  wire word_rd = rp_rx_valid_s1 && rp_burst_q && rp_read_q;
  wire chg0 = word_rd && in_win && (rp_rx_rwds_s1[0] ^ rp_prev_q);
  wire chg1 = word_rd && in_win && (rp_rx_rwds_s1[1] ^ rp_rx_rwds_s1[0]);
  wire [TIMEOUT_W:0] tmo_next = {1'b0, rp_tmo_cnt_q} + 1'b1;
  // Only a word that brings a byte of the piece restarts the count, and only a word without any
  // byte steps it. A word that brings only dropped bytes, of a lead or of an odd start, leaves it
  // alone, so a lead never brings a resume nearer its timeout while a resume that gets no byte of
  // its own still times out. Words that come back once every piece of the burst is complete are
  // not counted.
  wire receiving = (rp_state_q == OS_RUN);
  wire drop_none = (rp_drop_q == {DROP_W{1'b0}});
  wire drop_one = (rp_drop_q == {{(DROP_W - 1) {1'b0}}, 1'b1});
  wire word_empty = !chg0 && !chg1;
  wire progress = receiving && ((chg0 && chg1 && drop_one) || (!word_empty && drop_none));
  wire tmo_step = in_tmo && receiving && !rp_timed_out_q && word_empty;
  wire tmo_hit = word_rd && tmo_step && (tmo_next >= {1'b0, rp_tmo_lim_q});
  wire bytes_ok = !rp_timed_out_q;

  wire [SKIP_W-1:0] start_win = {{(SKIP_W - CA_PER_W) {1'b0}}, sq_rb_ca} +
      {{(SKIP_W - LAT_W) {1'b0}}, sq_rb_lat};
  wire [SKIP_W-1:0] ext_wait = {{(SKIP_W - LAT_W) {1'b0}}, sq_rb_lat} - 1'b1;

  // The read burst ends once its last word has left the serializer
  wire words_all = rp_end_seen_q && (rp_words_q == rp_periods_q);
  wire flush_req = rp_done_q && rp_read_q && !rp_hold_q && !rp_rx_valid_s1 && !rp_flush_q;
  wire flush_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_rx_valid_s1 <= 1'b0;
      rp_rx_rwds_s1 <= {PHY_RWDS_W{1'b0}};
      rp_rx_dq_s1 <= {PHY_DQ_W{1'b0}};
      rp_burst_q <= 1'b0;
      rp_read_q <= 1'b0;
      rp_win_wait_q <= {SKIP_W{1'b0}};
      rp_tmo_wait_q <= {SKIP_W{1'b0}};
      rp_tmo_ext_q <= 1'b0;
      rp_prev_q <= 1'b0;
      rp_tmo_cnt_q <= {TIMEOUT_W{1'b0}};
      rp_tmo_lim_q <= {TIMEOUT_W{1'b0}};
      rp_timed_out_q <= 1'b0;
      rp_timeout_q <= 1'b0;
      rp_words_q <= {PER_W{1'b0}};
      rp_end_seen_q <= 1'b0;
      rp_periods_q <= {PER_W{1'b0}};
      rp_done_q <= 1'b0;
      rp_flush_q <= 1'b0;
    end else begin
      rp_rx_valid_s1 <= phy_rx_valid;
      rp_rx_rwds_s1 <= phy_rwds_in;
      rp_rx_dq_s1 <= phy_dq_in;
      rp_timeout_q <= tmo_hit;
      if (sq_rb_start) begin
        rp_burst_q <= 1'b1;
        rp_read_q <= sq_rb_read;
        rp_win_wait_q <= start_win;
        rp_tmo_wait_q <= start_win;
        rp_tmo_ext_q <= 1'b0;
        rp_prev_q <= 1'b0;
        rp_tmo_lim_q <= sq_rb_timeout;
        rp_timed_out_q <= 1'b0;
        rp_words_q <= {PER_W{1'b0}};
        rp_end_seen_q <= 1'b0;
        rp_done_q <= 1'b0;
        // only a resume after a resume that got no byte carries its count
        if (sq_rb_read) begin
          rp_tmo_cnt_q <= (!sq_rb_first && rp_carry_q) ? rp_tmo_save_q : {TIMEOUT_W{1'b0}};
        end
      end else begin
        if (sq_rb_end) begin
          rp_end_seen_q <= 1'b1;
          rp_periods_q  <= sq_rb_periods;
        end
        if (rp_rx_valid_s1 && rp_burst_q) begin
          rp_words_q <= rp_words_q + 1'b1;
          if (rp_read_q) begin
            if (!in_win) begin
              rp_win_wait_q <= rp_win_wait_q - 1'b1;
            end else begin
              rp_prev_q <= rp_rx_rwds_s1[1];
            end
            if (rp_tmo_wait_q != {SKIP_W{1'b0}}) begin
              rp_tmo_wait_q <= rp_tmo_wait_q - 1'b1;
            end else if (tmo_ext) begin
              rp_tmo_wait_q <= ext_wait;
              rp_tmo_ext_q  <= 1'b1;
            end
            if (progress) begin
              rp_tmo_cnt_q <= {TIMEOUT_W{1'b0}};
            end else if (tmo_step) begin
              rp_tmo_cnt_q <= tmo_next[TIMEOUT_W-1:0];
            end
            if (tmo_hit) begin
              rp_timed_out_q <= 1'b1;
            end
          end
        end
        if (rp_burst_q && words_all && !rp_done_q) begin
          rp_done_q <= 1'b1;
        end
        // a write or register burst has no ops to settle
        if (rp_done_q && !rp_read_q) begin
          rp_burst_q <= 1'b0;
          rp_done_q  <= 1'b0;
        end
        if (flush_req) begin
          rp_flush_q <= 1'b1;
        end else if (flush_clear) begin
          rp_flush_q <= 1'b0;
          rp_burst_q <= 1'b0;
          rp_done_q  <= 1'b0;
        end
      end
    end
  end

  // SERIALIZER
  // Words come at least two cycles apart, so the second byte of a word always has a free cycle.
  wire byte_valid = rp_hold_q || ((chg0 || chg1) && bytes_ok);
  wire [7:0] byte_data = rp_hold_q ? rp_hold_byte_q : (chg0 ? rp_rx_dq_s1[7:0] : rp_rx_dq_s1[15:8]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_hold_q <= 1'b0;
      rp_hold_byte_q <= 8'd0;
    end else begin
      rp_hold_q <= chg0 && chg1 && bytes_ok;
      rp_hold_byte_q <= rp_rx_dq_s1[15:8];
    end
  end

  // OP QUEUE

  wire op_empty;
  wire op_full;
  wire [OP_W-1:0] op_head;
  wire op_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the full and empty flags are used
  wire [2:0] op_count;
  /* verilator lint_on UNUSEDSIGNAL */

  els_fifo #(
      .DEPTH (4),
      .ADDR_W(2),
      .DATA_W(OP_W)
  ) u_op_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(sq_rp_push),
      .push_data({
        sq_desc_kind,
        sq_desc_dest,
        sq_desc_tag,
        sq_desc_pos,
        sq_desc_len,
        sq_desc_first,
        sq_desc_last,
        sq_desc_rsv,
        sq_desc_wrap_lg,
        sq_desc_chain
      }),
      .full(op_full),
      .pop(op_pop),
      .pop_data(op_head),
      .empty(op_empty),
      .count(op_count)
  );

  wire [OP_KIND_W-1:0] head_kind;
  wire [DEST_W-1:0] head_dest;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only XIP fills use the tag, as their line number
  wire [TAG_W-1:0] head_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [POS_W-1:0] head_pos;
  wire [LEN_W-1:0] head_len;
  wire head_first;
  wire head_last;
  wire [BUF_CNT_W-1:0] head_rsv;
  wire [WRAP_LG_W-1:0] head_wrap_lg;
  wire head_chain;

  assign {head_kind, head_dest, head_tag, head_pos, head_len, head_first, head_last, head_rsv,
          head_wrap_lg, head_chain} = op_head;

  // OP PROCESSING

  reg [DEST_W-1:0] rp_dest_q;
  reg [XIP_LINE_W-1:0] rp_line_q;
  reg [POS_W-1:0] rp_pos_q;  // address of the next byte of the op
  reg rp_last_q;
  reg [BUF_CNT_W-1:0] rp_rsv_q;
  reg [WRAP_LG_W-1:0] rp_wrap_lg_q;
  reg [3:0] rp_pat_q;  // pattern byte of the next op byte
  reg [CMP_SHIFT_W-1:0] rp_shift_q;
  reg [CNT_W-1:0] rp_left_q;  // bytes of the op still to place
  reg [CNT_W-1:0] rp_rcvd_q;  // bytes of the op received from the device
  reg [BUF_CNT_W-1:0] rp_pushed_q;
  reg [AXI_DATA_W-1:0] rp_asm_q;
  reg rp_asm_err_q;
  reg rp_fresh_q;  // next byte starts a new entry, so the assembly word is empty
  reg [DQ_BITS-1:0] rp_fail_q;
  reg [DQ_BITS*PASS_CNT_W-1:0] rp_pass_q;

  reg rp_push_q;
  reg [AXI_DATA_W-1:0] rp_push_data_q;
  reg rp_push_err_q;
  reg rp_xw_valid_q;
  reg [XIP_WORD_W-1:0] rp_xw_word_q;
  reg [XIP_LINE_W-1:0] rp_xw_line_q;
  reg rp_rel_valid_q;
  reg [BUF_CNT_W-1:0] rp_rel_words_q;
  reg rp_cmp_valid_q;
  reg [DQ_BITS-1:0] rp_cmp_fail_q;
  reg [DQ_BITS*PASS_CNT_W-1:0] rp_cmp_pass_q;
  reg rp_cpl_valid_q;
  reg [CPL_W-1:0] rp_cpl_status_q;
  reg [CNT_W-1:0] rp_cpl_bytes_q;

  wire run = (rp_state_q == OS_RUN);
  wire fill = (rp_state_q == OS_FILL);
  wire take = run && byte_valid;
  wire use_byte = take && drop_none;
  wire final_byte = (rp_left_q == {{(CNT_W - 1) {1'b0}}, 1'b1});
  wire op_fin = use_byte && final_byte;

  // wrap-aware address step
  wire [POS_W-1:0] wrap_mask = (rp_wrap_lg_q == {WRAP_LG_W{1'b0}}) ? {POS_W{1'b1}} :
      ~({POS_W{1'b1}} << rp_wrap_lg_q);
  wire [2:0] lane = rp_pos_q[2:0];
  wire [3:0] to_word_end = 4'd8 - {1'b0, lane};
  wire fill_end = (rp_left_q <= {{(CNT_W - 4) {1'b0}}, to_word_end});
  wire [3:0] step = fill ? (fill_end ? rp_left_q[3:0] : to_word_end) : 4'd1;
  wire [POS_W-1:0] pos_sum = rp_pos_q + {{(POS_W - 4) {1'b0}}, step};
  wire [POS_W-1:0] pos_next = (rp_pos_q & ~wrap_mask) | (pos_sum & wrap_mask);

  // byte merge
  wire [AXI_DATA_W-1:0] asm_base = rp_fresh_q ? {AXI_DATA_W{1'b0}} : rp_asm_q;
  wire asm_err_base = rp_fresh_q ? 1'b0 : rp_asm_err_q;
  reg [AXI_DATA_W-1:0] asm_merged;
  integer i;
  always @(*) begin
    asm_merged = asm_base;
    for (i = 0; i < AXI_STRB_W; i = i + 1) begin
      if (lane == i[2:0]) begin
        asm_merged[i*8+:8] = byte_data;
      end
    end
  end

  // word completion
  wire byte_word_end = use_byte && ((lane == 3'd7) || (final_byte && rp_last_q));
  wire fill_word_end = fill && ((!fill_end) || (to_word_end == rp_left_q[3:0]) || rp_last_q);
  wire word_out = byte_word_end || fill_word_end;
  wire word_err = fill || asm_err_base;
  wire fill_done = fill && fill_end;

  // piece completion
  // Only the piece that was receiving when the burst ended times out. Pieces chained behind it
  // are cut with no byte, so their entries stay healthy.
  wire settle = run && rp_flush_q && !byte_valid;
  wire settle_tmo = settle && rp_timed_out_q && !rp_settled_q;
  wire settle_cut = settle && !settle_tmo;
  wire cpl = op_fin || settle_cut || fill_done;
  wire [BUF_CNT_W-1:0] pushed_next = rp_pushed_q + {{(BUF_CNT_W - 1) {1'b0}}, word_out};
  wire [CPL_W-1:0] cpl_status = op_fin ? CPL_OK : (settle_cut ? CPL_CUT : CPL_TIMEOUT);

  // pattern bytes, byte i of the op against pattern byte (i + shift) mod 16
  // A shifted compare skips the byte whose neighbour lies outside the op, because that beat was
  // never clocked and carries no pattern byte.
  wire [7:0] pat_byte = cfg_pattern[rp_pat_q*8+:8];
  wire cmp_edge = ((rp_shift_q == CMP_SHIFT_NEXT) && final_byte) ||
      ((rp_shift_q == CMP_SHIFT_PREV) && (rp_rcvd_q == {CNT_W{1'b0}}));
  wire [DQ_BITS-1:0] fail_next = rp_fail_q |
      ((use_byte && !cmp_edge) ? (byte_data ^ pat_byte) : 8'd0);

  // Matched bytes per DQ. A count stops at its top, which only a 16-byte training read can reach.
  wire cmp_byte = use_byte && !cmp_edge;
  wire [DQ_BITS-1:0] byte_match = ~(byte_data ^ pat_byte);
  reg [DQ_BITS*PASS_CNT_W-1:0] pass_next;
  integer dq;
  always @(*) begin
    pass_next = rp_pass_q;
    for (dq = 0; dq < DQ_BITS; dq = dq + 1) begin
      if (cmp_byte && byte_match[dq] && (rp_pass_q[dq*PASS_CNT_W+:PASS_CNT_W] != PASS_TOP)) begin
        pass_next[dq*PASS_CNT_W+:PASS_CNT_W] = rp_pass_q[dq*PASS_CNT_W+:PASS_CNT_W] + 1'b1;
      end
    end
  end

  wire [3:0] pat_start = (tr_cmp_shift == CMP_SHIFT_NEXT) ? 4'd1 :
      ((tr_cmp_shift == CMP_SHIFT_PREV) ? 4'd15 : 4'd0);

  wire load = !op_empty && (!rp_flush_q || head_chain) && ((rp_state_q == OS_IDLE) || cpl);
  assign op_pop = load;
  assign flush_clear = rp_flush_q && (rp_state_q == OS_IDLE) && (op_empty || !head_chain);

  wire dest_rbuf = (rp_dest_q == DEST_RBUF);
  wire dest_xip = (rp_dest_q == DEST_XIP);
  wire dest_cmp = (rp_dest_q == DEST_CMP);

  // TIMEOUT CARRY AND OUTPUT STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_settled_q  <= 1'b0;
      rp_carry_q    <= 1'b0;
      rp_tmo_save_q <= {TIMEOUT_W{1'b0}};
      rp_state_q <= OS_IDLE;
      rp_dest_q <= DEST_RBUF;
      rp_line_q <= {XIP_LINE_W{1'b0}};
      rp_pos_q <= {POS_W{1'b0}};
      rp_last_q <= 1'b0;
      rp_rsv_q <= {BUF_CNT_W{1'b0}};
      rp_wrap_lg_q <= {WRAP_LG_W{1'b0}};
      rp_pat_q <= 4'd0;
      rp_shift_q <= CMP_SHIFT_NONE;
      rp_left_q <= {CNT_W{1'b0}};
      rp_rcvd_q <= {CNT_W{1'b0}};
      rp_drop_q <= {DROP_W{1'b0}};
      rp_pushed_q <= {BUF_CNT_W{1'b0}};
      rp_asm_q <= {AXI_DATA_W{1'b0}};
      rp_asm_err_q <= 1'b0;
      rp_fresh_q <= 1'b1;
      rp_fail_q <= {DQ_BITS{1'b0}};
      rp_pass_q <= {(DQ_BITS * PASS_CNT_W) {1'b0}};
      rp_short_q <= 1'b0;
      rp_resume_q <= 1'b0;
      rp_gain_q <= 1'b0;
    end else begin
      if (sq_rb_start) begin
        rp_settled_q <= 1'b0;
        rp_gain_q <= 1'b0;
        if (sq_rb_read) begin
          rp_resume_q <= !sq_rb_first && rp_short_q;
        end
        if (sq_rb_read && !sq_rb_first) begin
          rp_short_q <= 1'b0;
          rp_carry_q <= 1'b0;
        end
      end else begin
        if (progress) begin
          rp_gain_q <= 1'b1;
        end
        // Pattern reads are never resumed, so they leave the state of a cut traffic piece alone.
        // A resume that got no byte passes its count on, so a device that never toggles RWDS ends
        // in a timeout also where a page end stops every resume early.
        if (settle) begin
          rp_settled_q <= 1'b1;
          if (!rp_settled_q && !dest_cmp) begin
            rp_short_q <= !rp_timed_out_q;
            rp_carry_q <= !rp_timed_out_q && rp_resume_q && !rp_gain_q;
            rp_tmo_save_q <= rp_tmo_cnt_q;
          end
        end
      end
      // settle a cut or timed-out piece, or place bytes
      if (settle_tmo) begin
        rp_state_q <= OS_FILL;
      end else if (cpl) begin
        rp_state_q <= OS_IDLE;
      end

      if (take && !drop_none) begin
        rp_drop_q <= rp_drop_q - 1'b1;
      end
      if (use_byte || fill) begin
        rp_pat_q <= rp_pat_q + step;
        rp_left_q <= rp_left_q - {{(CNT_W - 4) {1'b0}}, step};
        rp_pos_q <= pos_next;
        rp_pushed_q <= pushed_next;
      end

      // The comparator takes its bytes directly. A pattern read that runs between a cut piece
      // and its resume must leave the partial word of that piece as it is.
      if ((use_byte || fill) && !dest_cmp) begin
        rp_fresh_q <= 1'b0;
        if (word_out) begin
          rp_asm_q <= {AXI_DATA_W{1'b0}};
          rp_asm_err_q <= 1'b0;
        end else begin
          rp_asm_q <= fill ? asm_base : asm_merged;
          rp_asm_err_q <= word_err;
        end
      end
      if (use_byte) begin
        rp_rcvd_q <= rp_rcvd_q + 1'b1;
        rp_fail_q <= fail_next;
        rp_pass_q <= pass_next;
      end

      if (load) begin
        rp_state_q <= (head_kind == OP_SKIP) ? OS_FILL : OS_RUN;
        rp_dest_q <= head_dest;
        rp_line_q <= head_tag[XIP_LINE_W-1:0];
        rp_pos_q <= head_pos;
        rp_last_q <= head_last;
        rp_rsv_q <= head_rsv;
        rp_wrap_lg_q <= head_wrap_lg;
        rp_pat_q <= pat_start;
        rp_shift_q <= tr_cmp_shift;
        rp_left_q <= {1'b0, head_len} + 1'b1;
        rp_rcvd_q <= {CNT_W{1'b0}};
        rp_drop_q <= {{(DROP_W - 1) {1'b0}}, head_pos[0] && (head_kind != OP_SKIP)};
        rp_pushed_q <= {BUF_CNT_W{1'b0}};
        rp_fail_q <= {DQ_BITS{1'b0}};
        rp_pass_q <= {(DQ_BITS * PASS_CNT_W) {1'b0}};
        // A first piece that gets no byte leaves the word kept by a cut piece alone
        if (head_dest != DEST_CMP) begin
          rp_fresh_q <= head_first;
        end
      end

      // The first piece of a burst is loaded before CS# falls, so the burst's own count of bytes
      // ahead of it, a lead included, replaces the one its descriptor gave.
      if (sq_rb_start && sq_rb_read) begin
        rp_drop_q <= sq_rb_drop;
      end
    end
  end

  // OUTPUT REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_push_q <= 1'b0;
      rp_push_data_q <= {AXI_DATA_W{1'b0}};
      rp_push_err_q <= 1'b0;
      rp_xw_valid_q <= 1'b0;
      rp_xw_word_q <= {XIP_WORD_W{1'b0}};
      rp_xw_line_q <= {XIP_LINE_W{1'b0}};
      rp_rel_valid_q <= 1'b0;
      rp_rel_words_q <= {BUF_CNT_W{1'b0}};
      rp_cmp_valid_q <= 1'b0;
      rp_cmp_fail_q <= {DQ_BITS{1'b0}};
      rp_cmp_pass_q <= {(DQ_BITS * PASS_CNT_W) {1'b0}};
      rp_cpl_valid_q <= 1'b0;
      rp_cpl_status_q <= CPL_OK;
      rp_cpl_bytes_q <= {CNT_W{1'b0}};
    end else begin
      rp_push_q <= word_out && dest_rbuf;
      rp_xw_valid_q <= word_out && dest_xip;
      if (word_out) begin
        rp_push_data_q <= fill ? asm_base : asm_merged;
        rp_push_err_q  <= word_err;
        rp_xw_word_q   <= rp_pos_q[5:3];
        rp_xw_line_q   <= rp_line_q;
      end
      rp_cpl_valid_q <= cpl;
      rp_rel_valid_q <= cpl && dest_rbuf && (rp_rsv_q != pushed_next);
      rp_cmp_valid_q <= cpl && dest_cmp;
      if (cpl) begin
        rp_cpl_status_q <= cpl_status;
        rp_cpl_bytes_q  <= rp_rcvd_q + {{(CNT_W - 1) {1'b0}}, use_byte};
        rp_rel_words_q  <= rp_rsv_q - pushed_next;
        rp_cmp_fail_q   <= fail_next;
        rp_cmp_pass_q   <= pass_next;
      end
    end
  end

  assign rp_op_full = op_full;
  assign rp_drained = !rp_burst_q && (rp_state_q == OS_IDLE) && op_empty && !rp_hold_q;
  assign rp_ret_bytes = {chg0 && chg1, chg0 ^ chg1};
  assign rp_timeout = rp_timeout_q;
  assign rp_resume_empty = rp_carry_q;

  assign rp_push = rp_push_q;
  assign rp_push_data = rp_push_data_q;
  assign rp_push_err = rp_push_err_q;
  assign rp_rel_valid = rp_rel_valid_q;
  assign rp_rel_words = rp_rel_words_q;
  assign rp_xw_valid = rp_xw_valid_q;
  assign rp_xw_line = rp_xw_line_q;
  assign rp_xw_word = rp_xw_word_q;
  assign rp_xw_data = rp_push_data_q;
  assign rp_xw_err = rp_push_err_q;
  assign rp_cmp_valid = rp_cmp_valid_q;
  assign rp_cmp_fail = rp_cmp_fail_q;
  assign rp_cmp_pass = rp_cmp_pass_q;
  assign rp_cpl_valid = rp_cpl_valid_q;
  assign rp_cpl_status = rp_cpl_status_q;
  assign rp_cpl_bytes = rp_cpl_bytes_q;

endmodule
