// Formal harness of the write and read buffers and their shared FIFO control, at full size.
module els_fifo_ctrl_formal (
    clk,
    rst_n,
    wb_push,
    wb_data,
    wb_strb,
    wb_pop,
    wb_pick,
    rb_rsv_valid,
    rb_rsv_words,
    rb_push,
    rb_data,
    rb_err,
    rb_rel_valid,
    rb_rel_words,
    rb_pop,
    rb_pick
);

  `include "els_defs.vh"

  localparam integer WB_W = AXI_DATA_W + AXI_STRB_W;
  localparam integer RB_W = AXI_DATA_W + 1;
  localparam integer SUM_W = BUF_CNT_W + 2;
  localparam [BUF_CNT_W-1:0] FULL_COUNT = BUF_DEPTH[BUF_CNT_W-1:0];

  input logic clk;
  input logic rst_n;
  input logic wb_push;
  input logic [AXI_DATA_W-1:0] wb_data;
  input logic [AXI_STRB_W-1:0] wb_strb;
  input logic wb_pop;
  input logic wb_pick;
  input logic rb_rsv_valid;
  input logic [BUF_CNT_W-1:0] rb_rsv_words;
  input logic rb_push;
  input logic [AXI_DATA_W-1:0] rb_data;
  input logic rb_err;
  input logic rb_rel_valid;
  input logic [BUF_CNT_W-1:0] rb_rel_words;
  input logic rb_pop;
  input logic rb_pick;

  // RESET IN THE FIRST CYCLE ONLY
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (rst_n == !init_q);
  wire run = !init_q;

  // DESIGN
  // The RAM clock is the free clock here, the gating rules belong to the channel.
  logic wb_ready;
  logic wb_rd_valid;
  logic [AXI_DATA_W-1:0] wb_rd_data;
  logic [AXI_STRB_W-1:0] wb_rd_strb;
  logic wb_empty;
  logic [BUF_CNT_W-1:0] rb_free;
  logic rb_rd_valid;
  logic [AXI_DATA_W-1:0] rb_rd_data;
  logic rb_rd_err;
  logic rb_empty;

  els_wbuf u_wbuf (
      .clk        (clk),
      .gclk       (clk),
      .rst_n      (rst_n),
      .sp_push    (wb_push),
      .sp_data    (wb_data),
      .sp_strb    (wb_strb),
      .wb_ready   (wb_ready),
      .wp_pop     (wb_pop),
      .wb_rd_valid(wb_rd_valid),
      .wb_rd_data (wb_rd_data),
      .wb_rd_strb (wb_rd_strb),
      .wb_empty   (wb_empty)
  );

  els_rbuf u_rbuf (
      .clk         (clk),
      .gclk        (clk),
      .rst_n       (rst_n),
      .sc_rsv_valid(rb_rsv_valid),
      .sc_rsv_words(rb_rsv_words),
      .rb_free     (rb_free),
      .rp_push     (rb_push),
      .rp_push_data(rb_data),
      .rp_push_err (rb_err),
      .rp_rel_valid(rb_rel_valid),
      .rp_rel_words(rb_rel_words),
      .rb_rd_valid (rb_rd_valid),
      .rb_rd_data  (rb_rd_data),
      .rb_rd_err   (rb_rd_err),
      .sp_pop      (rb_pop),
      .rb_empty    (rb_empty)
  );

  // READ BUFFER RESERVATIONS
  // The scheduler reserves only free words, and the read path pushes and
  // releases only reserved ones.
  wire [SUM_W-1:0] rsv_have = SUM_W'(u_rbuf.rb_reserved_q) + SUM_W'(rb_rsv_valid ? rb_rsv_words : 8'd0);
  wire [SUM_W-1:0] rsv_take = SUM_W'(rb_rel_valid ? rb_rel_words : 8'd0) + SUM_W'(rb_push);
  always_comb begin
    assume (!rb_rsv_valid || rb_rsv_words <= rb_free);
    assume (rsv_take <= rsv_have);
  end

  // WORDS AS SEEN AT THE PORTS
  wire wb_in = wb_push && wb_ready;
  wire wb_out = wb_pop && wb_rd_valid;
  wire rb_in = rb_push;
  wire rb_out = rb_pop && rb_rd_valid;

  logic wb_live;
  logic wb_tag_out;
  logic [BUF_CNT_W-1:0] wb_count;
  logic [BUF_CNT_W-1:0] wb_ahead;
  logic [WB_W-1:0] wb_tag;
  logic rb_live;
  logic rb_tag_out;
  logic [BUF_CNT_W-1:0] rb_count;
  logic [BUF_CNT_W-1:0] rb_ahead;
  logic [RB_W-1:0] rb_tag;

  els_fifo_watch #(
      .WIDTH(WB_W)
  ) u_wb_watch (
      .clk    (clk),
      .rst_n  (rst_n),
      .push   (wb_in),
      .pop    (wb_out),
      .pick   (wb_pick),
      .data   ({wb_strb, wb_data}),
      .live_q (wb_live),
      .count_q(wb_count),
      .ahead_q(wb_ahead),
      .tag_q  (wb_tag),
      .tag_out(wb_tag_out)
  );

  els_fifo_watch #(
      .WIDTH(RB_W)
  ) u_rb_watch (
      .clk    (clk),
      .rst_n  (rst_n),
      .push   (rb_in),
      .pop    (rb_out),
      .pick   (rb_pick),
      .data   ({rb_err, rb_data}),
      .live_q (rb_live),
      .count_q(rb_count),
      .ahead_q(rb_ahead),
      .tag_q  (rb_tag),
      .tag_out(rb_tag_out)
  );

  // NOTHING LOST OR DUPLICATED, ORDER KEPT
  // The watched word leaves after exactly the words that were in the buffer
  // when it entered, and with its own data.
  always_comb begin
    if (run) begin
      assert (!wb_tag_out || {wb_rd_strb, wb_rd_data} == wb_tag);
      assert (!rb_tag_out || {rb_rd_err, rb_rd_data} == rb_tag);
    end
  end

  // COUNTS AND FLAGS
  wire [BUF_CNT_W-1:0] wb_fc_count = u_wbuf.u_ctrl.fc_count_q;
  wire [BUF_CNT_W-1:0] wb_fc_ram = u_wbuf.u_ctrl.fc_ram_count_q;
  wire wb_fc_out = u_wbuf.u_ctrl.fc_out_valid_q;
  wire [BUF_AW-1:0] wb_wr_ptr = u_wbuf.u_ctrl.fc_wr_ptr_q;
  wire [BUF_AW-1:0] wb_rd_ptr = u_wbuf.u_ctrl.fc_rd_ptr_q;
  wire [BUF_CNT_W-1:0] rb_fc_count = u_rbuf.u_ctrl.fc_count_q;
  wire [BUF_CNT_W-1:0] rb_fc_ram = u_rbuf.u_ctrl.fc_ram_count_q;
  wire rb_fc_out = u_rbuf.u_ctrl.fc_out_valid_q;
  wire [BUF_AW-1:0] rb_wr_ptr = u_rbuf.u_ctrl.fc_wr_ptr_q;
  wire [BUF_AW-1:0] rb_rd_ptr = u_rbuf.u_ctrl.fc_rd_ptr_q;
  wire [SUM_W-1:0] rb_total = SUM_W'(u_rbuf.rb_reserved_q) + SUM_W'(rb_fc_count) + SUM_W'(rb_free);

  always_comb begin
    if (run) begin
      assert (wb_fc_count == wb_count);
      assert (wb_fc_count <= FULL_COUNT);
      assert (SUM_W'(wb_fc_count) == SUM_W'(wb_fc_ram) + SUM_W'(wb_fc_out));
      assert (BUF_AW'(wb_wr_ptr - wb_rd_ptr) == wb_fc_ram[BUF_AW-1:0]);
      assert (wb_fc_out || wb_fc_ram <= 8'd1);
      assert (wb_ready == (wb_fc_count != FULL_COUNT));
      assert (wb_empty == (wb_fc_count == 8'd0));
      assert (wb_empty || wb_rd_valid || u_wbuf.wb_ram_rd);

      assert (rb_fc_count == rb_count);
      assert (rb_fc_count <= FULL_COUNT);
      assert (SUM_W'(rb_fc_count) == SUM_W'(rb_fc_ram) + SUM_W'(rb_fc_out));
      assert (BUF_AW'(rb_wr_ptr - rb_rd_ptr) == rb_fc_ram[BUF_AW-1:0]);
      assert (rb_fc_out || rb_fc_ram <= 8'd1);
      assert (rb_empty == (rb_fc_count == 8'd0));
      assert (rb_empty || rb_rd_valid || u_rbuf.rb_ram_rd);
      assert (rb_total == SUM_W'(FULL_COUNT));
      assert (!rb_push || rb_fc_count != FULL_COUNT);
    end
  end

  // WHERE THE WATCHED WORD IS
  // Helper invariants for the induction: the word is in the head register
  // when no word is ahead of it there, otherwise in its RAM slot.
  wire wb_at_head = wb_fc_out && wb_ahead == 8'd0;
  wire rb_at_head = rb_fc_out && rb_ahead == 8'd0;
  wire [BUF_AW-1:0] wb_slot = wb_rd_ptr + BUF_AW'(wb_ahead - BUF_CNT_W'(wb_fc_out));
  wire [BUF_AW-1:0] rb_slot = rb_rd_ptr + BUF_AW'(rb_ahead - BUF_CNT_W'(rb_fc_out));
  wire [AXI_DATA_W-1:0] wb_mem_data = u_wbuf.u_data_ram.g_flops.mem[wb_slot];
  wire [AXI_STRB_W-1:0] wb_mem_strb = u_wbuf.u_strb_ram.g_flops.mem[wb_slot];
  wire [AXI_DATA_W-1:0] rb_mem_data = u_rbuf.u_data_ram.g_flops.mem[rb_slot];
  wire rb_mem_err = u_rbuf.u_err_ram.g_flops.mem[rb_slot];

  always_comb begin
    if (run) begin
      assert (!wb_live || wb_ahead < wb_count);
      assert (!wb_live || !wb_at_head || {wb_rd_strb, wb_rd_data} == wb_tag);
      assert (!wb_live || wb_at_head || {wb_mem_strb, wb_mem_data} == wb_tag);
      assert (!rb_live || rb_ahead < rb_count);
      assert (!rb_live || !rb_at_head || {rb_rd_err, rb_rd_data} == rb_tag);
      assert (!rb_live || rb_at_head || {rb_mem_err, rb_mem_data} == rb_tag);
    end
  end

  // REACHABILITY
  always_comb begin
    if (run) begin
      cover (wb_tag_out && wb_fc_count == 8'd1);
      cover (rb_tag_out && rb_fc_count == 8'd3);
      cover (wb_live && wb_ahead == 8'd3 && wb_fc_count == 8'd6);
      cover (wb_empty && wb_push);
      cover (wb_fc_count == 8'd1 && wb_in && wb_out);
      cover (rb_free == 8'd0 && rb_rel_valid);
    end
  end

endmodule

// Follows one word picked at its push through a FIFO by the count of words ahead of it.
module els_fifo_watch #(
    parameter WIDTH = 64
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic             pop,
    input  logic             pick,
    input  logic [WIDTH-1:0] data,
    output logic             live_q,
    output logic [      7:0] count_q,
    output logic [      7:0] ahead_q,
    output logic [WIDTH-1:0] tag_q,
    output logic             tag_out
);

  assign tag_out = live_q && pop && ahead_q == 8'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q  <= 1'b0;
      count_q <= '0;
      ahead_q <= '0;
      tag_q   <= '0;
    end else begin
      count_q <= count_q + 8'(push) - 8'(pop);
      if (push && pick && (!live_q || tag_out)) begin
        live_q  <= 1'b1;
        ahead_q <= count_q - 8'(pop);
        tag_q   <= data;
      end else if (tag_out) begin
        live_q <= 1'b0;
      end else if (live_q && pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

endmodule
