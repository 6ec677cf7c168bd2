// Command sequencer: template CA, latency count, data phase, CS# and CK control.
module els_seq (
    clk,
    rst_n,
    cfg_var_lat,
    cfg_lat,
    cfg_ck_div,
    cfg_wrap_lg,
    cfg_page_lg,
    cfg_cs_max,
    cfg_hmin,
    cfg_timeout,
    cfg_wake_pulse,
    dt_strobe,
    dt_deskew,
    dt_moving,
    sq_tt_idx,
    tt_entry,
    sc_op_valid,
    sq_op_ready,
    sc_op_kind,
    sc_op_chain,
    sc_op_cs,
    sc_op_tmpl,
    sc_op_addr,
    sc_op_len,
    sc_op_dest,
    sc_op_tag,
    sc_op_first,
    sc_op_last,
    sc_op_rsv,
    sc_op_strobe,
    sc_op_deskew,
    sq_burst_open,
    sq_idle,
    sq_mt_end,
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
    sq_rp_push,
    rp_op_full,
    sq_wp_push,
    wp_op_full,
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
    sq_wp_take,
    wp_data,
    wp_mask,
    phy_ck_en,
    phy_ck_div,
    phy_cs_n,
    phy_dq_out,
    phy_dq_oe,
    phy_rwds_out,
    phy_rwds_oe,
    phy_rx_valid,
    phy_rwds_in,
    phy_strobe_code,
    phy_deskew_code
);

  `include "els_defs.vh"

  localparam integer CA_PER_W = 3;  // CA periods, 0 to 4
  localparam integer LAT_CNT_W = 6;  // latency periods left, up to 2 x 16
  localparam integer PER_W = 13;  // periods of one burst
  localparam integer SLACK_W = 15;  // signed byte slack of the data phase
  localparam integer OUT_W = 6;  // periods whose word has not returned
  localparam integer WADDR_W = 32;
  localparam integer DESC_POS_W = 8;  // low address bits the read and write paths follow
  localparam integer PAGE_OFF_W = 16;  // byte offset inside the largest page

  localparam [DESKEW_BUS_W-1:0] DESKEW_RESET = {(DESKEW_BUS_W / DESKEW_W) {DESKEW_HOME}};

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_TMPL = 3'd1;
  localparam [2:0] ST_FIELD = 3'd2;
  localparam [2:0] ST_PLACE = 3'd3;
  localparam [2:0] ST_CS = 3'd4;
  localparam [2:0] ST_RUN = 3'd5;
  localparam [2:0] ST_WAKE = 3'd6;

  input wire clk;
  input wire rst_n;

  // CONFIGURATION OF THE TWO CS
  input wire [CS_PER_CH-1:0] cfg_var_lat;
  input wire [CS_PER_CH*LAT_W-1:0] cfg_lat;
  input wire [CS_PER_CH-1:0] cfg_ck_div;
  input wire [CS_PER_CH*WRAP_LG_W-1:0] cfg_wrap_lg;
  input wire [CS_PER_CH*PAGE_LG_W-1:0] cfg_page_lg;
  input wire [CS_PER_CH*CS_MAX_W-1:0] cfg_cs_max;
  input wire [CS_PER_CH*CS_HMIN_W-1:0] cfg_hmin;
  input wire [CS_PER_CH*TIMEOUT_W-1:0] cfg_timeout;
  input wire [CS_PER_CH*WAKE_PULSE_W-1:0] cfg_wake_pulse;

  // LIVE CODES OF THE TWO CS
  input wire [CS_PER_CH*STROBE_W-1:0] dt_strobe;
  input wire [CS_PER_CH*DESKEW_BUS_W-1:0] dt_deskew;
  input wire [CS_PER_CH-1:0] dt_moving;  // a decided change lands at a later edge

  // TEMPLATE TABLE
  output wire [TMPL_IDX_W-1:0] sq_tt_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  // The op kind decides latency and data direction, so the template flags go unread
  input wire [TMPL_ENTRY_W-1:0] tt_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // OPS FROM THE SCHEDULER
  input wire sc_op_valid;
  output wire sq_op_ready;
  input wire [OP_KIND_W-1:0] sc_op_kind;
  input wire sc_op_chain;
  input wire sc_op_cs;
  input wire [TMPL_IDX_W-1:0] sc_op_tmpl;
  input wire [DEV_ADDR_W-1:0] sc_op_addr;
  input wire [LEN_W-1:0] sc_op_len;
  input wire [DEST_W-1:0] sc_op_dest;
  input wire [TAG_W-1:0] sc_op_tag;
  input wire sc_op_first;
  input wire sc_op_last;
  input wire [BUF_CNT_W-1:0] sc_op_rsv;
  input wire [STROBE_W-1:0] sc_op_strobe;  // codes of a pattern read
  input wire [DESKEW_BUS_W-1:0] sc_op_deskew;
  output wire sq_burst_open;
  output wire sq_idle;
  output wire sq_mt_end;

  // OP DESCRIPTORS TO THE READ AND WRITE PATHS
  output wire [OP_KIND_W-1:0] sq_desc_kind;
  output wire [DEST_W-1:0] sq_desc_dest;
  output wire [TAG_W-1:0] sq_desc_tag;
  output wire [DESC_POS_W-1:0] sq_desc_pos;
  output wire [LEN_W-1:0] sq_desc_len;
  output wire sq_desc_first;
  output wire sq_desc_last;
  output wire [BUF_CNT_W-1:0] sq_desc_rsv;
  output wire [WRAP_LG_W-1:0] sq_desc_wrap_lg;
  output wire sq_desc_chain;
  output wire sq_rp_push;
  input wire rp_op_full;
  output wire sq_wp_push;
  input wire wp_op_full;

  // BURST CONTEXT TO THE READ PATH
  output wire sq_rb_start;
  output wire sq_rb_read;
  output wire sq_rb_first;
  output wire [CA_PER_W-1:0] sq_rb_ca;
  output wire [LAT_W-1:0] sq_rb_lat;
  output wire sq_rb_lat_long;
  output wire [TIMEOUT_W-1:0] sq_rb_timeout;
  output wire sq_rb_end;
  output wire [PER_W-1:0] sq_rb_periods;
  output wire [DROP_W-1:0] sq_rb_drop;  // bytes the burst brings ahead of its first piece
  input wire rp_drained;
  input wire [1:0] rp_ret_bytes;
  input wire rp_timeout;
  input wire rp_resume_empty;

  // WRITE DATA
  output wire sq_wp_take;
  input wire [PHY_DQ_W-1:0] wp_data;
  input wire [PHY_RWDS_W-1:0] wp_mask;

  // PHY
  output wire phy_ck_en;
  output wire phy_ck_div;
  output wire [CS_PER_CH-1:0] phy_cs_n;
  output wire [PHY_DQ_W-1:0] phy_dq_out;
  output wire phy_dq_oe;
  output wire [PHY_RWDS_W-1:0] phy_rwds_out;
  output wire phy_rwds_oe;
  input wire phy_rx_valid;
  input wire [PHY_RWDS_W-1:0] phy_rwds_in;
  output wire [STROBE_W-1:0] phy_strobe_code;
  output wire [DESKEW_BUS_W-1:0] phy_deskew_code;

  // STATE
  reg [2:0] sq_state_q;
  reg [2:0] sq_state_d;

  reg [OP_KIND_W-1:0] sq_kind_q;
  reg sq_cs_q;
  reg [TMPL_IDX_W-1:0] sq_tmpl_q;
  reg [DEV_ADDR_W-1:0] sq_addr_q;
  reg [LEN_W-1:0] sq_len_q;
  reg [DEST_W-1:0] sq_dest_q;
  reg [TAG_W-1:0] sq_tag_q;
  reg sq_first_q;
  reg sq_last_q;
  reg [BUF_CNT_W-1:0] sq_rsv_q;
  reg [WRAP_LG_W-1:0] sq_wrap_lg_q;
  reg sq_chain_q;
  reg sq_burst_first_q;
  reg sq_rp_push_q;
  reg sq_wp_push_q;
  reg sq_accept_q;
  reg [SLACK_W-1:0] sq_add_q;  // two bytes per period of a chained op, or a lead
  reg sq_add_valid_q;
  reg sq_add_room_q;  // the added bytes are a lead, so they also add page room
  reg [PAGE_OFF_W-1:0] sq_end_q;  // page offset of the last byte of the burst so far
  reg sq_end_wrap_q;  // the burst is a device wrap, so the device never leaves its container
  reg sq_tail_ok_q;  // one more period for a single owed byte stays inside the page
  reg [PAGE_OFF_W-2:0] sq_start_q;  // page word offset of the first word of the burst
  reg [DROP_W-1:0] sq_drop_q;

  reg [TF_CA_W-1:0] sq_ca_const_q;
  reg [TF_LO_POS_W-1:0] sq_lo_pos_q;
  reg [TF_HI_POS_W-1:0] sq_hi_pos_q;
  reg [TF_HI_W_W-1:0] sq_hi_w_q;
  reg [TF_REG_DATA_W-1:0] sq_reg_data_q;
  reg [CA_PER_W-1:0] sq_ca_per_q;
  reg [WADDR_W-1:0] sq_lo_val_q;
  reg [WADDR_W-1:0] sq_lo_mask_q;
  reg [WADDR_W-1:0] sq_hi_src_q;
  reg [TF_CA_W-1:0] sq_lo_sh_q;
  reg [TF_CA_W-1:0] sq_lo_fm_q;
  reg [WADDR_W-1:0] sq_hi_val_q;
  reg [WADDR_W-1:0] sq_hi_mask_q;
  reg [TF_CA_W-1:0] sq_ca_q;

  reg [1:0] sq_ph_q;
  reg [CA_PER_W-1:0] sq_ca_left_q;
  reg [LAT_CNT_W-1:0] sq_lat_left_q;
  reg sq_var_pend_q;
  reg sq_lat_long_q;  // two latency counts in this burst
  reg sq_reg_pend_q;
  reg sq_data_rd_q;
  reg sq_data_wr_q;
  reg [SLACK_W-1:0] sq_slack_q;
  reg [SLACK_W-1:0] sq_miss_q;  // bytes of the burst not yet returned
  reg [PAGE_OFF_W-1:0] sq_room_q;  // page bytes left if every word in flight brings two, minus one
  reg sq_care_q;  // the burst resumes a piece, so no word in flight counts as delivered
  reg sq_short_q;  // the last traffic read burst ended with bytes missing
  reg sq_tmo_seen_q;  // the read burst timed out
  reg [PER_W-1:0] sq_periods_q;
  reg [PER_W-1:0] sq_end_next_q;  // CS# low cycles if one more period is emitted
  reg sq_stop_q;
  reg [WAKE_PULSE_W-1:0] sq_wake_cnt_q;
  reg [CS_HMIN_W-1:0] sq_hi_cnt_q;
  reg sq_hi_cs_q;  // CS of the last burst, whose HMIN holds both CS# high
  reg [OUT_W-1:0] sq_out_q;
  reg [RXDLY_W-1:0] sq_quiet_q;  // cycles left before the first burst after reset
  reg [RXDLY_W-1:0] sq_rx_dly_q;  // receive delay of the last burst
  reg [RXDLY_W-1:0] sq_dly_cnt_q;
  reg sq_dly_arm_q;  // CS# fell and the first period is not out yet
  reg sq_dly_run_q;  // the first period is out and its word not back

  reg sq_rx_valid_s1;
  reg [CA_PER_W-1:0] sq_ret_ca_q;  // CA words still to return
  reg [LAT_CNT_W-1:0] sq_ret_lat_q;  // latency words still to return
  reg [CA_PER_W-1:0] sq_pin_ca_q;  // CA words still to return, counted at the PHY pins
  reg sq_ca_seen_q;
  reg sq_collision_q;

  reg sq_ck_en_q;
  reg sq_ck_div_q;
  reg [CS_PER_CH-1:0] sq_cs_n_q;
  reg [PHY_DQ_W-1:0] sq_dq_out_q;
  reg sq_dq_oe_q;
  reg [PHY_RWDS_W-1:0] sq_rwds_out_q;
  reg sq_rwds_oe_q;
  reg [STROBE_W-1:0] sq_strobe_q;
  reg [DESKEW_BUS_W-1:0] sq_deskew_q;

  reg sq_rb_start_q;
  reg sq_rb_end_q;
  reg [PER_W-1:0] sq_rb_periods_q;
  reg sq_mt_end_q;

  // PER-CS CONFIGURATION
  wire [LAT_W-1:0] op_lat = cfg_lat[sq_cs_q*LAT_W+:LAT_W];
  wire op_var_lat = cfg_var_lat[sq_cs_q];
  wire [CS_MAX_W-1:0] op_cs_max = cfg_cs_max[sq_cs_q*CS_MAX_W+:CS_MAX_W];
  wire [TIMEOUT_W-1:0] op_timeout = cfg_timeout[sq_cs_q*TIMEOUT_W+:TIMEOUT_W];
  wire [WAKE_PULSE_W-1:0] in_wake_pulse = cfg_wake_pulse[sc_op_cs*WAKE_PULSE_W+:WAKE_PULSE_W];
  wire [CS_HMIN_W-1:0] hi_hmin = cfg_hmin[sq_hi_cs_q*CS_HMIN_W+:CS_HMIN_W];
  wire [WRAP_LG_W-1:0] in_wrap_lg = cfg_wrap_lg[sc_op_cs*WRAP_LG_W+:WRAP_LG_W];

  // OP CLASSES
  wire in_is_rd = (sc_op_kind == OP_RD) || (sc_op_kind == OP_PAT);
  wire in_is_pat = (sc_op_kind == OP_PAT);
  wire in_is_wr = (sc_op_kind == OP_WR);
  wire in_is_skip = (sc_op_kind == OP_SKIP);
  wire in_is_wake = (sc_op_kind == OP_WAKE);
  wire in_dev_wrap = (sc_op_tmpl == TMPL_WRAP_RD) || (sc_op_tmpl == TMPL_WRAP_WR);
  wire run_is_rd = (sq_kind_q == OP_RD) || (sq_kind_q == OP_PAT);
  wire run_dev_wrap = (sq_tmpl_q == TMPL_WRAP_RD) || (sq_tmpl_q == TMPL_WRAP_WR);
  wire run_mt = (sq_kind_q == OP_REG) || (sq_kind_q == OP_WAKE);
  wire run_live = (sq_kind_q != OP_PAT);

  // LIVE CODES
  // A burst that runs with the live codes of its CS takes them in the CA placement cycle. If
  // they move in that cycle, CS# stays high one more cycle and the new ones are taken. A
  // firmware write, load or apply already decided reaches the live codes a few edges late, so
  // CS# also stays high while the tracker flags one for the CS.
  wire [STROBE_W-1:0] live_strobe = dt_strobe[sq_cs_q*STROBE_W+:STROBE_W];
  wire [DESKEW_BUS_W-1:0] live_deskew = dt_deskew[sq_cs_q*DESKEW_BUS_W+:DESKEW_BUS_W];
  wire codes_moved = run_live && (dt_moving[sq_cs_q] || (sq_strobe_q != live_strobe) ||
      (sq_deskew_q != live_deskew));
  wire cs_fall = (sq_state_q == ST_CS) && !codes_moved;

  // ACCEPT
  wire drained = (sq_out_q == {OUT_W{1'b0}}) && rp_drained;
  wire hmin_ok = (sq_hi_cnt_q >= hi_hmin);
  wire path_room = in_is_wr ? !wp_op_full : ((in_is_rd || in_is_skip) ? !rp_op_full : 1'b1);
  wire quiet = (sq_quiet_q == {RXDLY_W{1'b0}});
  wire new_ok = (sq_state_q == ST_IDLE) && !sc_op_chain && drained && hmin_ok && path_room && quiet;

  // A chained op joins only a linear traffic burst with at least two periods of slack left
  wire open_kind = (sq_kind_q == OP_RD) || (sq_kind_q == OP_WR);
  wire slack_big = !sq_slack_q[SLACK_W-1] && (sq_slack_q > 3);
  wire burst_open = open_kind && !run_dev_wrap && !sq_stop_q && slack_big &&
      ((sq_state_q == ST_TMPL) || (sq_state_q == ST_FIELD) || (sq_state_q == ST_PLACE) ||
       (sq_state_q == ST_CS) || (sq_state_q == ST_RUN));
  wire chain_ok = burst_open && sc_op_chain && !sq_accept_q && (sc_op_kind == sq_kind_q) &&
      (sc_op_cs == sq_cs_q) && !in_dev_wrap && path_room;

  wire accept = sc_op_valid && (new_ok || chain_ok);
  wire accept_new = accept && !sc_op_chain;

  // Two bytes for each period of the op, counted from its even start
  localparam [SLACK_W-1:0] TWO = 2;
  wire [SLACK_W-1:0] in_bytes = {{(SLACK_W - LEN_W) {1'b0}}, sc_op_len} +
      {{(SLACK_W - 1) {1'b0}}, sc_op_addr[0]} + TWO;
  wire [SLACK_W-1:0] in_bytes2 = in_bytes & ~{{(SLACK_W - 1) {1'b0}}, 1'b1};

  // LAST BEAT OF THE BURST
  wire [PAGE_LG_W-1:0] run_page_lg = cfg_page_lg[sq_cs_q*PAGE_LG_W+:PAGE_LG_W];
  wire [PAGE_OFF_W-1:0] page_mask = ~({PAGE_OFF_W{1'b1}} << run_page_lg);
  wire end_page_last = &(sq_end_q | ~page_mask);

  // RESUME LEAD
  // A resume whose first missing byte lies close to the page end starts its device burst a lead
  // span before the page end, so that a pause right after its first data beat leaves page room
  // for every period in flight and the burst clocks through it. ceil((R + 3) / K) periods can be
  // in flight before a returned word reaches the period decision. The span is two bytes for each
  // and one word more, so it is never held in that pause. It is taken in the template cycle from
  // registered values, ahead of the CA placement.
  wire [DROP_W-1:0] dly_wide = {{(DROP_W - RXDLY_W) {1'b0}}, sq_rx_dly_q};
  wire [DROP_W-1:0] half_last = (dly_wide + 6'd4) | 6'd1;
  wire [DROP_W-1:0] quarter_last = ((dly_wide + 6'd6) >> 1) | 6'd1;
  wire [DROP_W-1:0] lead_last = sq_ck_div_q ? quarter_last : half_last;  // lead span minus one
  wire [PAGE_OFF_W-1:0] page_after = page_mask & ~sq_addr_q[PAGE_OFF_W-1:0];
  // A resume after one that got no byte of its piece takes no lead. A lead resume that the CS#
  // limit cuts before its piece can leave the count and the piece as they were, so the next
  // resume starts at the piece's word instead, which gets a byte or steps the count. The read
  // path settles the flag before it reports drained, so it is final when the op is accepted.
  wire lead_on = sq_care_q && !sq_end_wrap_q && !rp_resume_empty &&
      (page_after < {{(PAGE_OFF_W - DROP_W) {1'b0}}, lead_last});
  wire lead_take = (sq_state_q == ST_TMPL) && lead_on;
  wire [DROP_W-1:0] lead_bytes = lead_last - page_after[DROP_W-1:0];
  wire [SLACK_W-1:0] lead_even = {{(SLACK_W - DROP_W) {1'b0}}, lead_bytes[DROP_W-1:1], 1'b0};
  wire [PAGE_OFF_W-2:0] lead_word = (sq_addr_q[PAGE_OFF_W-1:1] | page_mask[PAGE_OFF_W-1:1]) &
      ~{{(PAGE_OFF_W - DROP_W) {1'b0}}, lead_last[DROP_W-1:1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_kind_q <= OP_RD;
      sq_cs_q <= 1'b0;
      sq_tmpl_q <= {TMPL_IDX_W{1'b0}};
      sq_addr_q <= {DEV_ADDR_W{1'b0}};
      sq_len_q <= {LEN_W{1'b0}};
      sq_dest_q <= DEST_RBUF;
      sq_tag_q <= {TAG_W{1'b0}};
      sq_first_q <= 1'b0;
      sq_last_q <= 1'b0;
      sq_rsv_q <= {BUF_CNT_W{1'b0}};
      sq_wrap_lg_q <= {WRAP_LG_W{1'b0}};
      sq_chain_q <= 1'b0;
      sq_burst_first_q <= 1'b0;
      sq_rp_push_q <= 1'b0;
      sq_wp_push_q <= 1'b0;
      sq_accept_q <= 1'b0;
      sq_add_q <= {SLACK_W{1'b0}};
      sq_add_valid_q <= 1'b0;
      sq_add_room_q <= 1'b0;
      sq_end_q <= {PAGE_OFF_W{1'b0}};
      sq_end_wrap_q <= 1'b0;
      sq_wake_cnt_q <= {WAKE_PULSE_W{1'b0}};
    end else begin
      sq_accept_q <= accept;
      sq_rp_push_q <= accept && (in_is_rd || in_is_skip);
      sq_wp_push_q <= accept && in_is_wr;
      sq_add_valid_q <= (accept && sc_op_chain) || lead_take;
      sq_add_room_q <= lead_take;
      if (accept) begin
        if (!sc_op_chain) begin
          sq_kind_q <= sc_op_kind;
          sq_cs_q <= sc_op_cs;
          sq_tmpl_q <= sc_op_tmpl;
          sq_wake_cnt_q <= in_wake_pulse;
          sq_burst_first_q <= sc_op_first;
        end
        sq_addr_q <= sc_op_addr;
        sq_len_q <= sc_op_len;
        sq_dest_q <= sc_op_dest;
        sq_tag_q <= sc_op_tag;
        sq_first_q <= sc_op_first;
        sq_last_q <= sc_op_last;
        sq_rsv_q <= sc_op_rsv;
        sq_wrap_lg_q <= in_dev_wrap ? in_wrap_lg : {WRAP_LG_W{1'b0}};
        sq_chain_q <= sc_op_chain;
        sq_add_q <= in_bytes2;
        sq_end_q <= sc_op_addr[PAGE_OFF_W-1:0] + {{(PAGE_OFF_W - LEN_W) {1'b0}}, sc_op_len};
        sq_end_wrap_q <= in_dev_wrap;
      end else if (sq_state_q == ST_WAKE) begin
        sq_wake_cnt_q <= sq_wake_cnt_q - 1'b1;
      end else if (lead_take) begin
        sq_add_q <= lead_even;
      end
    end
  end

  // CA ADDRESS PLACEMENT
  // The 64-bit placement is split over the template read and CS# setup cycles.
  wire [WADDR_W-1:0] op_waddr = {
    {(WADDR_W - DEV_ADDR_W + 1) {1'b0}}, sq_addr_q[DEV_ADDR_W-1:PAGE_OFF_W], sq_start_q
  };
  wire [TF_LO_W_W-1:0] tt_lo_w = tt_entry[TF_LO_W_LSB+:TF_LO_W_W];
  wire [TF_HI_W_W-1:0] tt_hi_w = tt_entry[TF_HI_W_LSB+:TF_HI_W_W];
  wire [CA_PER_W-1:0] tt_ca_per = tt_entry[TF_BEATS_LSB+1+:CA_PER_W];
  wire [WADDR_W-1:0] tt_lo_mask = ~({WADDR_W{1'b1}} << tt_lo_w);
  wire [TF_CA_W-1:0] lo_val_wide = {{(TF_CA_W - WADDR_W) {1'b0}}, sq_lo_val_q};
  wire [TF_CA_W-1:0] lo_mask_wide = {{(TF_CA_W - WADDR_W) {1'b0}}, sq_lo_mask_q};
  wire [TF_CA_W-1:0] hi_val_wide = {{(TF_CA_W - WADDR_W) {1'b0}}, sq_hi_val_q};
  wire [TF_CA_W-1:0] hi_mask_wide = {{(TF_CA_W - WADDR_W) {1'b0}}, sq_hi_mask_q};
  wire [TF_CA_W-1:0] hi_sh = hi_val_wide << sq_hi_pos_q;
  wire [TF_CA_W-1:0] hi_fm = hi_mask_wide << sq_hi_pos_q;
  wire [TF_CA_W-1:0] ca_placed = (sq_ca_const_q & ~(sq_lo_fm_q | hi_fm)) | sq_lo_sh_q | hi_sh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_tail_ok_q <= 1'b0;
      sq_start_q <= {(PAGE_OFF_W - 1) {1'b0}};
      sq_drop_q <= {DROP_W{1'b0}};
      sq_ca_const_q <= {TF_CA_W{1'b0}};
      sq_lo_pos_q <= {TF_LO_POS_W{1'b0}};
      sq_hi_pos_q <= {TF_HI_POS_W{1'b0}};
      sq_hi_w_q <= {TF_HI_W_W{1'b0}};
      sq_reg_data_q <= {TF_REG_DATA_W{1'b0}};
      sq_ca_per_q <= {CA_PER_W{1'b0}};
      sq_lo_val_q <= {WADDR_W{1'b0}};
      sq_lo_mask_q <= {WADDR_W{1'b0}};
      sq_hi_src_q <= {WADDR_W{1'b0}};
      sq_lo_sh_q <= {TF_CA_W{1'b0}};
      sq_lo_fm_q <= {TF_CA_W{1'b0}};
      sq_hi_val_q <= {WADDR_W{1'b0}};
      sq_hi_mask_q <= {WADDR_W{1'b0}};
    end else begin
      sq_tail_ok_q <= sq_end_q[0] && (sq_end_wrap_q || !end_page_last);
      if (sq_state_q == ST_TMPL) begin
        sq_start_q <= lead_on ? lead_word : sq_addr_q[PAGE_OFF_W-1:1];
        sq_drop_q  <= lead_on ? lead_bytes : {{(DROP_W - 1) {1'b0}}, sq_addr_q[0]};
      end
      if (sq_state_q == ST_FIELD) begin
        sq_ca_const_q <= tt_entry[TF_CA_LSB+:TF_CA_W];
        sq_lo_pos_q <= tt_entry[TF_LO_POS_LSB+:TF_LO_POS_W];
        sq_hi_pos_q <= tt_entry[TF_HI_POS_LSB+:TF_HI_POS_W];
        sq_hi_w_q <= tt_hi_w;
        sq_reg_data_q <= tt_entry[TF_REG_DATA_LSB+:TF_REG_DATA_W];
        sq_ca_per_q <= tt_ca_per;
        sq_lo_val_q <= op_waddr & tt_lo_mask;
        sq_lo_mask_q <= tt_lo_mask;
        sq_hi_src_q <= op_waddr >> tt_lo_w;
      end
      if (sq_state_q == ST_PLACE) begin
        sq_lo_sh_q   <= lo_val_wide << sq_lo_pos_q;
        sq_lo_fm_q   <= lo_mask_wide << sq_lo_pos_q;
        sq_hi_val_q  <= sq_hi_src_q & ~({WADDR_W{1'b1}} << sq_hi_w_q);
        sq_hi_mask_q <= ~({WADDR_W{1'b1}} << sq_hi_w_q);
      end
    end
  end

  // RETURNED WORDS
  // Returned CA words carry the refresh-collision level, and returned data words give back read slack.
  wire ret_data = sq_rx_valid_s1 && sq_data_rd_q && (sq_ret_ca_q == {CA_PER_W{1'b0}}) &&
      (sq_ret_lat_q == {LAT_CNT_W{1'b0}});

  // PERIOD DECISION
  wire run = (sq_state_q == ST_RUN);
  wire [1:0] ph_last = sq_ck_div_q ? 2'd3 : 2'd1;
  wire decide = run && (sq_ph_q == ph_last);
  wire room = ({1'b0, sq_end_next_q} <= {{(PER_W + 1 - CS_MAX_W) {1'b0}}, op_cs_max});
  // With a single byte owed after an odd number of pause beats, one more period clocks the device
  // one beat past the burst. It is emitted only if that byte is wanted and the beat stays in the
  // page, otherwise the burst ends and the byte is resumed.
  wire slack_one = (sq_slack_q == {{(SLACK_W - 1) {1'b0}}, 1'b1});
  wire slack_pos = !sq_slack_q[SLACK_W-1] && ((sq_slack_q >= TWO) || (slack_one && sq_tail_ok_q));
  // The collision level is taken at the pins, so a CA word that returns in the decision cycle
  // itself still counts. That is what allows the longest receive delay.
  wire ca_word_now = phy_rx_valid && (sq_pin_ca_q != {CA_PER_W{1'b0}});
  wire collision_now = sq_collision_q || (ca_word_now && (|phy_rwds_in));
  wire ca_seen_now = sq_ca_seen_q || ca_word_now;
  wire lat_extend = sq_var_pend_q && (collision_now || !ca_seen_now);

  wire do_ca = (sq_ca_left_q != {CA_PER_W{1'b0}});
  wire do_reg = !do_ca && sq_reg_pend_q;
  wire do_lat = !do_ca && !do_reg && ((sq_lat_left_q != {LAT_CNT_W{1'b0}}) || lat_extend);
  wire in_data = !do_ca && !do_reg && !do_lat;
  wire do_wr = in_data && sq_data_wr_q && slack_pos;
  // A burst that resumes a piece also clocks on while any of its bytes is missing, as long as the
  // device would stay inside the page even if every word in flight brought two bytes. A piece
  // shorter than the receive delay can thus no longer end before its pause has come back.
  wire miss_pos = !sq_miss_q[SLACK_W-1] && (sq_miss_q != {SLACK_W{1'b0}});
  wire room_pos = sq_end_wrap_q || (!sq_room_q[PAGE_OFF_W-1] && (sq_room_q != {PAGE_OFF_W{1'b0}}));
  wire care_pos = sq_care_q && miss_pos && room_pos;
  // Once its clocks reach the page end, a resume stops CK with CS# low while a word is in flight,
  // because a pause word leaves the device inside the page. The count and return flag are read
  // one cycle after the pins, so the page room already holds every word that came back.
  wire flight = (sq_out_q != {OUT_W{1'b0}}) || sq_rx_valid_s1;
  wire hold_pos = sq_care_q && miss_pos && !room_pos && flight;
  // With one page byte left even if every word in flight brings two, one more period reads at
  // most the last byte of the page and, in its second beat, the first byte of the next page, which
  // no piece of the burst owns. It is emitted only for a wanted last byte, and it need not wait for
  // the words in flight. A word that brings less leaves the period inside the page, and the room
  // it gives back allows the next.
  wire room_last = (sq_room_q == {PAGE_OFF_W{1'b0}});
  wire tail_pos = sq_care_q && miss_pos && room_last && end_page_last;
  wire rd_ok = in_data && sq_data_rd_q && !rp_timeout && !sq_stop_q;
  wire do_rd = rd_ok && (slack_pos || care_pos || tail_pos);
  wire hold = rd_ok && hold_pos;
  wire want = do_ca || do_reg || do_lat || do_wr || do_rd;
  wire emit = decide && want && room;
  wire ck_hold = decide && !want && hold && room;
  wire finish = decide && !emit && !ck_hold;
  wire cut = decide && (want || hold) && !room;

  wire [LAT_CNT_W-1:0] lat_count = {1'b0, op_lat};

  // SLACK
  // The period decision comes late, behind the RWDS timeout of a word just returned. Both sums
  // are formed from early terms and the decision only selects one, so no carry chain follows it.
  wire [1:0] ret_gain = ret_data ? (2'd2 - rp_ret_bytes) : 2'd0;
  wire take_period = emit && (do_wr || do_rd);
  wire [SLACK_W-1:0] slack_base = sq_slack_q + (sq_add_valid_q ? sq_add_q : {SLACK_W{1'b0}});
  wire [SLACK_W-1:0] slack_kept = slack_base + {{(SLACK_W - 2) {1'b0}}, ret_gain};
  wire [SLACK_W-1:0] slack_spent = slack_kept - TWO;
  wire [SLACK_W-1:0] slack_d = take_period ? slack_spent : slack_kept;

  // RESUME TRACKING
  wire [PAGE_LG_W-1:0] in_page_lg = cfg_page_lg[sc_op_cs*PAGE_LG_W+:PAGE_LG_W];
  wire [PAGE_OFF_W-1:0] in_page_mask = ~({PAGE_OFF_W{1'b1}} << in_page_lg);
  wire [PAGE_OFF_W-1:0] in_room = (in_page_mask & ~sc_op_addr[PAGE_OFF_W-1:0]) |
      {{(PAGE_OFF_W - 1) {1'b0}}, 1'b1};
  wire [SLACK_W-1:0] ret_taken = ret_data ? {{(SLACK_W - 2) {1'b0}}, rp_ret_bytes} :
      {SLACK_W{1'b0}};
  wire [SLACK_W-1:0] miss_base = sq_miss_q + (sq_add_valid_q ? sq_add_q : {SLACK_W{1'b0}});
  wire short_now = (sq_kind_q == OP_RD) ? (miss_pos && !sq_tmo_seen_q) : sq_short_q;
  wire [PAGE_OFF_W-1:0] room_add = sq_add_room_q ? {1'b0, sq_add_q} : {PAGE_OFF_W{1'b0}};
  wire [PAGE_OFF_W-1:0] room_base = sq_room_q + room_add;
  wire [PAGE_OFF_W-1:0] room_kept = room_base + {{(PAGE_OFF_W - 2) {1'b0}}, ret_gain};
  wire [PAGE_OFF_W-1:0] room_spent = room_kept - {{(PAGE_OFF_W - 2) {1'b0}}, 2'd2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_miss_q <= {SLACK_W{1'b0}};
      sq_room_q <= {PAGE_OFF_W{1'b0}};
      sq_care_q <= 1'b0;
      sq_short_q <= 1'b0;
      sq_tmo_seen_q <= 1'b0;
    end else if (accept_new) begin
      sq_miss_q <= in_is_rd ? in_bytes2 : {SLACK_W{1'b0}};
      sq_room_q <= in_room;
      sq_care_q <= (sc_op_kind == OP_RD) && !sc_op_first && short_now;
      sq_short_q <= short_now;
      sq_tmo_seen_q <= 1'b0;
    end else begin
      sq_miss_q <= miss_base - ret_taken;
      sq_room_q <= take_period ? room_spent : room_kept;
      if (rp_timeout) begin
        sq_tmo_seen_q <= 1'b1;
      end
    end
  end

  // FSM
  always @(*) begin
    sq_state_d = sq_state_q;
    case (sq_state_q)
      ST_IDLE: begin
        if (accept_new && in_is_wake) begin
          sq_state_d = ST_WAKE;
        end else if (accept_new && !in_is_skip) begin
          sq_state_d = ST_TMPL;
        end
      end
      ST_TMPL: sq_state_d = ST_FIELD;
      ST_FIELD: sq_state_d = ST_PLACE;
      ST_PLACE: sq_state_d = ST_CS;
      ST_CS: sq_state_d = codes_moved ? ST_CS : ST_RUN;
      ST_RUN: begin
        if (finish) begin
          sq_state_d = ST_IDLE;
        end
      end
      ST_WAKE: begin
        if (sq_wake_cnt_q <= {{(WAKE_PULSE_W - 1) {1'b0}}, 1'b1}) begin
          sq_state_d = ST_IDLE;
        end
      end
      default: sq_state_d = ST_IDLE;
    endcase
  end

  // BURST COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_state_q <= ST_IDLE;
      sq_ph_q <= 2'd0;
      sq_ca_left_q <= {CA_PER_W{1'b0}};
      sq_lat_left_q <= {LAT_CNT_W{1'b0}};
      sq_var_pend_q <= 1'b0;
      sq_lat_long_q <= 1'b0;
      sq_reg_pend_q <= 1'b0;
      sq_data_rd_q <= 1'b0;
      sq_data_wr_q <= 1'b0;
      sq_slack_q <= {SLACK_W{1'b0}};
      sq_periods_q <= {PER_W{1'b0}};
      sq_end_next_q <= {PER_W{1'b0}};
      sq_stop_q <= 1'b0;
      sq_ca_q <= {TF_CA_W{1'b0}};
    end else begin
      sq_state_q <= sq_state_d;
      if (accept_new) begin
        sq_slack_q <= (in_is_rd || in_is_wr) ? in_bytes2 : {SLACK_W{1'b0}};
        sq_data_rd_q <= in_is_rd;
        sq_data_wr_q <= in_is_wr;
        sq_reg_pend_q <= (sc_op_kind == OP_REG);
        sq_stop_q <= 1'b0;
        sq_periods_q <= {PER_W{1'b0}};
      end else begin
        sq_slack_q <= slack_d;
      end
      if (sq_state_q == ST_PLACE) begin
        sq_ca_left_q  <= sq_ca_per_q;
        sq_lat_long_q <= !op_var_lat;
        if (!(run_is_rd || sq_data_wr_q)) begin
          sq_lat_left_q <= {LAT_CNT_W{1'b0}};
          sq_var_pend_q <= 1'b0;
        end else if (op_var_lat) begin
          sq_lat_left_q <= lat_count;
          sq_var_pend_q <= 1'b1;
        end else begin
          sq_lat_left_q <= {lat_count[LAT_CNT_W-2:0], 1'b0};
          sq_var_pend_q <= 1'b0;
        end
      end
      if (sq_state_q == ST_CS) begin
        sq_ca_q <= ca_placed;
        sq_ph_q <= sq_ck_div_q ? 2'd3 : 2'd1;
        sq_end_next_q <= sq_ck_div_q ? 13'd5 : 13'd3;
      end else if (run) begin
        sq_ph_q <= decide ? 2'd0 : sq_ph_q + 2'd1;
      end
      // a held period counts towards CS# low time like an emitted one
      if (emit || ck_hold) begin
        sq_end_next_q <= sq_end_next_q + (sq_ck_div_q ? 13'd4 : 13'd2);
      end
      if (emit) begin
        sq_periods_q <= sq_periods_q + 1'b1;
        if (do_ca) begin
          sq_ca_left_q <= sq_ca_left_q - 1'b1;
          sq_ca_q <= {sq_ca_q[TF_CA_W-17:0], 16'd0};
        end
        if (do_reg) begin
          sq_reg_pend_q <= 1'b0;
        end
        if (do_lat) begin
          if (sq_lat_left_q != {LAT_CNT_W{1'b0}}) begin
            sq_lat_left_q <= sq_lat_left_q - 1'b1;
          end else begin
            sq_lat_left_q <= lat_count - 1'b1;
            sq_var_pend_q <= 1'b0;
            sq_lat_long_q <= 1'b1;
          end
        end
      end
      if (decide && in_data && sq_var_pend_q && !lat_extend) begin
        sq_var_pend_q <= 1'b0;
      end
      if (cut || (run && rp_timeout)) begin
        sq_stop_q <= 1'b1;
      end
    end
  end

  // RECEIVE DELAY
  // Cycles from the first period of a burst to its first returned word, taken on every burst.
  // Reset assumes the longest delay, so a lead is never short.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_dly_arm_q <= 1'b0;
      sq_dly_run_q <= 1'b0;
      sq_dly_cnt_q <= {RXDLY_W{1'b0}};
      sq_rx_dly_q  <= {RXDLY_W{1'b1}};
    end else begin
      if (cs_fall) begin
        sq_dly_arm_q <= 1'b1;
      end else if (sq_ck_en_q) begin
        sq_dly_arm_q <= 1'b0;
      end
      if (sq_dly_arm_q && sq_ck_en_q) begin
        sq_dly_run_q <= 1'b1;
        sq_dly_cnt_q <= {{(RXDLY_W - 1) {1'b0}}, 1'b1};
      end else if (sq_dly_run_q && phy_rx_valid) begin
        sq_dly_run_q <= 1'b0;
        sq_rx_dly_q  <= sq_dly_cnt_q;
      end else if (sq_dly_run_q && (sq_dly_cnt_q != {RXDLY_W{1'b1}})) begin
        sq_dly_cnt_q <= sq_dly_cnt_q + 1'b1;
      end
    end
  end

  // RETURN TRACKING
  wire [LAT_CNT_W-1:0] ret_lat_add = (emit && do_lat && (sq_lat_left_q == {LAT_CNT_W{1'b0}})) ?
      lat_count : {LAT_CNT_W{1'b0}};
  wire ret_lat_dec = sq_rx_valid_s1 && (sq_ret_ca_q == {CA_PER_W{1'b0}}) &&
      (sq_ret_lat_q != {LAT_CNT_W{1'b0}});

  // PHY OUTPUTS
  wire [CS_PER_CH-1:0] cs_low_in = sc_op_cs ? 2'b01 : 2'b10;
  wire [CS_PER_CH-1:0] cs_low_run = sq_cs_q ? 2'b01 : 2'b10;
  wire [PHY_DQ_W-1:0] ca_beats = {sq_ca_q[TF_CA_W-9:TF_CA_W-16], sq_ca_q[TF_CA_W-1:TF_CA_W-8]};
  wire [PHY_DQ_W-1:0] reg_beats = {sq_reg_data_q[7:0], sq_reg_data_q[15:8]};

  // RETURN TRACKING, PHY OUTPUTS AND READ PATH EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_rx_valid_s1 <= 1'b0;
      sq_ret_ca_q <= {CA_PER_W{1'b0}};
      sq_ret_lat_q <= {LAT_CNT_W{1'b0}};
      sq_pin_ca_q <= {CA_PER_W{1'b0}};
      sq_ca_seen_q <= 1'b0;
      sq_collision_q <= 1'b0;
      sq_out_q <= {OUT_W{1'b0}};
      sq_quiet_q <= {RXDLY_W{1'b1}};
      sq_ck_en_q <= 1'b0;
      sq_ck_div_q <= 1'b0;
      sq_cs_n_q <= {CS_PER_CH{1'b1}};
      sq_dq_out_q <= {PHY_DQ_W{1'b0}};
      sq_dq_oe_q <= 1'b0;
      sq_rwds_out_q <= {PHY_RWDS_W{1'b0}};
      sq_rwds_oe_q <= 1'b0;
      sq_strobe_q <= {STROBE_W{1'b0}};
      sq_deskew_q <= DESKEW_RESET;
      sq_hi_cnt_q <= {CS_HMIN_W{1'b1}};
      sq_hi_cs_q <= 1'b0;
      sq_rb_start_q <= 1'b0;
      sq_rb_end_q <= 1'b0;
      sq_rb_periods_q <= {PER_W{1'b0}};
      sq_mt_end_q <= 1'b0;
    end else begin
      sq_rx_valid_s1 <= phy_rx_valid;
      case ({
        sq_ck_en_q, phy_rx_valid
      })
        2'b10:   sq_out_q <= sq_out_q + 1'b1;
        2'b01: begin
          if (sq_out_q != {OUT_W{1'b0}}) begin
            sq_out_q <= sq_out_q - 1'b1;
          end
        end
        default: sq_out_q <= sq_out_q;
      endcase

      // The PHY can still return words of a burst cut short by reset. The first burst waits
      // out the longest receive delay, and a word nobody waits for is dropped.
      if (sq_quiet_q != {RXDLY_W{1'b0}}) begin
        sq_quiet_q <= sq_quiet_q - 1'b1;
      end
      if (sq_state_q == ST_PLACE) begin
        sq_ret_ca_q <= sq_ca_per_q;
        sq_pin_ca_q <= sq_ca_per_q;
        sq_ca_seen_q <= 1'b0;
        sq_collision_q <= 1'b0;
        if (!(run_is_rd || sq_data_wr_q)) begin
          sq_ret_lat_q <= {LAT_CNT_W{1'b0}};
        end else if (op_var_lat) begin
          sq_ret_lat_q <= lat_count;
        end else begin
          sq_ret_lat_q <= {lat_count[LAT_CNT_W-2:0], 1'b0};
        end
      end else begin
        sq_ret_lat_q <= sq_ret_lat_q + ret_lat_add - {{(LAT_CNT_W - 1) {1'b0}}, ret_lat_dec};
        if (sq_rx_valid_s1 && (sq_ret_ca_q != {CA_PER_W{1'b0}})) begin
          sq_ret_ca_q <= sq_ret_ca_q - 1'b1;
        end
        if (ca_word_now) begin
          sq_pin_ca_q <= sq_pin_ca_q - 1'b1;
          sq_ca_seen_q <= 1'b1;
          sq_collision_q <= collision_now;
        end
      end
      sq_ck_en_q <= emit;

      // codes move only here, with both CS# high and every word back
      // A pattern read brings its own codes.
      if (accept_new && !in_is_skip && !in_is_wake) begin
        sq_ck_div_q <= cfg_ck_div[sc_op_cs];
      end
      if (accept_new && in_is_pat) begin
        sq_strobe_q <= sc_op_strobe;
        sq_deskew_q <= sc_op_deskew;
      end else if (((sq_state_q == ST_PLACE) || (sq_state_q == ST_CS)) && run_live) begin
        sq_strobe_q <= live_strobe;
        sq_deskew_q <= live_deskew;
      end

      if (cs_fall || (accept_new && in_is_wake)) begin
        sq_cs_n_q <= (accept_new && in_is_wake) ? cs_low_in : cs_low_run;
      end else if (finish || ((sq_state_q == ST_WAKE) && (sq_state_d == ST_IDLE))) begin
        sq_cs_n_q <= {CS_PER_CH{1'b1}};
      end

      if (&sq_cs_n_q) begin
        if (sq_hi_cnt_q != {CS_HMIN_W{1'b1}}) begin
          sq_hi_cnt_q <= sq_hi_cnt_q + 1'b1;
        end
      end else begin
        sq_hi_cnt_q <= {CS_HMIN_W{1'b0}};
        sq_hi_cs_q  <= sq_cs_n_q[0];
      end

      if (decide) begin
        if (emit && do_ca) begin
          sq_dq_out_q  <= ca_beats;
          sq_dq_oe_q   <= 1'b1;
          sq_rwds_oe_q <= 1'b0;
        end else if (emit && do_reg) begin
          sq_dq_out_q  <= reg_beats;
          sq_dq_oe_q   <= 1'b1;
          sq_rwds_oe_q <= 1'b0;
        end else if (emit && do_wr) begin
          sq_dq_out_q <= wp_data;
          sq_rwds_out_q <= wp_mask;
          sq_dq_oe_q <= 1'b1;
          sq_rwds_oe_q <= 1'b1;
        end else begin
          sq_dq_out_q <= {PHY_DQ_W{1'b0}};
          sq_rwds_out_q <= {PHY_RWDS_W{1'b0}};
          sq_dq_oe_q <= 1'b0;
          sq_rwds_oe_q <= 1'b0;
        end
      end
      sq_rb_start_q <= cs_fall;
      sq_rb_end_q   <= finish;
      if (finish) begin
        sq_rb_periods_q <= sq_periods_q;
      end
      sq_mt_end_q <= run_mt && (finish || ((sq_state_q == ST_WAKE) && (sq_state_d == ST_IDLE)));
    end
  end

  // OUTPUTS
  assign sq_op_ready = new_ok || chain_ok;
  assign sq_burst_open = burst_open;
  assign sq_idle = (sq_state_q == ST_IDLE) && drained;
  assign sq_mt_end = sq_mt_end_q;
  assign sq_tt_idx = sq_tmpl_q;

  assign sq_desc_kind = sq_kind_q;
  assign sq_desc_dest = sq_dest_q;
  assign sq_desc_tag = sq_tag_q;
  assign sq_desc_pos = sq_addr_q[DESC_POS_W-1:0];
  assign sq_desc_len = sq_len_q;
  assign sq_desc_first = sq_first_q;
  assign sq_desc_last = sq_last_q;
  assign sq_desc_rsv = sq_rsv_q;
  assign sq_desc_wrap_lg = sq_wrap_lg_q;
  assign sq_desc_chain = sq_chain_q;
  assign sq_rp_push = sq_rp_push_q;
  assign sq_wp_push = sq_wp_push_q;

  assign sq_rb_start = sq_rb_start_q;
  assign sq_rb_read = sq_data_rd_q;
  assign sq_rb_first = sq_burst_first_q;
  assign sq_rb_ca = sq_ca_per_q;
  assign sq_rb_lat = op_lat;
  assign sq_rb_lat_long = sq_lat_long_q;
  assign sq_rb_timeout = op_timeout;
  assign sq_rb_end = sq_rb_end_q;
  assign sq_rb_periods = sq_rb_periods_q;
  assign sq_rb_drop = sq_drop_q;

  assign sq_wp_take = emit && do_wr;

  assign phy_ck_en = sq_ck_en_q;
  assign phy_ck_div = sq_ck_div_q;
  assign phy_cs_n = sq_cs_n_q;
  assign phy_dq_out = sq_dq_out_q;
  assign phy_dq_oe = sq_dq_oe_q;
  assign phy_rwds_out = sq_rwds_out_q;
  assign phy_rwds_oe = sq_rwds_oe_q;
  assign phy_strobe_code = sq_strobe_q;
  assign phy_deskew_code = sq_deskew_q;

endmodule
