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
    input logic       ad_xrq_ready,
    input logic       ad_xrq_drop,
    input logic [2:0] xb_xrq_line,
    input logic [1:0] rp_xw_valid,
    input logic [5:0] rp_xw_line,
    input logic [5:0] rp_xw_word,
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
  // Fill words owed by the channels, per line, from the decoder's handshake to their arrival
  logic [7:0] owed[8];
  logic [7:0] owed_any;
  always_comb begin
    for (int k = 0; k < 8; k++) owed_any[k] = owed[k] != 8'd0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 8; k++) owed[k] <= 8'd0;
    end else begin
      for (int k = 0; k < 8; k++) begin
        if (xb_xrq_valid && ad_xrq_ready && !ad_xrq_drop && int'(xb_xrq_line) == k) begin
          owed[k] <= 8'hff;
        end else begin
          for (int ch = 0; ch < 2; ch++) begin
            if (rp_xw_valid[ch] && int'(rp_xw_line[ch*3+:3]) == k) begin
              owed[k][rp_xw_word[ch*3+:3]] <= 1'b0;
            end
          end
        end
      end
    end
  end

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

bind els_xip els_xip_chk u_chk (.*);
