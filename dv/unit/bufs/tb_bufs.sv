// Testbench wrapper: both channel buffers, each behind its own clock gate.
module tb_bufs (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        wb_gate_en,
    input  logic        rb_gate_en,
    // write buffer
    input  logic        wb_push,
    input  logic [63:0] wb_push_data,
    input  logic [ 7:0] wb_push_strb,
    output logic        wb_ready,
    input  logic        wb_pop,
    output logic        wb_rd_valid,
    output logic [63:0] wb_rd_data,
    output logic [ 7:0] wb_rd_strb,
    output logic        wb_empty,
    // read buffer
    input  logic        rb_rsv_valid,
    input  logic [ 7:0] rb_rsv_words,
    output logic [ 7:0] rb_free,
    input  logic        rb_push,
    input  logic [63:0] rb_push_data,
    input  logic        rb_push_err,
    input  logic        rb_rel_valid,
    input  logic [ 7:0] rb_rel_words,
    output logic        rb_rd_valid,
    output logic [63:0] rb_rd_data,
    output logic        rb_rd_err,
    input  logic        rb_pop,
    output logic        rb_empty
);

  logic wb_gclk;
  logic rb_gclk;

  els_clk_gate u_wb_gate (
      .clk    (clk),
      .en     (wb_gate_en),
      .test_en(1'b0),
      .gclk   (wb_gclk)
  );

  els_clk_gate u_rb_gate (
      .clk    (clk),
      .en     (rb_gate_en),
      .test_en(1'b0),
      .gclk   (rb_gclk)
  );

  els_wbuf u_wbuf (
      .clk        (clk),
      .gclk       (wb_gclk),
      .rst_n      (rst_n),
      .sp_push    (wb_push),
      .sp_data    (wb_push_data),
      .sp_strb    (wb_push_strb),
      .wb_ready   (wb_ready),
      .wp_pop     (wb_pop),
      .wb_rd_valid(wb_rd_valid),
      .wb_rd_data (wb_rd_data),
      .wb_rd_strb (wb_rd_strb),
      .wb_empty   (wb_empty)
  );

  els_rbuf u_rbuf (
      .clk         (clk),
      .gclk        (rb_gclk),
      .rst_n       (rst_n),
      .sc_rsv_valid(rb_rsv_valid),
      .sc_rsv_words(rb_rsv_words),
      .rb_free     (rb_free),
      .rp_push     (rb_push),
      .rp_push_data(rb_push_data),
      .rp_push_err (rb_push_err),
      .rp_rel_valid(rb_rel_valid),
      .rp_rel_words(rb_rel_words),
      .rb_rd_valid (rb_rd_valid),
      .rb_rd_data  (rb_rd_data),
      .rb_rd_err   (rb_rd_err),
      .sp_pop      (rb_pop),
      .rb_empty    (rb_empty)
  );

endmodule
