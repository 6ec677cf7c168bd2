// Assertions for the XIP subsystem's idle output.
// Assertions sample the asynchronous reset on the clock, which is intended here
/* verilator lint_off SYNCASYNCNET */
module els_xip_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       x_arvalid,
    input logic       x_arready,
    input logic       x_rvalid,
    input logic       x_rready,
    input logic       x_rlast,
    input logic       xb_xrq_valid,
    input logic [1:0] rp_xw_valid,
    input logic [7:0] owed_any,      // lines owed fill words, from the line buffer's checker
    input logic       xp_idle
);

  // READS OPEN
  wire ar_fire = x_arvalid && x_arready;
  wire r_done = x_rvalid && x_rready && x_rlast;
  int  reads_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open <= 0;
    end else begin
      reads_open <= reads_open + int'(ar_fire) - int'(r_done);
    end
  end

  // IDLE
  a_idle_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |=> !xp_idle);

  a_idle_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) xp_idle |-> reads_open == 0);

  a_idle_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) xp_idle |-> !xb_xrq_valid);

  // Fill words only arrive for a line in its fill state
  a_idle_no_fill_word :
  assert property (@(posedge clk) disable iff (!rst_n) xp_idle |-> rp_xw_valid == 2'b00);

  // PROGRESS
  // The oldest open read gets a beat within 6 cycles of its last one or of its AR, not
  // counting cycles in which a fill word, the decoder or the master is awaited.
  wire env_owes = owed_any != 8'd0 || xb_xrq_valid || (x_rvalid && !x_rready);
  int  stall;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall <= 0;
    end else begin
      stall <= (reads_open == 0 || (x_rvalid && x_rready) || env_owes) ? 0 : stall + 1;
    end
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) stall < 6);

  // COVER
  c_idle_rises :
  cover property (@(posedge clk) disable iff (!rst_n) !xp_idle ##1 xp_idle);

endmodule

bind els_xip els_xip_chk u_chk (
    .*,
    .owed_any(u_buf.u_chk.owed_any)
);
