// Deskew ladder of a tracker probe, which spreads the eight DQs over rungs around the probe strobe.
module els_trk_ladder (
    lad_deskew,
    lad_probe_deskew,
    lad_use
);

  `include "els_defs.vh"

  input wire [DESKEW_BUS_W-1:0] lad_deskew;
  output reg [DESKEW_BUS_W-1:0] lad_probe_deskew;
  output reg [DQ_BITS-1:0] lad_use;

  localparam integer RUNG_CODE_W = DESKEW_W + 2;
  localparam [RUNG_CODE_W-1:0] RUNG_OFFSET = RUNG_HALF[RUNG_CODE_W-1:0];

  integer dq;
  reg [RUNG_CODE_W-1:0] lad_rung;

  // RUNG CODES
  always @(*) begin
    lad_probe_deskew = lad_deskew;
    lad_use = {DQ_BITS{1'b0}};
    for (dq = 0; dq < DQ_BITS; dq = dq + 1) begin
      lad_rung = {2'b00, lad_deskew[dq*DESKEW_W+:DESKEW_W]} + RUNG_OFFSET - dq[RUNG_CODE_W-1:0];
      if (lad_rung[RUNG_CODE_W-1:DESKEW_W] == 2'b00) begin
        lad_probe_deskew[dq*DESKEW_W+:DESKEW_W] = lad_rung[DESKEW_W-1:0];
        lad_use[dq] = 1'b1;
      end
    end
  end

endmodule
