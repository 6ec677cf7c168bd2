// Reset release synchronizer: asserts asynchronously, releases on clk.
module els_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_sync
);

  // The released reset feeds asynchronous resets downstream by design
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_n_sync = sync_q[1];

endmodule
