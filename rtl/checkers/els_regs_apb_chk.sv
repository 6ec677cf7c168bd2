// Assertions for the APB4 slave timing of the register block.
// Assertions sample the asynchronous reset on the clock, which is intended here
/* verilator lint_off SYNCASYNCNET */
module els_regs_apb_chk (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    ap_addr,
    ap_rd_addr,
    pready,
    pslverr,
    ap_wr,
    ap_wr_err,
    ap_tab_rd,
    ap_tab_re,
    ap_live_q,
    ap_held_q
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [APB_ADDR_W-1:2] ap_addr;
  input logic [APB_ADDR_W-1:2] ap_rd_addr;
  input logic pready;
  input logic pslverr;
  input logic ap_wr;
  input logic ap_wr_err;
  input logic ap_tab_rd;
  input logic ap_tab_re;
  input logic ap_live_q;
  input logic ap_held_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // WAIT STATES
  a_access_ends :
  assert property (psel && penable && pready |=> !penable);
  a_write_no_wait :
  assert property (psel && penable && pwrite && ap_live_q |-> pready);
  a_no_transfer_in_reset :
  assert property (!ap_live_q |-> !pready);
  // A setup phase in reset is left to a_read_after_hold, because its read takes one cycle more
  a_read_one_wait :
  assert property (psel && !penable && !pwrite && !ap_tab_re && ap_live_q |=> !pready ##1 pready);
  a_table_read_two_waits :
  assert property (psel && !penable && !pwrite && ap_tab_re && ap_live_q
                   |=> !pready ##1 !pready ##1 pready);

  // HELD READ ADDRESS
  a_read_addr_held :
  assert property (psel && penable && ap_held_q |-> ap_rd_addr == ap_addr);
  a_read_after_hold :
  assert property (psel && penable && !pwrite && !ap_held_q |-> !pready);

  // STROBES
  a_table_read_in_setup :
  assert property (ap_tab_re |-> psel && !penable && ap_tab_rd);
  a_write_in_access :
  assert property (ap_wr |-> psel && penable && pwrite);
  a_error_only_with_ready :
  assert property (ap_live_q && pslverr |-> pready);
  a_refused_write_ends :
  assert property (ap_wr && ap_wr_err |-> pslverr);

endmodule

bind els_regs_apb els_regs_apb_chk u_chk (.*);
