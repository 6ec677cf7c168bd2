// Testbench wrapper: register block with its APB port renamed, a code store in place of the trackers and a table RAM in place of the predictor.
module tb_regs (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [ 13:0] s_apb_paddr,
    input  logic         s_apb_psel,
    input  logic         s_apb_penable,
    input  logic         s_apb_pwrite,
    input  logic [ 31:0] s_apb_pwdata,
    input  logic [  3:0] s_apb_pstrb,
    input  logic [  2:0] s_apb_pprot,
    output logic [ 31:0] s_apb_prdata,
    output logic         s_apb_pready,
    output logic         s_apb_pslverr,
    output logic         irq,
    output logic [ 79:0] rg_cs_base,
    output logic [ 15:0] rg_cs_size_lg,
    output logic [  3:0] rg_cs_en,
    output logic [  3:0] rg_cs_var_lat,
    output logic [ 19:0] rg_cs_lat,
    output logic [  3:0] rg_cs_wrap_mode,
    output logic [ 11:0] rg_cs_wrap_lg,
    output logic [  3:0] rg_cs_ck_div,
    output logic [ 15:0] rg_cs_page_lg,
    output logic [ 47:0] rg_cs_cs_max,
    output logic [ 15:0] rg_cs_hmin,
    output logic [ 31:0] rg_cs_timeout,
    output logic [ 63:0] rg_cs_wake_pulse,
    output logic [ 95:0] rg_cs_wake_time,
    output logic [  9:0] rg_ch_rxdly,
    output logic [  1:0] rg_pf_depth,
    output logic [  7:0] rg_wr_age,
    output logic [  3:0] rg_wr_wmark,
    output logic [127:0] rg_pattern,
    output logic [  1:0] rg_hold,
    input  logic [  1:0] ch_idle,
    output logic         rg_xip_flush,
    output logic [  1:0] rg_mt_valid,
    input  logic [  1:0] ch_mt_ready,
    output logic [  5:0] rg_mt_kind,
    output logic [  1:0] rg_mt_cs,
    output logic [  7:0] rg_mt_tmpl,
    input  logic [  1:0] ch_mt_done,
    input  logic [  1:0] ch_timeout_evt,
    input  logic [  7:0] ch_tt_idx,
    output logic [255:0] rg_tt_entry,

    // tracker state: codes from the store below, the rest driven by the test
    output logic [ 31:0] dt_strobe,
    output logic [159:0] dt_deskew,
    output logic [  3:0] dt_valid,
    input  logic [  3:0] tb_move_we,      // a tracker move of the live strobe
    input  logic [  7:0] tb_move_strobe,
    input  logic [  3:0] dt_tracked,
    input  logic [ 31:0] dt_early,
    input  logic [ 31:0] dt_late,
    input  logic [ 63:0] dt_pending,
    input  logic [ 35:0] dt_drift,
    input  logic [127:0] dt_probes,
    input  logic [127:0] dt_fails,
    input  logic [127:0] dt_starved,
    input  logic [  3:0] dt_err,
    output logic [  3:0] rg_code_we,
    output logic [  7:0] rg_code_strobe,
    output logic [ 39:0] rg_code_deskew,
    output logic         rg_code_valid,
    output logic [ 63:0] rg_trk_period,
    output logic [ 63:0] rg_trk_starve,
    output logic [ 31:0] rg_trk_min_eye,
    output logic [  3:0] rg_trk_auto,
    output logic [  3:0] rg_trk_en,

    // training
    output logic [  3:0] rg_tr_start,
    input  logic [  3:0] tr_busy,
    input  logic [  1:0] tr_done,
    input  logic [  1:0] tr_fail,
    input  logic [  1:0] tr_cs,
    input  logic [  7:0] tr_reason,
    input  logic [  1:0] tr_verified,
    input  logic [  1:0] tr_retrained,
    input  logic [ 17:0] tr_taps_ck,
    input  logic [ 15:0] tr_early,
    input  logic [ 15:0] tr_late,
    input  logic [ 15:0] tr_centre,
    input  logic [  1:0] tr_rxdly_we,
    input  logic [  9:0] tr_rxdly,
    input  logic [  1:0] tr_ts_we,
    input  logic [  3:0] tr_ts_idx,
    input  logic [167:0] tr_ts_wdata,
    input  logic [  3:0] tr_ts_ridx,
    output logic [167:0] ts_rdata,
    output logic [  1:0] cm_sw_req,
    output logic [  1:0] cm_sw_cs,
    output logic [  1:0] cm_sw_old_ratio,
    output logic [  1:0] cm_sw_new_ratio,
    input  logic [  1:0] tr_sw_done,

    // power manager
    output logic [3:0] rg_pwr_mode,
    output logic [7:0] rg_pwr_hold,
    input  logic       pm_close,
    input  logic       pm_ack,
    input  logic [7:0] pm_state,
    input  logic [3:0] pm_retrained,
    input  logic [3:0] pm_vf_fail_evt,
    input  logic [3:0] pm_wake_err_evt,
    output logic [3:0] cm_wake_req,
    output logic [3:0] cm_wake_verify,
    input  logic [3:0] pm_wake_done,

    // predictor
    output logic        rg_pd_en,
    output logic        rg_pd_we,
    output logic        rg_pd_re,
    output logic [ 9:0] rg_pd_addr,
    output logic [31:0] rg_pd_wdata,
    input  logic        pd_valid,
    input  logic        pd_src,
    input  logic [ 9:0] pd_code,
    input  logic [15:0] pd_value
);

  // LIVE CODES, LOADED LIKE THE TRACKERS DO, A LOAD WINS OVER A MOVE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_strobe <= '0;
      dt_deskew <= {4{40'h84_2108_4210}};
      dt_valid  <= '0;
    end else begin
      for (int cs = 0; cs < 4; cs++) begin
        if (rg_code_we[cs]) begin
          dt_strobe[cs*8+:8] <= rg_code_strobe;
          dt_deskew[cs*40+:40] <= rg_code_deskew;
          dt_valid[cs] <= rg_code_valid;
        end else if (tb_move_we[cs]) begin
          dt_strobe[cs*8+:8] <= tb_move_strobe;
        end
      end
    end
  end

  // PREDICTOR TABLE RAM, DATA TWO CYCLES AFTER THE READ AND HELD
  logic [31:0] pd_table[1024];
  logic [31:0] pd_rd_stage;
  logic [31:0] pd_rdata;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_rd_stage <= '0;
      pd_rdata <= '0;
      for (int i = 0; i < 1024; i++) pd_table[i] <= '0;
    end else begin
      if (rg_pd_we) pd_table[rg_pd_addr] <= rg_pd_wdata;
      if (rg_pd_re) pd_rd_stage <= pd_table[rg_pd_addr];
      pd_rdata <= pd_rd_stage;
    end
  end

  els_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .paddr           (s_apb_paddr),
      .psel            (s_apb_psel),
      .penable         (s_apb_penable),
      .pwrite          (s_apb_pwrite),
      .pwdata          (s_apb_pwdata),
      .pstrb           (s_apb_pstrb),
      .pprot           (s_apb_pprot),
      .prdata          (s_apb_prdata),
      .pready          (s_apb_pready),
      .pslverr         (s_apb_pslverr),
      .irq             (irq),
      .rg_cs_base      (rg_cs_base),
      .rg_cs_size_lg   (rg_cs_size_lg),
      .rg_cs_en        (rg_cs_en),
      .rg_cs_var_lat   (rg_cs_var_lat),
      .rg_cs_lat       (rg_cs_lat),
      .rg_cs_wrap_mode (rg_cs_wrap_mode),
      .rg_cs_wrap_lg   (rg_cs_wrap_lg),
      .rg_cs_ck_div    (rg_cs_ck_div),
      .rg_cs_page_lg   (rg_cs_page_lg),
      .rg_cs_cs_max    (rg_cs_cs_max),
      .rg_cs_hmin      (rg_cs_hmin),
      .rg_cs_timeout   (rg_cs_timeout),
      .rg_cs_wake_pulse(rg_cs_wake_pulse),
      .rg_cs_wake_time (rg_cs_wake_time),
      .rg_ch_rxdly     (rg_ch_rxdly),
      .rg_pf_depth     (rg_pf_depth),
      .rg_wr_age       (rg_wr_age),
      .rg_wr_wmark     (rg_wr_wmark),
      .rg_pattern      (rg_pattern),
      .rg_hold         (rg_hold),
      .ch_idle         (ch_idle),
      .rg_xip_flush    (rg_xip_flush),
      .rg_mt_valid     (rg_mt_valid),
      .ch_mt_ready     (ch_mt_ready),
      .rg_mt_kind      (rg_mt_kind),
      .rg_mt_cs        (rg_mt_cs),
      .rg_mt_tmpl      (rg_mt_tmpl),
      .ch_mt_done      (ch_mt_done),
      .ch_timeout_evt  (ch_timeout_evt),
      .ch_tt_idx       (ch_tt_idx),
      .rg_tt_entry     (rg_tt_entry),
      .dt_strobe       (dt_strobe),
      .dt_deskew       (dt_deskew),
      .dt_valid        (dt_valid),
      .dt_tracked      (dt_tracked),
      .dt_early        (dt_early),
      .dt_late         (dt_late),
      .dt_pending      (dt_pending),
      .dt_drift        (dt_drift),
      .dt_probes       (dt_probes),
      .dt_fails        (dt_fails),
      .dt_starved      (dt_starved),
      .dt_err          (dt_err),
      .rg_code_we      (rg_code_we),
      .rg_code_strobe  (rg_code_strobe),
      .rg_code_deskew  (rg_code_deskew),
      .rg_code_valid   (rg_code_valid),
      .rg_trk_period   (rg_trk_period),
      .rg_trk_starve   (rg_trk_starve),
      .rg_trk_min_eye  (rg_trk_min_eye),
      .rg_trk_auto     (rg_trk_auto),
      .rg_trk_en       (rg_trk_en),
      .rg_tr_start     (rg_tr_start),
      .tr_busy         (tr_busy),
      .tr_done         (tr_done),
      .tr_fail         (tr_fail),
      .tr_cs           (tr_cs),
      .tr_reason       (tr_reason),
      .tr_verified     (tr_verified),
      .tr_retrained    (tr_retrained),
      .tr_taps_ck      (tr_taps_ck),
      .tr_early        (tr_early),
      .tr_late         (tr_late),
      .tr_centre       (tr_centre),
      .tr_rxdly_we     (tr_rxdly_we),
      .tr_rxdly        (tr_rxdly),
      .tr_ts_we        (tr_ts_we),
      .tr_ts_idx       (tr_ts_idx),
      .tr_ts_wdata     (tr_ts_wdata),
      .tr_ts_ridx      (tr_ts_ridx),
      .ts_rdata        (ts_rdata),
      .cm_sw_req       (cm_sw_req),
      .cm_sw_cs        (cm_sw_cs),
      .cm_sw_old_ratio (cm_sw_old_ratio),
      .cm_sw_new_ratio (cm_sw_new_ratio),
      .tr_sw_done      (tr_sw_done),
      .rg_pwr_mode     (rg_pwr_mode),
      .rg_pwr_hold     (rg_pwr_hold),
      .pm_close        (pm_close),
      .pm_ack          (pm_ack),
      .pm_state        (pm_state),
      .pm_retrained    (pm_retrained),
      .pm_vf_fail_evt  (pm_vf_fail_evt),
      .pm_wake_err_evt (pm_wake_err_evt),
      .cm_wake_req     (cm_wake_req),
      .cm_wake_verify  (cm_wake_verify),
      .pm_wake_done    (pm_wake_done),
      .rg_pd_en        (rg_pd_en),
      .rg_pd_we        (rg_pd_we),
      .rg_pd_re        (rg_pd_re),
      .rg_pd_addr      (rg_pd_addr),
      .rg_pd_wdata     (rg_pd_wdata),
      .pd_rdata        (pd_rdata),
      .pd_valid        (pd_valid),
      .pd_src          (pd_src),
      .pd_code         (pd_code),
      .pd_value        (pd_value)
  );

endmodule
