// Assertions on the piece splitter: one candidate in flight and every piece inside its limits.
// Assertions sample the asynchronous reset on the clock, which is intended here
/* verilator lint_off SYNCASYNCNET */
module els_split_chk (
    clk,
    rst_n,
    sl_start,
    sl_pos,
    sl_rem,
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
    sl_words,
    sl_last,
    sl_rem_next,
    sl_v1_q,
    sl_v2_q,
    sl_v3_q
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic sl_start;
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [DEV_ADDR_W:0] sl_pos;  // only the page offset is checked
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [LEN_W:0] sl_rem;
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
  input logic [BUF_CNT_W-1:0] sl_words;
  input logic sl_last;
  input logic [LEN_W:0] sl_rem_next;
  input logic sl_v1_q;
  input logic sl_v2_q;
  input logic sl_v3_q;

  wire [16:0] page_size = 17'd1 << sl_page_lg;
  wire [16:0] page_end = {1'b0, sl_pos[15:0] & 16'(page_size - 1)} + 17'(sl_n);
  wire [12:0] cs_need = sl_chain ? 13'(sl_n) : 13'(sl_n) + 13'(sl_pos[0]);
  wire [12:0] cs_room = sl_chain ? 13'(sl_bu_room) : 13'(sl_cs_room);
  wire [11:0] words = 12'(({9'b0, sl_pos[2:0]} + sl_n + 12'd7) >> 3);

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {sl_start, sl_v1_q, sl_v2_q, sl_v3_q, sl_done}
  ) <= 1);
  a_rem :
  assert property (@(posedge clk) disable iff (!rst_n)
      sl_done |-> sl_n <= sl_rem && sl_rem_next == sl_rem - sl_n && sl_last == (sl_n == sl_rem));
  a_words :
  assert property (@(posedge clk) disable iff (!rst_n) sl_done |-> words == 12'(sl_words) && sl_words <= 8'd128);
  a_page :
  assert property (@(posedge clk) disable iff (!rst_n) sl_done && !sl_dev_wrap |-> page_end <= page_size);
  a_cs :
  assert property (@(posedge clk) disable iff (!rst_n) sl_done |-> cs_need <= cs_room || sl_n == 12'd0);
  a_rb :
  assert property (@(posedge clk) disable iff (!rst_n) sl_done && sl_rb_apply |-> sl_words <= rb_free);

  // PIECES ENDED BY EACH RULE
  wire [8:0] cont_size = 9'd1 << sl_wrap_lg;
  wire [12:0] cont_end = 13'(sl_pos[7:0] & 8'(cont_size - 9'd1)) + 13'(sl_n);
  wire cut_short = sl_done && !sl_last && sl_n != '0;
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
  cover property (@(posedge clk) disable iff (!rst_n) cut_short && sl_rb_apply && sl_words == rb_free);
  c_split_words :
  cover property (@(posedge clk) disable iff (!rst_n) cut_short && sl_words == 8'd128);
  c_split_wrap_resumed :
  cover property (@(posedge clk) disable iff (!rst_n) sl_done && sl_dev_wrap && wrap_cut_q);

endmodule

bind els_split els_split_chk u_chk (.*);
