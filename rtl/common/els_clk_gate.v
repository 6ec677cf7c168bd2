// Clock gate wrapper; synthesis maps it to the library's integrated clock gate.
module els_clk_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

`ifdef ELS_ASAP7_CELLS
  // Synthesis for ASAP7 places the library's gate, which the flow keeps out
  // of automatic mapping
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  reg en_latch;

  // The latch is intended: it is the gate's own enable latch
  /* verilator lint_off LATCH */
  // Latch is transparent while clk is low, so the enable settles before the rising edge
  always @(*) begin
    if (!clk) begin
      en_latch = en | test_en;
    end
  end

  /* verilator lint_on LATCH */

  assign gclk = clk & en_latch;
`endif

endmodule
