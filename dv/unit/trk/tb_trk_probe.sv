// Probe ladder and reading of the tracker, side by side for a combinational check.
module tb_trk_probe (
    input  wire [39:0] lad_deskew,
    output wire [39:0] lad_probe_deskew,
    output wire [ 7:0] lad_use,
    input  wire        rd_late,
    input  wire [ 7:0] rd_code,
    input  wire [31:0] rd_pass,
    input  wire [ 7:0] rd_use,
    output wire [12:0] rd_reading,
    output wire        rd_saturated
);

  els_trk_ladder u_ladder (
      .lad_deskew      (lad_deskew),
      .lad_probe_deskew(lad_probe_deskew),
      .lad_use         (lad_use)
  );

  els_trk_reading u_reading (
      .rd_late     (rd_late),
      .rd_code     (rd_code),
      .rd_pass     (rd_pass),
      .rd_use      (rd_use),
      .rd_reading  (rd_reading),
      .rd_saturated(rd_saturated)
  );

endmodule
