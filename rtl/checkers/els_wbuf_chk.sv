// Assertions for the write buffer.
module els_wbuf_chk (
    clk,
    rst_n,
    sp_push,
    sp_data,
    sp_strb,
    wb_ready,
    wp_pop,
    wb_rd_valid,
    wb_rd_data,
    wb_rd_strb,
    wb_empty
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic sp_push;
  input logic [AXI_DATA_W-1:0] sp_data;
  input logic [AXI_STRB_W-1:0] sp_strb;
  input logic wb_ready;
  input logic wp_pop;
  input logic wb_rd_valid;
  input logic [AXI_DATA_W-1:0] wb_rd_data;
  input logic [AXI_STRB_W-1:0] wb_rd_strb;
  input logic wb_empty;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // HANDSHAKES
  a_push_not_full :
  assert property (sp_push |-> wb_ready);
  a_pop_not_empty :
  assert property (wp_pop |-> wb_rd_valid);
  a_head_stable :
  assert property (wb_rd_valid && !wp_pop |=> wb_rd_valid && $stable(
      wb_rd_data
  ) && $stable(
      wb_rd_strb
  ));

  // FLAGS
  a_empty_head :
  assert property (wb_empty |-> !wb_rd_valid);

  // ORDER
  // The next word pushed while none is watched is followed by the count of words ahead of
  // it, and must leave after exactly those words with its own data and strobes.
  wire push = sp_push && wb_ready;
  wire pop = wp_pop && wb_rd_valid;
  logic [BUF_CNT_W-1:0] count_q;
  logic watch_q;
  logic [BUF_CNT_W-1:0] ahead_q;
  logic [AXI_STRB_W+AXI_DATA_W-1:0] word_q;
  logic [BUF_CNT_W-1:0] waited_q;
  wire watch_out = watch_q && pop && ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      watch_q  <= 1'b0;
      ahead_q  <= '0;
      word_q   <= '0;
      waited_q <= '0;
    end else begin
      count_q <= count_q + BUF_CNT_W'(push) - BUF_CNT_W'(pop);
      if (push && (!watch_q || watch_out)) begin
        watch_q  <= 1'b1;
        ahead_q  <= count_q - BUF_CNT_W'(pop);
        word_q   <= {sp_strb, sp_data};
        waited_q <= count_q - BUF_CNT_W'(pop);
      end else if (watch_out) begin
        watch_q <= 1'b0;
      end else if (watch_q && pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  a_watch_order :
  assert property (watch_out |-> {wb_rd_strb, wb_rd_data} == word_q);
  a_watch_held :
  assert property (watch_q |-> ahead_q < count_q);
  a_ready_count :
  assert property (wb_ready == (count_q != BUF_DEPTH[BUF_CNT_W-1:0]));

  c_watch_deep :
  cover property (watch_out && waited_q >= 8'd3);

endmodule

bind els_wbuf els_wbuf_chk u_chk (.*);
