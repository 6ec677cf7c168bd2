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
    dt_valid,
    dt_tracked,
    dt_err,
    dt_retrain_req,
    dt_take,
    dt_probe_pick,
    dt_cs_starved,
    dt_res_wait_q,
    dt_res_stale_q,
    dt_reload_cs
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
  input logic [CS_PER_CH-1:0] dt_valid;
  input logic [CS_PER_CH-1:0] dt_tracked;
  input logic [CS_PER_CH-1:0] dt_err;
  input logic [CS_PER_CH-1:0] dt_retrain_req;
  input logic dt_take;
  input logic dt_probe_pick;
  input logic [CS_PER_CH-1:0] dt_cs_starved;
  input logic dt_res_wait_q;
  input logic dt_res_stale_q;
  input logic [CS_PER_CH-1:0] dt_reload_cs;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [TRK_PERIOD_W-1:0] pick_period = cfg_trk_period[dt_probe_pick*TRK_PERIOD_W+:TRK_PERIOD_W];
  wire pick_tracking = cfg_en[dt_probe_pick] && dt_valid[dt_probe_pick] &&
      dt_tracked[dt_probe_pick] && cfg_trk_en[dt_probe_pick] && !pm_block[dt_probe_pick] &&
      pick_period != '0;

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
  a_stale_at_take :
  assert property (dt_take && dt_reload_cs[dt_probe_pick] |=> dt_res_stale_q);

  // REFERENCE REQUEST
  a_req_enabled :
  assert property (dt_pd_req |-> pd_en);
  a_req_hold :
  assert property (dt_pd_req && !pd_req_ready ##1 pd_en |-> dt_pd_req && $stable(dt_pd_tag));

  // ERROR EVENTS
  a_err_pulse :
  assert property ((dt_err & $past(dt_err)) == '0);
  a_retrain_on_err :
  assert property (dt_retrain_req == (dt_err & $past(cfg_trk_auto)));

  // COVERAGE
  c_starved_take :
  cover property (dt_take && !ch_idle_slot);
  c_op_waits :
  cover property (dt_op_valid && !dt_op_ready);
  c_op_withdrawn :
  cover property (dt_op_valid && !dt_op_ready && pm_block[dt_op_cs]);
  c_op_untracked :
  cover property (dt_op_valid && !dt_op_ready && !op_tracking);

endmodule

bind els_trk els_trk_chk u_chk (.*);
