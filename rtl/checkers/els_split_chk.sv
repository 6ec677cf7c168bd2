// Assertions on the piece splitter: one candidate in flight and every piece inside its limits.
// Assertions sample the asynchronous reset on the clock, which is intended here
/* verilator lint_off SYNCASYNCNET */
module els_split_chk (
    clk,
    rst_n,
    sl_start,
    sl_pos,
    sl_rem,
    sl_addr,
    sl_wrap_lg,
    sl_dev_wrap,
    sl_rb_apply,
    sl_chain,
    sl_page_lg,
    sl_cs_room,
    sl_bu_room,
    rb_free,
    sl_done,
    sl_n,
    sl_len,
    sl_words,
    sl_last,
    sl_pos_next,
    sl_rem_next,
    sl_room_next,
    sl_v1_q,
    sl_v2_q,
    sl_v3_q
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic sl_start;
  input logic [DEV_ADDR_W:0] sl_pos;
  input logic [LEN_W:0] sl_rem;
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [DEV_ADDR_W-1:0] sl_addr;  // only the page offset is checked
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [WRAP_LG_W-1:0] sl_wrap_lg;
  input logic sl_dev_wrap;
  input logic sl_rb_apply;
  input logic sl_chain;
  input logic [PAGE_LG_W-1:0] sl_page_lg;
  input logic [CS_MAX_W-1:0] sl_cs_room;
  input logic [CS_MAX_W-1:0] sl_bu_room;
  input logic [BUF_CNT_W-1:0] rb_free;
  input logic sl_done;
  input logic [LEN_W:0] sl_n;
  input logic [LEN_W-1:0] sl_len;
  input logic [BUF_CNT_W-1:0] sl_words;
  input logic sl_last;
  input logic [DEV_ADDR_W:0] sl_pos_next;
  input logic [LEN_W:0] sl_rem_next;
  input logic [CS_MAX_W-1:0] sl_room_next;
  input logic sl_v1_q;
  input logic sl_v2_q;
  input logic sl_v3_q;

  // The read buffer space is taken when the candidate starts.
  logic [BUF_CNT_W-1:0] rb_start_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rb_start_q <= '0;
    else if (sl_start) rb_start_q <= rb_free;
  end

  wire [16:0] page_size = 17'd1 << sl_page_lg;
  wire [16:0] page_end = {1'b0, sl_addr[15:0] & 16'(page_size - 1)} + 17'(sl_n);
  wire [8:0] cont_size = 9'd1 << sl_wrap_lg;
  wire [7:0] cont_mask = 8'(cont_size - 9'd1);
  wire [12:0] cont_end = 13'(sl_pos[7:0] & cont_mask) + 13'(sl_n);
  wire [12:0] cs_need = sl_chain ? 13'(sl_n) : 13'(sl_n) + 13'(sl_pos[0]);
  wire [12:0] cs_room = sl_chain ? 13'(sl_bu_room) : 13'(sl_cs_room);
  wire [11:0] words = 12'(({9'b0, sl_pos[2:0]} + sl_n + 12'd7) >> 3);
  wire linear_wrap = !sl_dev_wrap && sl_wrap_lg != '0;

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {sl_start, sl_v1_q, sl_v2_q, sl_v3_q, sl_done}
  ) <= 1);

  // PIECE COVERS ITS BYTES IN ORDER
  a_rem :
  assert property (@(posedge clk) disable iff (!rst_n)
      sl_done |-> sl_n <= sl_rem && sl_rem_next == sl_rem - sl_n && sl_last == (sl_n == sl_rem));
  a_pos_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      sl_done |-> sl_pos_next == sl_pos + 29'(sl_n) && sl_len == 11'(sl_n - 12'd1));
  a_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      sl_done && sl_rem != '0 |-> sl_n != '0 || (sl_rb_apply && rb_start_q == '0) ||
      (sl_chain && sl_bu_room == '0));

  // LIMITS
  a_words :
  assert property (@(posedge clk) disable iff (!rst_n) sl_done |-> words == 12'(sl_words) && sl_words <= 8'd128);
  a_page :
  assert property (@(posedge clk) disable iff (!rst_n) sl_done && !sl_dev_wrap |-> page_end <= page_size);
  a_container :
  assert property (@(posedge clk) disable iff (!rst_n) sl_done && linear_wrap |-> cont_end <= 13'(cont_size));
  a_cs :
  assert property (@(posedge clk) disable iff (!rst_n) sl_done |-> cs_need <= cs_room || sl_n == 12'd0);
  a_room_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      sl_done && sl_n != '0 |-> 13'(sl_room_next) == cs_room - cs_need);
  a_rb :
  assert property (@(posedge clk) disable iff (!rst_n)
      sl_done && sl_rb_apply && sl_n != '0 |-> sl_words <= rb_start_q);

  // WRAPS
  // A wrap piece starts at the byte of its unrolled position inside the
  // container, and a wrap command never runs past the end of its wrap.
  a_wrap_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      sl_done && sl_wrap_lg != '0 |-> (sl_addr[7:0] & cont_mask) == (sl_pos[7:0] & cont_mask));
  a_wrap_within :
  assert property (@(posedge clk) disable iff (!rst_n) sl_done && sl_dev_wrap |-> 13'(sl_rem) <= 13'(cont_size));

  // PIECES ENDED BY EACH RULE
  wire  cut_short = sl_done && !sl_last && sl_n != '0;
  logic wrap_cut_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wrap_cut_q <= 1'b0;
    else if (sl_done) wrap_cut_q <= cut_short && sl_dev_wrap && cs_need == cs_room;
  end

  c_split_page :
  cover property (@(posedge clk) disable iff (!rst_n) cut_short && !sl_dev_wrap && page_end == page_size);
  c_split_container :
  cover property (@(posedge clk) disable iff (!rst_n)
      cut_short && !sl_dev_wrap && sl_wrap_lg != '0 && cont_end == 13'(cont_size));
  c_split_cs :
  cover property (@(posedge clk) disable iff (!rst_n) cut_short && cs_need == cs_room);
  c_split_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) cut_short && sl_rb_apply && sl_words == rb_start_q);
  c_split_words :
  cover property (@(posedge clk) disable iff (!rst_n) cut_short && sl_words == 8'd128);
  c_split_wrap_resumed :
  cover property (@(posedge clk) disable iff (!rst_n) sl_done && sl_dev_wrap && wrap_cut_q);

endmodule

bind els_split els_split_chk u_chk (.*);
