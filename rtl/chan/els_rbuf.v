// Read buffer: 128-word FIFO with space reservation and a per-word error flag.
module els_rbuf (
    clk,
    gclk,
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
    rb_empty
);

  `include "els_defs.vh"

  input wire clk;
  input wire gclk;
  input wire rst_n;

  // RESERVATION BY THE SCHEDULER
  input wire sc_rsv_valid;
  input wire [BUF_CNT_W-1:0] sc_rsv_words;
  output wire [BUF_CNT_W-1:0] rb_free;

  // WORDS FROM THE READ PATH
  input wire rp_push;
  input wire [AXI_DATA_W-1:0] rp_push_data;
  input wire rp_push_err;
  input wire rp_rel_valid;
  input wire [BUF_CNT_W-1:0] rp_rel_words;

  // HEAD WORD TO THE SYSTEM PORT
  output wire rb_rd_valid;
  output wire [AXI_DATA_W-1:0] rb_rd_data;
  output wire rb_rd_err;
  input wire sp_pop;
  output wire rb_empty;

  localparam [BUF_CNT_W-1:0] FULL_COUNT = BUF_DEPTH[BUF_CNT_W-1:0];
  localparam [BUF_CNT_W-1:0] ZERO_COUNT = {BUF_CNT_W{1'b0}};
  localparam [BUF_CNT_W-1:0] ONE_COUNT = {{(BUF_CNT_W - 1) {1'b0}}, 1'b1};

  reg [BUF_CNT_W-1:0] rb_reserved_q;
  reg [BUF_CNT_W-1:0] rb_free_q;

  // POINTERS AND COUNTS
  wire rb_push;
  wire rb_pop;
  wire rb_ram_rd;
  wire [BUF_AW-1:0] rb_wr_ptr;
  wire [BUF_AW-1:0] rb_rd_ptr;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BUF_CNT_W-1:0] rb_count;  // used by the checker only
  /* verilator lint_on UNUSEDSIGNAL */
  wire rb_out_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  // A push when full is refused inside the control
  els_fifo_ctrl u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_req      (rp_push),
      .pop_req       (sp_pop),
      .fc_push       (rb_push),
      .fc_pop        (rb_pop),
      .fc_ram_rd     (rb_ram_rd),
      .fc_wr_ptr_q   (rb_wr_ptr),
      .fc_rd_ptr_q   (rb_rd_ptr),
      .fc_count_q    (rb_count),
      .fc_out_valid_q(rb_out_valid),
      .fc_full       (),
      .fc_empty      (rb_empty)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // SPACE ACCOUNTING
  wire [BUF_CNT_W-1:0] rb_rsv_add = sc_rsv_valid ? sc_rsv_words : ZERO_COUNT;
  wire [BUF_CNT_W-1:0] rb_rel_sub = rp_rel_valid ? rp_rel_words : ZERO_COUNT;
  wire [BUF_CNT_W-1:0] rb_push_sub = rb_push ? ONE_COUNT : ZERO_COUNT;
  wire [BUF_CNT_W-1:0] rb_pop_add = rb_pop ? ONE_COUNT : ZERO_COUNT;

  // A push moves a word from reserved to stored, so free only moves on
  // reservations, releases and pops.
  wire [BUF_CNT_W-1:0] rb_reserved_d = rb_reserved_q + rb_rsv_add - rb_rel_sub - rb_push_sub;
  wire [BUF_CNT_W-1:0] rb_free_d = rb_free_q - rb_rsv_add + rb_rel_sub + rb_pop_add;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_reserved_q <= ZERO_COUNT;
      rb_free_q <= FULL_COUNT;
    end else begin
      rb_reserved_q <= rb_reserved_d;
      rb_free_q <= rb_free_d;
    end
  end

  // STORAGE
  els_ram_1r1w #(
      .DEPTH (BUF_DEPTH),
      .ADDR_W(BUF_AW),
      .DATA_W(AXI_DATA_W)
  ) u_data_ram (
      .clk    (gclk),
      .wr_en  (rb_push),
      .wr_addr(rb_wr_ptr),
      .wr_data(rp_push_data),
      .rd_en  (rb_ram_rd),
      .rd_addr(rb_rd_ptr),
      .rd_data(rb_rd_data)
  );

  els_ram_1r1w #(
      .DEPTH (BUF_DEPTH),
      .ADDR_W(BUF_AW),
      .DATA_W(1)
  ) u_err_ram (
      .clk    (gclk),
      .wr_en  (rb_push),
      .wr_addr(rb_wr_ptr),
      .wr_data(rp_push_err),
      .rd_en  (rb_ram_rd),
      .rd_addr(rb_rd_ptr),
      .rd_data(rb_rd_err)
  );

  // OUTPUTS
  assign rb_free = rb_free_q;
  assign rb_rd_valid = rb_out_valid;

endmodule
