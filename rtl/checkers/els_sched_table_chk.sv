// Assertions on the scheduler entry table: queue accounting, dependency rows, order and wrap containers.
// Assertions sample the asynchronous reset on the clock, which is intended here
/* verilator lint_off SYNCASYNCNET */
module els_sched_table_chk (
    clk,
    rst_n,
    enq_valid,
    enq_ready,
    sc_free,
    sc_empty,
    sc_alloc_q,
    sc_valid_q,
    sc_write_q,
    sc_dwrap_q,
    sc_pend,
    sc_dep_q,
    sc_older_q,
    sc_wlg_q,
    sc_pos_q,
    sc_issue,
    sc_op_idx,
    sc_op_pos_next,
    sc_cpl_rewind,
    sc_cpl_idx,
    sc_rd_head,
    sc_wr_head,
    sc_dep_clear,
    sc_wmark_hit,
    sc_age_hit,
    sc_promo_hit
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic enq_valid;
  input logic enq_ready;
  input logic [QUEUE_CNT_W-1:0] sc_free;
  input logic sc_empty;
  input logic [QUEUE_DEPTH-1:0] sc_alloc_q;
  input logic [QUEUE_DEPTH-1:0] sc_valid_q;
  input logic [QUEUE_DEPTH-1:0] sc_write_q;
  input logic [QUEUE_DEPTH-1:0] sc_dwrap_q;
  input logic [QUEUE_DEPTH-1:0] sc_pend;
  input logic [QUEUE_DEPTH-1:0] sc_dep_q[0:7];
  input logic [QUEUE_DEPTH-1:0] sc_older_q[0:7];
  input logic [WRAP_LG_W-1:0] sc_wlg_q[0:7];
  input logic [DEV_ADDR_W:0] sc_pos_q[0:7];
  input logic sc_issue;
  input logic [QUEUE_IDX_W-1:0] sc_op_idx;
  input logic [DEV_ADDR_W:0] sc_op_pos_next;
  input logic sc_cpl_rewind;
  input logic [QUEUE_IDX_W-1:0] sc_cpl_idx;
  input logic [QUEUE_DEPTH-1:0] sc_rd_head;
  input logic [QUEUE_DEPTH-1:0] sc_wr_head;
  input logic [QUEUE_DEPTH-1:0] sc_dep_clear;
  input logic sc_wmark_hit;
  input logic sc_age_hit;
  input logic sc_promo_hit;

  // WRAP CONTAINER OF THE ISSUED PIECE
  // A piece advances its entry's unrolled position by its length.
  wire [DEV_ADDR_W:0] pos = sc_pos_q[sc_op_idx];
  wire [12:0] count = 13'(sc_op_pos_next - pos);
  wire [2:0] wlg = sc_wlg_q[sc_op_idx];
  wire [7:0] cont_size = 8'd1 << wlg;
  wire [12:0] cont_end = 13'(pos[7:0] & 8'(cont_size - 8'd1)) + count;

  // QUEUE ACCOUNTING
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sc_free) == 8 - $countones(sc_alloc_q));
  a_valid_in_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) (sc_valid_q & ~sc_alloc_q) == 8'd0);
  a_enq_ready :
  assert property (@(posedge clk) disable iff (!rst_n) enq_ready |-> sc_free != 4'd0);
  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) sc_empty == (sc_alloc_q == 8'd0));

  // HAZARDS AND ORDER
  a_no_pending_dep :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_issue |-> (sc_dep_q[sc_op_idx] & sc_valid_q) == 8'd0);
  a_dep_older :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_issue |-> (sc_dep_q[sc_op_idx] & sc_valid_q & ~sc_older_q[sc_op_idx]) == 8'd0);
  a_issue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sc_issue |-> sc_pend[sc_op_idx]);
  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) sc_issue && !sc_write_q[sc_op_idx] |->
      (sc_older_q[sc_op_idx] & sc_pend & ~sc_write_q) == 8'd0);
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) sc_issue && sc_write_q[sc_op_idx] |->
      (sc_older_q[sc_op_idx] & sc_pend & sc_write_q) == 8'd0);
  a_issue_rewind_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sc_issue && sc_cpl_rewind && sc_op_idx == sc_cpl_idx));

  // SPLIT LIMITS
  a_container :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_issue && !sc_dwrap_q[sc_op_idx] && wlg != 3'd0 |-> cont_end <= 13'(cont_size));

  // COVER
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) enq_valid && !enq_ready);

  // Writes that go ahead of waiting reads, for each reason
  wire reads_wait = |(sc_pend & ~sc_write_q);
  c_write_promoted :
  cover property (@(posedge clk) disable iff (!rst_n) sc_promo_hit && reads_wait);
  c_write_age :
  cover property (@(posedge clk) disable iff (!rst_n) sc_age_hit && reads_wait);
  c_write_watermark :
  cover property (@(posedge clk) disable iff (!rst_n) sc_wmark_hit && reads_wait);
  c_dep_wait :
  cover property (@(posedge clk) disable iff (!rst_n) |((sc_rd_head | sc_wr_head) & ~sc_dep_clear));

endmodule

bind els_sched_table els_sched_table_chk u_chk (.*);
