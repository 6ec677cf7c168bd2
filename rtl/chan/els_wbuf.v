// Write buffer: 128-word data FIFO with byte strobes behind the RAM wrapper.
module els_wbuf (
    clk,
    gclk,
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

  input wire clk;
  input wire gclk;
  input wire rst_n;

  // PACKED WORDS FROM THE SYSTEM PORT
  input wire sp_push;
  input wire [AXI_DATA_W-1:0] sp_data;
  input wire [AXI_STRB_W-1:0] sp_strb;
  output wire wb_ready;

  // HEAD WORD TO THE WRITE PATH
  input wire wp_pop;
  output wire wb_rd_valid;
  output wire [AXI_DATA_W-1:0] wb_rd_data;
  output wire [AXI_STRB_W-1:0] wb_rd_strb;
  output wire wb_empty;

  // POINTERS AND COUNTS
  wire wb_push;
  wire wb_ram_rd;
  wire [BUF_AW-1:0] wb_wr_ptr;
  wire [BUF_AW-1:0] wb_rd_ptr;
  wire wb_full;

  /* verilator lint_off PINCONNECTEMPTY */
  // The pop and the count are checked inside the control
  els_fifo_ctrl u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_req      (sp_push),
      .pop_req       (wp_pop),
      .fc_push       (wb_push),
      .fc_pop        (),
      .fc_ram_rd     (wb_ram_rd),
      .fc_wr_ptr_q   (wb_wr_ptr),
      .fc_rd_ptr_q   (wb_rd_ptr),
      .fc_count_q    (),
      .fc_out_valid_q(wb_rd_valid),
      .fc_full       (wb_full),
      .fc_empty      (wb_empty)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STORAGE
  els_ram_1r1w #(
      .DEPTH (BUF_DEPTH),
      .ADDR_W(BUF_AW),
      .DATA_W(AXI_DATA_W)
  ) u_data_ram (
      .clk    (gclk),
      .wr_en  (wb_push),
      .wr_addr(wb_wr_ptr),
      .wr_data(sp_data),
      .rd_en  (wb_ram_rd),
      .rd_addr(wb_rd_ptr),
      .rd_data(wb_rd_data)
  );

  els_ram_1r1w #(
      .DEPTH (BUF_DEPTH),
      .ADDR_W(BUF_AW),
      .DATA_W(AXI_STRB_W)
  ) u_strb_ram (
      .clk    (gclk),
      .wr_en  (wb_push),
      .wr_addr(wb_wr_ptr),
      .wr_data(sp_strb),
      .rd_en  (wb_ram_rd),
      .rd_addr(wb_rd_ptr),
      .rd_data(wb_rd_strb)
  );

  // OUTPUTS
  assign wb_ready = ~wb_full;

endmodule
