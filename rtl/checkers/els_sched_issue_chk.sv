// Assertions on the scheduler issue side: split limits, reservations, chaining, handshakes and traffic stops.
// Assertions sample the asynchronous reset on the clock, which is intended here
/* verilator lint_off SYNCASYNCNET */
module els_sched_issue_chk (
    clk,
    rst_n,
    cfg_lat,
    cfg_ck_div,
    cfg_page_lg,
    cfg_cs_max,
    sc_hold,
    sc_block,
    sc_idle,
    sc_empty,
    rb_free,
    sc_rsv_valid,
    sc_rsv_words,
    sc_op_valid,
    sq_op_ready,
    sc_op_kind,
    sc_op_chain,
    sc_op_cs,
    sc_op_tmpl,
    sc_op_addr,
    sc_op_len,
    sc_op_dest,
    sc_op_first,
    sc_op_last,
    sc_op_rsv,
    sc_op_strobe,
    sc_op_deskew,
    rp_cpl_valid,
    mt_valid,
    mt_ready,
    mt_kind,
    mt_cs,
    mt_tmpl,
    mt_addr,
    mt_len,
    mt_dest,
    mt_strobe,
    mt_deskew,
    sc_op_mt_q,
    sc_op_dwrap_q,
    sc_op_idx_q,
    sc_op_rem_q,
    sc_burst_open_q,
    sc_c_v_q,
    sc_cf_count,
    sc_f_v_q,
    sc_f_chain_q,
    sc_f_addr_q,
    sc_f_dwrap_q,
    sc_f_page_start,
    sc_bu_next_q,
    sc_bu_dwrap_q,
    sc_sl_done,
    sc_sl_n
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [CS_PER_CH*LAT_W-1:0] cfg_lat;
  input logic [CS_PER_CH-1:0] cfg_ck_div;
  input logic [CS_PER_CH*PAGE_LG_W-1:0] cfg_page_lg;
  input logic [CS_PER_CH*CS_MAX_W-1:0] cfg_cs_max;
  input logic sc_hold;
  input logic [CS_PER_CH-1:0] sc_block;
  input logic sc_idle;
  input logic sc_empty;
  input logic [BUF_CNT_W-1:0] rb_free;
  input logic sc_rsv_valid;
  input logic [BUF_CNT_W-1:0] sc_rsv_words;
  input logic sc_op_valid;
  input logic sq_op_ready;
  input logic [OP_KIND_W-1:0] sc_op_kind;
  input logic sc_op_chain;
  input logic sc_op_cs;
  input logic [TMPL_IDX_W-1:0] sc_op_tmpl;
  input logic [DEV_ADDR_W-1:0] sc_op_addr;
  input logic [LEN_W-1:0] sc_op_len;
  input logic [DEST_W-1:0] sc_op_dest;
  input logic sc_op_first;
  input logic sc_op_last;
  input logic [BUF_CNT_W-1:0] sc_op_rsv;
  input logic [STROBE_W-1:0] sc_op_strobe;
  input logic [DESKEW_BUS_W-1:0] sc_op_deskew;
  input logic rp_cpl_valid;
  input logic mt_valid;
  input logic mt_ready;
  input logic [OP_KIND_W-1:0] mt_kind;
  input logic mt_cs;
  input logic [TMPL_IDX_W-1:0] mt_tmpl;
  input logic [DEV_ADDR_W-1:0] mt_addr;
  input logic [LEN_W-1:0] mt_len;
  input logic [DEST_W-1:0] mt_dest;
  input logic [STROBE_W-1:0] mt_strobe;
  input logic [DESKEW_BUS_W-1:0] mt_deskew;
  input logic sc_op_mt_q;
  input logic sc_op_dwrap_q;
  input logic [QUEUE_IDX_W-1:0] sc_op_idx_q;
  input logic [LEN_W:0] sc_op_rem_q;
  input logic sc_burst_open_q;
  input logic sc_c_v_q;
  input logic [3:0] sc_cf_count;
  input logic sc_f_v_q;
  input logic sc_f_chain_q;
  input logic [DEV_ADDR_W-1:0] sc_f_addr_q;
  input logic sc_f_dwrap_q;
  input logic sc_f_page_start;
  input logic [DEV_ADDR_W-1:0] sc_bu_next_q;
  input logic sc_bu_dwrap_q;
  input logic sc_sl_done;
  input logic [LEN_W:0] sc_sl_n;

  wire fire = sc_op_valid & sq_op_ready;
  wire traffic = fire & ~sc_op_mt_q;
  wire [11:0] count = {1'b0, sc_op_len} + 12'd1;
  wire op_wrap_cmd = (sc_op_tmpl == TMPL_WRAP_RD) | (sc_op_tmpl == TMPL_WRAP_WR);

  // LIMITS OF THE OP'S CS, recomputed from the configuration
  wire [4:0] lat = sc_op_cs ? cfg_lat[9:5] : cfg_lat[4:0];
  wire ck_div = cfg_ck_div[sc_op_cs];
  wire [3:0] page_lg = sc_op_cs ? cfg_page_lg[7:4] : cfg_page_lg[3:0];
  wire [11:0] cs_max = sc_op_cs ? cfg_cs_max[23:12] : cfg_cs_max[11:0];
  wire signed [13:0] periods = $signed({2'b0, cs_max >> (1 + ck_div)});
  wire signed [13:0] data_periods = periods - 14'sd5 - $signed({8'b0, lat, 1'b0});
  wire [13:0] burst_limit = (data_periods > 0) ? 14'(data_periods * 2) : 14'd2;
  wire [16:0] page_size = 17'd1 << page_lg;
  wire [16:0] page_end = {1'b0, sc_op_addr[15:0] & 16'(page_size - 1)} + 17'(count);
  wire [11:0] words = 12'(({9'b0, sc_op_addr[2:0]} + count + 12'd7) >> 3);

  // BURST TRACKED BY THE CHECKER
  logic bu_wrap_q;
  logic bu_cs_q;
  logic bu_write_q;
  logic [27:0] bu_next_q;
  logic [13:0] bu_used_q;
  logic [QUEUE_IDX_W-1:0] bu_idx_q;
  logic bu_entry_done_q;
  logic valid_q;
  wire [13:0] used_now = sc_op_chain ? bu_used_q + 14'(count) : 14'(count) + 14'(sc_op_addr[0]);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bu_wrap_q <= 1'b0;
      bu_cs_q <= 1'b0;
      bu_write_q <= 1'b0;
      bu_next_q <= '0;
      bu_used_q <= '0;
      bu_idx_q <= '0;
      bu_entry_done_q <= 1'b1;
    end else if (fire) begin
      bu_wrap_q <= op_wrap_cmd;
      bu_cs_q <= sc_op_cs;
      bu_write_q <= (sc_op_kind == OP_WR);
      bu_next_q <= sc_op_addr + 28'(count);
      bu_used_q <= used_now;
      bu_idx_q <= sc_op_idx_q;
      bu_entry_done_q <= sc_op_last | sc_op_mt_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= 1'b0;
    else valid_q <= sc_op_valid;
  end

  // QUEUE ACCOUNTING
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sc_idle |-> sc_empty && !sc_op_valid);

  // SPLIT LIMITS
  a_entry_end :
  assert property (@(posedge clk) disable iff (!rst_n) traffic |-> count <= sc_op_rem_q);
  a_buffer_words :
  assert property (@(posedge clk) disable iff (!rst_n) traffic |-> words <= 12'd128);
  a_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      traffic && !op_wrap_cmd |-> page_end <= page_size);
  a_cs_limit :
  assert property (@(posedge clk) disable iff (!rst_n) traffic |-> used_now <= burst_limit);

  // CS# low time of the burst as the sequencer counts it: the longest CA
  // phase, twice the latency, one period per device word and the rise
  wire [13:0] burst_periods = 14'(CA_PERIODS_MAX) + 14'({lat, 1'b0}) + ((used_now + 14'd1) >> 1);
  wire [15:0] cs_low = (16'(burst_periods) << (1 + ck_div)) + 16'd1;
  a_cs_periods :
  assert property (@(posedge clk) disable iff (!rst_n)
      traffic && data_periods > 0 |-> cs_low <= 16'(cs_max));
  a_rsv_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      traffic && sc_op_rsv != 8'd0 |-> 12'(sc_op_rsv) == words);

  // READ BUFFER RESERVATION
  a_rsv_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_rsv_valid |-> fire && sc_rsv_words == sc_op_rsv);
  a_rsv_space :
  assert property (@(posedge clk) disable iff (!rst_n) sc_rsv_valid |-> sc_rsv_words <= rb_free);

  // CHAINING
  a_chain_open :
  assert property (@(posedge clk) disable iff (!rst_n) sc_op_valid && sc_op_chain |-> sc_burst_open_q);
  a_chain_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && sc_op_chain |-> sc_op_addr == bu_next_q && !sc_op_addr[0]);
  a_chain_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && sc_op_chain |-> sc_op_cs == bu_cs_q && (sc_op_kind == OP_WR) == bu_write_q);
  a_chain_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && sc_op_chain |-> !op_wrap_cmd && !bu_wrap_q);
  a_chain_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && sc_op_chain |-> bu_entry_done_q || sc_op_idx_q == bu_idx_q);
  a_plain_between :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_op_valid && !sc_op_chain && !valid_q |-> !sc_burst_open_q);
  a_chain_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_op_valid && sc_op_chain |-> sc_op_kind != OP_SKIP && !sc_op_mt_q);
  a_wrap_template :
  assert property (@(posedge clk) disable iff (!rst_n) traffic |-> op_wrap_cmd == sc_op_dwrap_q);

  // HANDSHAKES
  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_op_valid && !sq_op_ready && !sc_op_chain |=> sc_op_valid && $stable(
      sc_op_addr
  ) && $stable(
      sc_op_len
  ) && $stable(
      sc_op_kind
  ) && $stable(
      sc_op_cs
  ) && $stable(
      sc_op_rsv
  ));
  a_mt_between :
  assert property (@(posedge clk) disable iff (!rst_n) mt_ready |-> !sc_burst_open_q && !sc_op_valid);
  // MAINTENANCE OPS
  // A taken maintenance op is the next op issued, once, unchained and whole,
  // with its own fields and no buffer space, and nothing chains onto it.
  logic mt_wait_q;
  logic mt_last_q;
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
      mt_last_q <= 1'b0;
      mt_kind_q <= '0;
      mt_cs_q <= 1'b0;
      mt_tmpl_q <= '0;
      mt_addr_q <= '0;
      mt_len_q <= '0;
      mt_dest_q <= '0;
      mt_strobe_q <= '0;
      mt_deskew_q <= '0;
    end else begin
      if (mt_valid && mt_ready) begin
        mt_wait_q <= 1'b1;
        mt_kind_q <= mt_kind;
        mt_cs_q <= mt_cs;
        mt_tmpl_q <= mt_tmpl;
        mt_addr_q <= mt_addr;
        mt_len_q <= mt_len;
        mt_dest_q <= mt_dest;
        mt_strobe_q <= mt_strobe;
        mt_deskew_q <= mt_deskew;
      end else if (fire) begin
        mt_wait_q <= 1'b0;
      end
      if (fire) mt_last_q <= mt_wait_q;
    end
  end

  a_mt_one :
  assert property (@(posedge clk) disable iff (!rst_n) mt_ready |-> !mt_wait_q);
  a_mt_next :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> sc_op_mt_q == mt_wait_q);
  a_mt_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && mt_wait_q |-> !sc_op_chain && sc_op_first && sc_op_last && sc_op_rsv == '0 &&
      sc_op_kind == mt_kind_q && sc_op_cs == mt_cs_q && sc_op_tmpl == mt_tmpl_q &&
      sc_op_addr == mt_addr_q && sc_op_len == mt_len_q && sc_op_dest == mt_dest_q &&
      sc_op_strobe == mt_strobe_q && sc_op_deskew == mt_deskew_q);
  a_traffic_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      traffic |-> sc_op_kind == OP_RD || sc_op_kind == OP_WR || sc_op_kind == OP_SKIP);
  a_chain_after_mt :
  assert property (@(posedge clk) disable iff (!rst_n) fire && sc_op_chain |-> !mt_last_q);

  a_cpl_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_cpl_valid |-> 32'(sc_cf_count) > 32'(sc_c_v_q));

  // TRAFFIC STOPS
  // Only an unchained op shown before the stop was seen may still be taken.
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
  wire stopped = hold_q | block_q[sc_op_cs];

  a_stop_no_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_op_valid && !sc_op_mt_q && stopped |-> !sc_op_chain && shown_q);

  // COVER
  c_chain_read :
  cover property (@(posedge clk) disable iff (!rst_n) fire && sc_op_chain && sc_op_kind != OP_WR);
  c_chain_write :
  cover property (@(posedge clk) disable iff (!rst_n) fire && sc_op_chain && sc_op_kind == OP_WR);
  c_skip :
  cover property (@(posedge clk) disable iff (!rst_n) fire && sc_op_kind == OP_SKIP);
  c_stop_taken :
  cover property (@(posedge clk) disable iff (!rst_n) traffic && hold_q);
  c_stop_mt :
  cover property (@(posedge clk) disable iff (!rst_n) mt_valid && mt_ready && hold_q);
  c_mt :
  cover property (@(posedge clk) disable iff (!rst_n) mt_valid && mt_ready);

  // A chain candidate that continues the open burst but breaks one rule
  wire joins = sc_f_v_q && sc_f_chain_q && sc_f_addr_q == sc_bu_next_q;
  c_chain_refused_odd :
  cover property (@(posedge clk) disable iff (!rst_n) joins && sc_bu_next_q[0]);
  c_chain_refused_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) joins && (sc_f_dwrap_q || sc_bu_dwrap_q));
  c_chain_refused_page :
  cover property (@(posedge clk) disable iff (!rst_n) joins && sc_f_page_start);
  c_chain_refused_room :
  cover property (@(posedge clk) disable iff (!rst_n) sc_sl_done && sc_f_chain_q && sc_sl_n == '0);

endmodule

bind els_sched_issue els_sched_issue_chk u_chk (.*);
