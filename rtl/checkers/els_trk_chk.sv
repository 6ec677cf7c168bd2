// Assertions for the drift tracker's probe and reference handshakes.
module els_trk_chk (
    clk,
    rst_n,
    cfg_en,
    cfg_trk_en,
    cfg_trk_auto,
    cfg_trk_period,
    pm_block,
    pd_en,
    dt_pd_req,
    dt_pd_tag,
    pd_req_ready,
    ch_idle_slot,
    dt_op_valid,
    dt_op_ready,
    dt_op_cs,
    dt_op_strobe,
    dt_op_deskew,
    dt_res_valid,
    dt_deskew,
    dt_kref_ok,
    dt_valid,
    dt_tracked,
    dt_err,
    dt_retrain_req,
    dt_take,
    dt_probe_pick,
    dt_cs_starved,
    dt_cs_due,
    dt_cs_busy,
    dt_probe_free,
    dt_res_wait_q,
    dt_res_stale_q,
    dt_reload_cs,
    dt_op_use_q,
    dt_rd_valid_q,
    dt_rd_bad_q,
    dt_rd_sat_q
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [CS_PER_CH-1:0] cfg_en;
  input logic [CS_PER_CH-1:0] cfg_trk_en;
  input logic [CS_PER_CH-1:0] cfg_trk_auto;
  input logic [CS_PER_CH*TRK_PERIOD_W-1:0] cfg_trk_period;
  input logic [CS_PER_CH-1:0] pm_block;
  input logic pd_en;
  input logic dt_pd_req;
  input logic dt_pd_tag;
  input logic pd_req_ready;
  input logic ch_idle_slot;
  input logic dt_op_valid;
  input logic dt_op_ready;
  input logic dt_op_cs;
  input logic [STROBE_W-1:0] dt_op_strobe;
  input logic [DESKEW_BUS_W-1:0] dt_op_deskew;
  input logic dt_res_valid;
  input logic [CS_PER_CH*DESKEW_BUS_W-1:0] dt_deskew;
  input logic [CS_PER_CH*2-1:0] dt_kref_ok;
  input logic [CS_PER_CH-1:0] dt_valid;
  input logic [CS_PER_CH-1:0] dt_tracked;
  input logic [CS_PER_CH-1:0] dt_err;
  input logic [CS_PER_CH-1:0] dt_retrain_req;
  input logic dt_take;
  input logic dt_probe_pick;
  input logic [CS_PER_CH-1:0] dt_cs_starved;
  input logic [CS_PER_CH-1:0] dt_cs_due;
  input logic [CS_PER_CH-1:0] dt_cs_busy;
  input logic dt_probe_free;
  input logic dt_res_wait_q;
  input logic dt_res_stale_q;
  input logic [CS_PER_CH-1:0] dt_reload_cs;
  input logic [DQ_BITS-1:0] dt_op_use_q;
  input logic dt_rd_valid_q;
  input logic dt_rd_bad_q;
  input logic dt_rd_sat_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [TRK_PERIOD_W-1:0] pick_period = cfg_trk_period[dt_probe_pick*TRK_PERIOD_W+:TRK_PERIOD_W];
  wire pick_tracking = cfg_en[dt_probe_pick] && dt_valid[dt_probe_pick] &&
      dt_tracked[dt_probe_pick] && cfg_trk_en[dt_probe_pick] && !pm_block[dt_probe_pick] &&
      pick_period != '0 && dt_kref_ok[dt_probe_pick*2+:2] == 2'b11;

  // PROBE OP
  // A request falls without ready only when the power manager blocks its CS or its tracking stops
  wire op_tracking = cfg_en[dt_op_cs] && dt_valid[dt_op_cs] && dt_tracked[dt_op_cs] &&
      cfg_trk_en[dt_op_cs] && cfg_trk_period[dt_op_cs*TRK_PERIOD_W+:TRK_PERIOD_W] != '0;
  wire op_keeps = !pm_block[dt_op_cs] && op_tracking;
  a_op_hold :
  assert property (dt_op_valid && !dt_op_ready && op_keeps |=> dt_op_valid && $stable(
      dt_op_cs
  ) && $stable(
      dt_op_strobe
  ) && $stable(
      dt_op_deskew
  ));
  a_op_withdraw :
  assert property (dt_op_valid && !dt_op_ready && !op_keeps |=> !dt_op_valid);
  a_one_probe :
  assert property (dt_op_valid |-> !dt_res_wait_q);
  a_result_expected :
  assert property (dt_res_valid |-> dt_res_wait_q);
  a_probe_slot :
  assert property (dt_take |-> ch_idle_slot || dt_cs_starved[dt_probe_pick]);
  a_probe_tracking :
  assert property (dt_take |-> pick_tracking);
  // A starved due probe goes to the arbiter in the first cycle the probe path
  // is free and its CS has no reading in work. The arbiter's wait for the
  // allowance and the burst boundary follows, outside this unit.
  a_starved_offered :
  assert property (dt_probe_free && (dt_cs_due & dt_cs_starved & ~dt_cs_busy) != '0 |-> dt_take);
  a_stale_at_take :
  assert property (dt_take && dt_reload_cs[dt_probe_pick] |=> dt_res_stale_q);

  // LADDER
  // DQ i of a probe reads at D_i + RUNG_HALF - i, or at D_i where that leaves the deskew range
  function automatic logic [DESKEW_BUS_W+DQ_BITS-1:0] ladder(logic [DESKEW_BUS_W-1:0] live);
    logic [DESKEW_BUS_W-1:0] codes = live;
    logic [DQ_BITS-1:0] use_bits = '0;
    for (int i = 0; i < DQ_BITS; i++) begin
      int rung = int'(live[i*DESKEW_W+:DESKEW_W]) + RUNG_HALF - i;
      if (rung >= 0 && rung < (1 << DESKEW_W)) begin
        codes[i*DESKEW_W+:DESKEW_W] = DESKEW_W'(rung);
        use_bits[i] = 1'b1;
      end
    end
    return {use_bits, codes};
  endfunction

  wire [DESKEW_BUS_W-1:0] pick_deskew = dt_deskew[dt_probe_pick*DESKEW_BUS_W+:DESKEW_BUS_W];
  a_op_ladder :
  assert property (dt_take |=> {dt_op_use_q, dt_op_deskew} == ladder($past(pick_deskew)));
  a_one_reading_per_result :
  assert property (dt_rd_valid_q |-> $past(dt_res_valid));
  a_bad_not_saturated :
  assert property (dt_rd_valid_q && dt_rd_bad_q |-> !dt_rd_sat_q);

  // REFERENCE REQUEST
  a_req_enabled :
  assert property (dt_pd_req |-> pd_en);
  a_req_hold :
  assert property (dt_pd_req && !pd_req_ready ##1 pd_en |-> dt_pd_req && $stable(dt_pd_tag));

  // ERROR EVENTS
  a_err_pulse :
  assert property ((dt_err & $past(dt_err)) == '0);

  // RETRAIN REQUESTS
  // Each error pulse sets ERR.TRK_ERR. A request may only follow a pulse
  // raised with AUTO_RETRAIN set, and the counts of such pulses and of
  // requests must stay equal.
  logic [  CS_PER_CH-1:0] auto_seen_q;
  logic [CS_PER_CH*3-1:0] err_auto_count_q;
  logic [CS_PER_CH*3-1:0] retrain_count_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      auto_seen_q <= '0;
      err_auto_count_q <= '0;
      retrain_count_q <= '0;
    end else begin
      auto_seen_q <= cfg_trk_auto;
      for (int c = 0; c < CS_PER_CH; c++) begin
        if (dt_err[c] && auto_seen_q[c])
          err_auto_count_q[c*3+:3] <= err_auto_count_q[c*3+:3] + 3'd1;
        if (dt_retrain_req[c]) retrain_count_q[c*3+:3] <= retrain_count_q[c*3+:3] + 3'd1;
      end
    end
  end

  for (genvar c = 0; c < CS_PER_CH; c++) begin : g_retrain
    a_retrain_after_err :
    assert property (dt_retrain_req[c] |-> dt_err[c] && auto_seen_q[c]);
    a_retrain_per_err :
    assert property (err_auto_count_q[c*3+:3] == retrain_count_q[c*3+:3]);
  end

  // COVERAGE
  c_starved_take :
  cover property (dt_take && !ch_idle_slot);
  c_op_waits :
  cover property (dt_op_valid && !dt_op_ready);
  c_op_withdrawn :
  cover property (dt_op_valid && !dt_op_ready && pm_block[dt_op_cs]);
  c_op_untracked :
  cover property (dt_op_valid && !dt_op_ready && !op_tracking);
  c_rung_left_out :
  cover property (dt_op_valid && dt_op_ready && dt_op_use_q != '1);
  c_saturated_reading :
  cover property (dt_rd_valid_q && dt_rd_sat_q);
  c_bad_probe :
  cover property (dt_rd_valid_q && dt_rd_bad_q);

endmodule

bind els_trk els_trk_chk u_chk (.*);
