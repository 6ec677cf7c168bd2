// Measurement side of the training engine: the sweeps and the short verify with their pattern reads.
module els_train_meas (
    clk,
    rst_n,
    sw_start,
    vf_start,
    rd_train,
    rd_verify,
    vf_strobe,
    vf_deskew,
    vf_early_fx,
    vf_late_fx,
    vf_kref_e,
    vf_kref_l,
    vf_probe_early,
    vf_probe_late,
    tr_op_valid,
    tr_op_ready,
    tr_op_short,
    tr_op_strobe,
    tr_op_deskew,
    tr_cmp_shift,
    tr_res_valid,
    tr_res_fail,
    tr_res_pass,
    tr_res_timeout,
    tr_res_bad,
    sq_pat_start,
    phy_ck_en,
    phy_rx_valid,
    tr_rxdly_we,
    tr_rxdly,
    sw_step1,
    sw_ck_done,
    sw_done,
    sw_ok,
    sw_reason,
    sw_strobe,
    sw_deskew,
    sw_early,
    sw_late,
    sw_com_early,
    sw_com_late,
    sw_taps_ck,
    vf_done,
    vf_pass,
    vf_shift,
    vf_move
);

  `include "els_defs.vh"

  input wire clk;
  input wire rst_n;

  // JOB
  input wire sw_start;
  input wire vf_start;
  input wire rd_train;  // a full training runs
  input wire rd_verify;  // a short verify runs
  input wire [STROBE_W-1:0] vf_strobe;  // live codes of the CS
  input wire [DESKEW_BUS_W-1:0] vf_deskew;
  input wire [EDGE_FX_W-1:0] vf_early_fx;
  input wire [EDGE_FX_W-1:0] vf_late_fx;
  input wire [EDGE_FX_W-1:0] vf_kref_e;
  input wire [EDGE_FX_W-1:0] vf_kref_l;
  input wire [STROBE_W-1:0] vf_probe_early;
  input wire [STROBE_W-1:0] vf_probe_late;

  // PATTERN READS
  output wire tr_op_valid;
  input wire tr_op_ready;
  output wire tr_op_short;
  output wire [STROBE_W-1:0] tr_op_strobe;
  output wire [DESKEW_BUS_W-1:0] tr_op_deskew;
  output wire [CMP_SHIFT_W-1:0] tr_cmp_shift;
  input wire tr_res_valid;
  input wire [DQ_BITS-1:0] tr_res_fail;
  input wire [DQ_BITS*PASS_CNT_W-1:0] tr_res_pass;
  input wire tr_res_timeout;
  input wire tr_res_bad;

  // ROUND TRIP
  input wire sq_pat_start;
  input wire phy_ck_en;
  input wire phy_rx_valid;
  output wire tr_rxdly_we;
  output wire [RXDLY_W-1:0] tr_rxdly;

  // SWEEP RESULTS
  output wire sw_step1;  // reads run at clk/2
  output wire sw_ck_done;
  output wire sw_done;
  output wire sw_ok;
  output wire [REASON_W-1:0] sw_reason;
  output wire [STROBE_W-1:0] sw_strobe;
  output wire [DESKEW_BUS_W-1:0] sw_deskew;
  output wire [EYE_W-1:0] sw_early;
  output wire [EYE_W-1:0] sw_late;
  output wire [EYE_W-1:0] sw_com_early;
  output wire [EYE_W-1:0] sw_com_late;
  output wire [TAPS_CK_W-1:0] sw_taps_ck;

  // VERIFY RESULTS
  output wire vf_done;
  output wire vf_pass;
  output wire vf_shift;  // shift load of one round
  output wire [EDGE_FX_W-1:0] vf_move;  // d of the round, signed

  wire sw_rd_req;
  wire rd_sw_done;
  wire [STROBE_W-1:0] sw_rd_strobe;
  wire [DESKEW_BUS_W-1:0] sw_rd_deskew;
  wire [CMP_SHIFT_W-1:0] sw_rd_shift;
  wire vf_rd_req;
  wire rd_vf_done;
  wire [STROBE_W-1:0] vf_rd_strobe;
  wire [DESKEW_BUS_W-1:0] vf_rd_deskew;

  els_train_sweep u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .sw_start      (sw_start),
      .sw_step1      (sw_step1),
      .sw_ck_done    (sw_ck_done),
      .sw_rd_req     (sw_rd_req),
      .sw_rd_strobe  (sw_rd_strobe),
      .sw_rd_deskew  (sw_rd_deskew),
      .sw_rd_shift   (sw_rd_shift),
      .sw_rd_done    (rd_sw_done),
      .tr_res_fail   (tr_res_fail),
      .tr_res_timeout(tr_res_timeout),
      .sw_done       (sw_done),
      .sw_ok         (sw_ok),
      .sw_reason     (sw_reason),
      .sw_strobe     (sw_strobe),
      .sw_deskew     (sw_deskew),
      .sw_early      (sw_early),
      .sw_late       (sw_late),
      .sw_com_early  (sw_com_early),
      .sw_com_late   (sw_com_late),
      .sw_taps_ck    (sw_taps_ck)
  );

  els_train_verify u_verify (
      .clk           (clk),
      .rst_n         (rst_n),
      .vf_start      (vf_start),
      .vf_strobe     (vf_strobe),
      .vf_deskew     (vf_deskew),
      .vf_early_fx   (vf_early_fx),
      .vf_late_fx    (vf_late_fx),
      .vf_kref_e     (vf_kref_e),
      .vf_kref_l     (vf_kref_l),
      .vf_probe_early(vf_probe_early),
      .vf_probe_late (vf_probe_late),
      .vf_rd_req     (vf_rd_req),
      .vf_rd_strobe  (vf_rd_strobe),
      .vf_rd_deskew  (vf_rd_deskew),
      .vf_rd_done    (rd_vf_done),
      .tr_res_fail   (tr_res_fail),
      .tr_res_pass   (tr_res_pass),
      .tr_res_bad    (tr_res_bad),
      .vf_shift      (vf_shift),
      .vf_move       (vf_move),
      .vf_done       (vf_done),
      .vf_pass       (vf_pass)
  );

  els_train_read u_read (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_train    (rd_train),
      .rd_verify   (rd_verify),
      .sw_rd_req   (sw_rd_req),
      .sw_rd_strobe(sw_rd_strobe),
      .sw_rd_deskew(sw_rd_deskew),
      .sw_rd_shift (sw_rd_shift),
      .vf_rd_req   (vf_rd_req),
      .vf_rd_strobe(vf_rd_strobe),
      .vf_rd_deskew(vf_rd_deskew),
      .tr_op_valid (tr_op_valid),
      .tr_op_ready (tr_op_ready),
      .tr_op_short (tr_op_short),
      .tr_op_strobe(tr_op_strobe),
      .tr_op_deskew(tr_op_deskew),
      .tr_cmp_shift(tr_cmp_shift),
      .tr_res_valid(tr_res_valid),
      .rd_sw_done  (rd_sw_done),
      .rd_vf_done  (rd_vf_done),
      .rd_rt_clear (sw_start),
      .rd_rt_take  (sw_ck_done),
      .sq_pat_start(sq_pat_start),
      .phy_ck_en   (phy_ck_en),
      .phy_rx_valid(phy_rx_valid),
      .tr_rxdly_we (tr_rxdly_we),
      .tr_rxdly    (tr_rxdly)
  );

endmodule
