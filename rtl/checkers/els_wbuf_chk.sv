// Assertions for the write buffer.
module els_wbuf_chk (
    clk,
    rst_n,
    sp_push,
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

endmodule

bind els_wbuf els_wbuf_chk u_chk (.*);
