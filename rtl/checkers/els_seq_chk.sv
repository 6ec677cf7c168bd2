// Assertions for the command sequencer at the PHY and on the op bus.
module els_seq_chk (
    clk,
    rst_n,
    cfg_cs_max,
    cfg_hmin,
    dt_strobe,
    dt_deskew,
    phy_ck_en,
    phy_ck_div,
    phy_cs_n,
    phy_dq_oe,
    phy_rwds_oe,
    phy_rx_valid,
    phy_strobe_code,
    phy_deskew_code,
    sq_kind_q,
    sq_cs_q,
    sq_out_q,
    sq_quiet_q,
    sc_op_valid,
    sq_op_ready,
    sc_op_chain,
    cut,
    emit,
    do_wr,
    sq_wp_take,
    sq_rp_push,
    rp_op_full,
    sq_wp_push,
    wp_op_full,
    sq_state_q,
    sq_lat_long_q,
    do_lat,
    lat_extend,
    collision_now,
    sq_data_rd_q,
    rp_timeout,
    sq_care_q,
    sq_end_wrap_q,
    slack_pos,
    care_pos,
    hold_pos,
    tail_pos,
    ck_hold,
    do_rd,
    finish,
    in_data,
    room,
    sq_stop_q,
    codes_moved,
    dt_moving,
    cfg_page_lg,
    sq_addr_q,
    op_waddr,
    sq_rb_drop,
    rp_ret_bytes,
    sq_len_q,
    ret_data
);

  `include "els_defs.vh"

  localparam integer OUT_W = 6;
  localparam integer LOW_W = WAKE_PULSE_W + 1;
  localparam integer PAGE_OFF_W = 16;
  localparam integer WADDR_W = 32;
  localparam integer STAMP_W = 16;
  localparam integer COUNT_W = 8;
  localparam [2:0] ST_TMPL = 3'd1;
  localparam [2:0] ST_FIELD = 3'd2;
  localparam [2:0] ST_PLACE = 3'd3;
  localparam [2:0] ST_CS = 3'd4;
  localparam [2:0] ST_RUN = 3'd5;
  localparam [2:0] ST_WAKE = 3'd6;

  input logic clk;
  input logic rst_n;
  input logic [CS_PER_CH*CS_MAX_W-1:0] cfg_cs_max;
  input logic [CS_PER_CH*CS_HMIN_W-1:0] cfg_hmin;
  input logic [CS_PER_CH*STROBE_W-1:0] dt_strobe;
  input logic [CS_PER_CH*DESKEW_BUS_W-1:0] dt_deskew;
  input logic phy_ck_en;
  input logic phy_ck_div;
  input logic [CS_PER_CH-1:0] phy_cs_n;
  input logic phy_dq_oe;
  input logic phy_rwds_oe;
  input logic phy_rx_valid;
  input logic [STROBE_W-1:0] phy_strobe_code;
  input logic [DESKEW_BUS_W-1:0] phy_deskew_code;
  input logic [OP_KIND_W-1:0] sq_kind_q;
  input logic sq_cs_q;
  input logic [OUT_W-1:0] sq_out_q;
  input logic [RXDLY_W-1:0] sq_quiet_q;
  input logic sc_op_valid;
  input logic sq_op_ready;
  input logic sc_op_chain;
  input logic cut;
  input logic emit;
  input logic do_wr;
  input logic sq_wp_take;
  input logic sq_rp_push;
  input logic rp_op_full;
  input logic sq_wp_push;
  input logic wp_op_full;
  input logic [2:0] sq_state_q;
  input logic sq_lat_long_q;
  input logic do_lat;
  input logic lat_extend;
  input logic collision_now;
  input logic sq_data_rd_q;
  input logic rp_timeout;
  input logic sq_care_q;
  input logic sq_end_wrap_q;
  input logic slack_pos;
  input logic care_pos;
  input logic hold_pos;
  input logic tail_pos;
  input logic ck_hold;
  input logic do_rd;
  input logic finish;
  input logic in_data;
  input logic room;
  input logic sq_stop_q;
  input logic codes_moved;
  input logic [CS_PER_CH-1:0] dt_moving;
  input logic [CS_PER_CH*PAGE_LG_W-1:0] cfg_page_lg;
  input logic [DEV_ADDR_W-1:0] sq_addr_q;
  input logic [WADDR_W-1:0] op_waddr;
  input logic [DROP_W-1:0] sq_rb_drop;
  input logic [1:0] rp_ret_bytes;
  input logic [LEN_W-1:0] sq_len_q;
  input logic ret_data;  // a returned data word reaches the period decision

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // CS# LOW AND HIGH TIME
  logic [LOW_W-1:0] low_cycles_q;
  logic [CS_HMIN_W:0] high_cycles_q;
  logic ended_cs_q;  // CS of the last burst, taken from the pins
  wire any_low = (phy_cs_n != {CS_PER_CH{1'b1}});
  wire [CS_MAX_W-1:0] cs_max = cfg_cs_max[sq_cs_q*CS_MAX_W+:CS_MAX_W];
  wire [CS_HMIN_W-1:0] hmin = cfg_hmin[ended_cs_q*CS_HMIN_W+:CS_HMIN_W];
  wire [CS_HMIN_W:0] high_min = (hmin == '0) ? (CS_HMIN_W + 1)'(1) : {1'b0, hmin};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_cycles_q  <= '0;
      high_cycles_q <= '1;
      ended_cs_q    <= 1'b0;
    end else begin
      low_cycles_q <= any_low ? low_cycles_q + 1'b1 : '0;
      if (any_low) begin
        ended_cs_q <= phy_cs_n[0];
      end
      if (any_low) begin
        high_cycles_q <= '0;
      end else if (high_cycles_q != '1) begin
        high_cycles_q <= high_cycles_q + 1'b1;
      end
    end
  end

  a_ck_needs_cs :
  assert property (phy_ck_en |-> any_low);
  a_one_cs_low :
  assert property ($countones(~phy_cs_n) <= 1);
  a_cs_max :
  assert property (any_low && (sq_kind_q != OP_WAKE) |-> low_cycles_q < {{(LOW_W - CS_MAX_W) {1'b0}}, cs_max});
  a_cs_hmin :
  assert property (any_low && !$past(any_low) |-> high_cycles_q >= high_min);
  a_first_ck :
  assert property (any_low && !$past(any_low) && (sq_kind_q != OP_WAKE) |=> phy_ck_en);

  // LIVE CODES AT THE START OF A BURST
  // A pattern read runs with its own codes. Every other burst takes the live codes its CS has
  // in the cycle before its CS# falls. Changes decided but not yet in the live codes are
  // checked against the rule in els_chan_chk.a_live_codes.
  wire live_burst = (sq_kind_q != OP_PAT) && (sq_kind_q != OP_WAKE);
  wire [STROBE_W+DESKEW_BUS_W-1:0] live_codes = {
    dt_strobe[sq_cs_q*STROBE_W+:STROBE_W], dt_deskew[sq_cs_q*DESKEW_BUS_W+:DESKEW_BUS_W]
  };
  wire [STROBE_W+DESKEW_BUS_W-1:0] phy_codes = {phy_strobe_code, phy_deskew_code};
  a_codes_taken :
  assert property (any_low && !$past(any_low) && live_burst |-> phy_codes == $past(live_codes));

  // CK SPACING
  // A period slot holds a period or, in a resume at the page end, a held one with CK stopped.
  logic held_q;
  logic [OUT_W-1:0] owed_q;  // periods whose word has not come back, at the pins
  logic rx_prev_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      owed_q <= '0;
      rx_prev_q <= 1'b0;
    end else begin
      held_q <= ck_hold;
      owed_q <= owed_q + phy_ck_en - (phy_rx_valid && (owed_q != '0));
      rx_prev_q <= phy_rx_valid;
    end
  end
  wire slot = phy_ck_en || held_q;

  a_ck_gap_half :
  assert property (slot && !phy_ck_div |=> !slot ##1 (slot || !any_low));
  a_ck_gap_quarter :
  assert property (slot && phy_ck_div |=> !slot [* 3] ##1 (slot || !any_low));
  a_held_no_ck :
  assert property (held_q |-> !phy_ck_en && any_low);

  // CODES MOVE ONLY BETWEEN BURSTS
  a_codes_quiet :
  assert property (!$stable(
      phy_strobe_code
  ) || !$stable(
      phy_deskew_code
  ) || !$stable(
      phy_ck_div
  ) |-> !any_low && !$past(
      any_low
  ) && (sq_out_q == '0));

  // DRIVERS
  a_rwds_oe_write :
  assert property (phy_rwds_oe |-> phy_dq_oe && (sq_kind_q == OP_WR));
  a_rwds_oe_data_period :
  assert property (emit |=> phy_rwds_oe == $past(do_wr));
  a_rwds_oe_rises_in_data :
  assert property ($rose(phy_rwds_oe) |-> $past(emit && do_wr));
  a_take_is_data :
  assert property (sq_wp_take |-> emit && do_wr);
  a_write_not_cut :
  assert property (cut |-> sq_kind_q != OP_WR);

  // RETURNED WORDS BALANCE EMITTED PERIODS
  a_rx_owed :
  assert property (phy_rx_valid |-> (sq_out_q != '0) || phy_ck_en || (sq_quiet_q != '0));
  a_out_range :
  assert property (sq_out_q != '1);

  // LATENCY USED, AS TOLD TO THE READ PATH
  a_long_latency_set :
  assert property ($rose(sq_lat_long_q) |-> $past(sq_state_q == ST_PLACE) || $past(emit && do_lat));

  // RESUME LEAD
  // The receive delay is taken at the pins from time stamps, from the first CK period of a burst
  // to its first returned word. Every burst is drained before the next one starts, so the word
  // is that period's own.
  logic [STAMP_W-1:0] now_q;
  logic [STAMP_W-1:0] first_ck_q;
  logic low_prev_q;
  logic ck_wait_q;  // CS# fell and no period is out yet
  logic rx_wait_q;  // the first period is out and its word is not back
  logic [STAMP_W-1:0] rx_delay_q;
  logic delay_known_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      first_ck_q <= '0;
      low_prev_q <= 1'b0;
      ck_wait_q <= 1'b0;
      rx_wait_q <= 1'b0;
      rx_delay_q <= '0;
      delay_known_q <= 1'b0;
    end else begin
      now_q <= now_q + 1'b1;
      low_prev_q <= any_low;
      if (any_low && !low_prev_q) begin
        ck_wait_q <= 1'b1;
      end else if (ck_wait_q && phy_ck_en) begin
        ck_wait_q  <= 1'b0;
        rx_wait_q  <= 1'b1;
        first_ck_q <= now_q;
      end
      if (rx_wait_q && phy_rx_valid) begin
        rx_wait_q <= 1'b0;
        rx_delay_q <= now_q - first_ck_q;
        delay_known_q <= 1'b1;
      end
    end
  end

  // Lead span G: two bytes for every period that can leave before a returned word reaches the
  // period decision, which sees it three cycles after rx_valid, and one word more.
  function automatic int unsigned lead_span(int unsigned delay, logic quarter);
    int unsigned period;
    period = quarter ? 4 : 2;
    return 2 * ((delay + 3 + period - 1) / period) + 2;
  endfunction

  logic empty_resume_q;  // the last traffic read burst resumed a piece and got no byte of it
  wire [PAGE_LG_W-1:0] page_lg = cfg_page_lg[sq_cs_q*PAGE_LG_W+:PAGE_LG_W];
  int unsigned page_bytes;
  int unsigned page_base;
  int unsigned lead_start;  // byte offset S of a lead in the page
  int unsigned start_offset;
  int unsigned start_byte;
  always_comb begin
    page_bytes = 32'd1 << page_lg;
    page_base = 32'(sq_addr_q) & ~(page_bytes - 1);
    lead_start = page_bytes - lead_span(32'(rx_delay_q), phy_ck_div);
    start_offset = (32'(sq_addr_q) - page_base) & ~32'd1;
    if (sq_care_q && !sq_end_wrap_q && !empty_resume_q && (start_offset > lead_start)) begin
      start_offset = lead_start;
    end
    start_byte = page_base + start_offset;
  end

  // A resume that follows a resume which got no byte of its range takes no lead. The bytes of a
  // traffic read burst are summed here from the returned words, and every word is back before the
  // next op reaches its template cycle.
  logic [COUNT_W-1:0] burst_bytes_q;
  logic [COUNT_W-1:0] burst_drop_q;  // bytes ahead of the burst's first piece
  logic burst_read_q;
  logic burst_resume_q;
  wire [COUNT_W:0] bytes_next = {1'b0, burst_bytes_q} + {{(COUNT_W - 1) {1'b0}}, rp_ret_bytes};
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_bytes_q  <= '0;
      burst_drop_q   <= '0;
      burst_read_q   <= 1'b0;
      burst_resume_q <= 1'b0;
      empty_resume_q <= 1'b0;
    end else begin
      if ((sq_state_q == ST_TMPL) && burst_read_q) begin
        empty_resume_q <= burst_resume_q && (burst_bytes_q <= burst_drop_q);
      end
      if (sq_state_q == ST_FIELD) begin
        burst_bytes_q  <= '0;
        burst_drop_q   <= COUNT_W'(32'(sq_addr_q) - start_byte);
        burst_read_q   <= (sq_kind_q == OP_RD);
        burst_resume_q <= sq_care_q;
      end else begin
        burst_bytes_q <= bytes_next[COUNT_W] ? '1 : bytes_next[COUNT_W-1:0];
      end
    end
  end

  // A resume whose first missing byte lies within G bytes of its page end starts its device burst
  // at S = E + 1 - G, and every byte from there up to the piece is dropped by the read path.
  // Any other burst, and a resume after an empty one, starts at the word holding its first byte.
  wire place_check = (sq_state_q == ST_FIELD) && (delay_known_q || !sq_care_q);
  wire lead_taken = place_check && (start_byte < (32'(sq_addr_q) & ~32'd1));
  a_lead_start :
  assert property (place_check |-> op_waddr == (start_byte >> 1));
  a_lead_drop :
  assert property (place_check |-> 32'(sq_rb_drop) == 32'(sq_addr_q) - start_byte);

  logic lead_burst_q;  // the running burst took a lead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_burst_q <= 1'b0;
    end else if (sq_state_q == ST_FIELD) begin
      lead_burst_q <= lead_taken;
    end
  end

  // READ DATA PERIODS
  // The page room is kept here from the burst's start byte, two bytes for every data period and
  // the bytes each returned data word brings, so a word in flight counts as two bytes.
  int page_last_q;
  int next_byte_q;  // byte the device reads next if every word in flight brings two
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_last_q <= 0;
      next_byte_q <= 0;
    end else if (sq_state_q == ST_FIELD) begin
      page_last_q <= int'(page_base + page_bytes - 1);
      next_byte_q <= int'(start_byte);
    end else begin
      next_byte_q <= next_byte_q + ((emit && do_rd) ? 2 : 0) -
          (ret_data ? 2 - int'(rp_ret_bytes) : 0);
    end
  end
  wire signed [31:0] page_room = page_last_q - next_byte_q;  // page bytes left, minus one
  wire [PAGE_OFF_W-1:0] page_mask = PAGE_OFF_W'((32'd1 << page_lg) - 1);
  wire [PAGE_OFF_W-1:0] last_offset = PAGE_OFF_W'(32'(sq_addr_q) + 32'(sq_len_q));
  wire ends_page = (last_offset & page_mask) == page_mask;  // the burst's last byte ends its page

  // A period that a resume emits beyond its own words keeps the device inside its page even if
  // every word in flight brings two bytes, and a resume ends with bytes missing only at the page
  // end, the CS# limit or a timeout.
  a_resume_in_page :
  assert property (emit && do_rd && !slack_pos && !tail_pos && !sq_end_wrap_q |-> page_room > 0);
  a_resume_runs_on :
  assert property (finish && sq_care_q && in_data && (care_pos || hold_pos) |->
      !room || rp_timeout || sq_stop_q);

  // A resume whose clocks reach the page end holds CK only while a word of it is in flight at the
  // pins, so every hold ends within the receive delay. A resume that ends at the page end holds
  // only once its periods are past that end, because with the last byte owed and one byte of room
  // it emits one more period, which reads a single beat into the next page.
  a_hold_resume_page_end :
  assert property (ck_hold |-> sq_care_q && sq_data_rd_q && in_data && !sq_end_wrap_q &&
      ((page_room < 0) || ((page_room == 0) && !ends_page)));
  a_hold_word_in_flight :
  assert property (ck_hold |-> (owed_q != '0) || rx_prev_q);
  a_tail_page_end :
  assert property (emit && do_rd && !slack_pos && !care_pos |-> sq_care_q && !sq_end_wrap_q &&
      ends_page && (page_room == 0));

  // DESCRIPTOR QUEUES
  a_rp_room :
  assert property (sq_rp_push |-> !rp_op_full);
  a_wp_room :
  assert property (sq_wp_push |-> !wp_op_full);

  // OP BUS
  a_new_op_whole :
  assert property (sc_op_valid && sq_op_ready && !sc_op_chain |-> !any_low);

  // COVER
  wire  collision = emit && do_lat && lat_extend && collision_now;
  logic wake_seen_q;  // a wake pulse went out and no burst has ended since
  logic running_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_seen_q <= 1'b0;
      running_q   <= 1'b0;
    end else begin
      running_q <= sq_state_q == ST_RUN;
      if (sq_state_q == ST_WAKE) wake_seen_q <= 1'b1;
      else if (running_q && sq_state_q != ST_RUN) wake_seen_q <= 1'b0;
    end
  end

  c_collision :
  cover property (collision);
  c_collision_after_wake :
  cover property (collision && wake_seen_q);
  c_cut_read :
  cover property (cut && sq_data_rd_q);
  c_resume_period :
  cover property (emit && do_rd && !slack_pos);
  c_resume_hold :
  cover property (ck_hold);
  c_resume_hold_then_period :
  cover property (ck_hold ##[1:40] emit && do_rd);
  c_resume_tail :
  cover property (emit && do_rd && tail_pos && !care_pos && !slack_pos);
  c_resume_tail_in_flight :
  cover property (emit && do_rd && tail_pos && !care_pos && !slack_pos &&
      ((owed_q != '0) || rx_prev_q));
  c_resume_lead :
  cover property (lead_taken);
  c_resume_lead_quarter :
  cover property (lead_taken && phy_ck_div);
  c_resume_no_lead_after_empty :
  cover property (place_check && sq_care_q && empty_resume_q && !sq_end_wrap_q &&
      ((32'(sq_addr_q) & ~32'd1) > page_base + lead_start));
  c_resume_lead_hold :
  cover property (lead_burst_q && ck_hold);
  c_timeout :
  cover property (sq_state_q == ST_RUN && rp_timeout);
  c_codes_moved_at_start :
  cover property (sq_state_q == ST_CS && codes_moved);
  c_held_for_decided_change :
  cover property (sq_state_q == ST_CS && live_burst && dt_moving[sq_cs_q]);
  c_reset_in_burst :
  cover property (disable iff (1'b0) rst_n && any_low ##1 !rst_n);

endmodule

bind els_seq els_seq_chk u_chk (.*);
