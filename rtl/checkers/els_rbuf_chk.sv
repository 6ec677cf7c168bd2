// Assertions for the read buffer and its space accounting.
module els_rbuf_chk (
    clk,
    rst_n,
    sc_rsv_valid,
    sc_rsv_words,
    rb_free,
    rp_push,
    rp_push_data,
    rp_push_err,
    rp_rel_valid,
    rp_rel_words,
    rb_rd_valid,
    rb_rd_data,
    rb_rd_err,
    sp_pop,
    rb_count,
    rb_reserved_q
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic sc_rsv_valid;
  input logic [BUF_CNT_W-1:0] sc_rsv_words;
  input logic [BUF_CNT_W-1:0] rb_free;
  input logic rp_push;
  input logic [AXI_DATA_W-1:0] rp_push_data;
  input logic rp_push_err;
  input logic rp_rel_valid;
  input logic [BUF_CNT_W-1:0] rp_rel_words;
  input logic rb_rd_valid;
  input logic [AXI_DATA_W-1:0] rb_rd_data;
  input logic rb_rd_err;
  input logic sp_pop;
  input logic [BUF_CNT_W-1:0] rb_count;
  input logic [BUF_CNT_W-1:0] rb_reserved_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam [BUF_CNT_W-1:0] FULL_COUNT = BUF_DEPTH[BUF_CNT_W-1:0];
  localparam [BUF_CNT_W-1:0] ZERO_COUNT = '0;
  localparam [BUF_CNT_W+1:0] FULL_SUM = {2'b00, FULL_COUNT};

  // Reserved words available to pushes and releases this cycle
  wire [BUF_CNT_W+1:0] rsv_have = {2'b00, rb_reserved_q} + {2'b00, sc_rsv_valid ? sc_rsv_words : ZERO_COUNT};
  wire [BUF_CNT_W+1:0] rsv_take = {2'b00, rp_rel_valid ? rp_rel_words : ZERO_COUNT} +
      {{(BUF_CNT_W + 1) {1'b0}}, rp_push};
  wire [BUF_CNT_W+1:0] held = {2'b00, rb_reserved_q} + {2'b00, rb_count};
  wire [BUF_CNT_W+1:0] total = held + {2'b00, rb_free};

  // HANDSHAKES
  a_push_not_full :
  assert property (rp_push |-> rb_count < FULL_COUNT);
  a_pop_not_empty :
  assert property (sp_pop |-> rb_rd_valid);
  a_head_stable :
  assert property (rb_rd_valid && !sp_pop |=> rb_rd_valid && $stable(
      rb_rd_data
  ) && $stable(
      rb_rd_err
  ));

  // SPACE ACCOUNTING
  a_rsv_fits :
  assert property (sc_rsv_valid |-> sc_rsv_words <= rb_free);
  a_take_reserved :
  assert property (rsv_take <= rsv_have);
  a_reserved_cap :
  assert property (held <= FULL_SUM);
  a_free_sum :
  assert property (total == FULL_SUM);

  // ORDER
  // The next word pushed while none is watched is followed by the count of words ahead of
  // it, and must leave after exactly those words with its own data and error flag.
  wire pop = sp_pop && rb_rd_valid;
  logic [BUF_CNT_W-1:0] count_q;
  logic watch_q;
  logic [BUF_CNT_W-1:0] ahead_q;
  logic [AXI_DATA_W:0] word_q;
  wire watch_out = watch_q && pop && ahead_q == ZERO_COUNT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      watch_q <= 1'b0;
      ahead_q <= '0;
      word_q  <= '0;
    end else begin
      count_q <= count_q + BUF_CNT_W'(rp_push) - BUF_CNT_W'(pop);
      if (rp_push && (!watch_q || watch_out)) begin
        watch_q <= 1'b1;
        ahead_q <= count_q - BUF_CNT_W'(pop);
        word_q  <= {rp_push_err, rp_push_data};
      end else if (watch_out) begin
        watch_q <= 1'b0;
      end else if (watch_q && pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  a_watch_order :
  assert property (watch_out |-> {rb_rd_err, rb_rd_data} == word_q);
  a_watch_held :
  assert property (watch_q |-> ahead_q < count_q);
  a_count_ports :
  assert property (rb_count == count_q);

  // COVER
  c_all_reserved :
  cover property (rb_free == ZERO_COUNT && sc_rsv_valid == 1'b0 && rp_push);
  c_watch_error :
  cover property (watch_out && rb_rd_err);

endmodule

bind els_rbuf els_rbuf_chk u_chk (.*);
