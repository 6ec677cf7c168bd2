// Formal harness of the power manager with its four CS engines, a free SoC request and modelled channels.
// The progress task takes the safety properties, proven by the prove task, as assumptions.
`ifdef PWR_PROGRESS
`define PWR_SAFE(expr) assume (expr)
`else
`define PWR_SAFE(expr) assert (expr)
`endif

module els_pwr_formal (
    clk,
    rst_n,
    pwr_req,
    rg_pwr_mode,
    rg_cs_en,
    rg_cs_wake_time,
    sp_idle,
    xp_idle,
    ch_idle,
    tr_busy,
    rg_hold,
    pm_op_ready,
    pm_op_done,
    dt_applied,
    tr_vf_done,
    tr_vf_fail,
    tr_vf_bad,
    cm_wake_req,
    cm_wake_verify,
    rg_mt_valid,
    ch_mt_ready,
    rg_mt_kind,
    rg_mt_cs,
    ch_mt_done
);

  `include "els_defs.vh"

  // Wake times are at most WAKE_MAX cycles. In the progress task an op is
  // also refused at most TAKE_MAX cycles and ends at most RUN_MAX cycles
  // after its take, a verify ends within VF_MAX cycles, a tracker reports
  // the whole offset applied within APPLY_MAX cycles of the apply pulse, and
  // the ports drain within DRAIN_MAX cycles of the close. An entry may first wait for a
  // commit wake or an MNT wake that was under way at the request.
`ifdef PWR_PROGRESS
  localparam integer WAKE_MAX = 1;
`else
  localparam integer WAKE_MAX = 3;
`endif
  localparam integer TAKE_MAX = 1;
  localparam integer RUN_MAX = 1;
  localparam integer VF_MAX = 1;
  localparam integer DRAIN_MAX = 1;
  localparam integer APPLY_MAX = 2;
  localparam integer OP_MAX = TAKE_MAX + RUN_MAX + 1;
  localparam integer VF_STEP = VF_MAX + APPLY_MAX + 2;
  localparam integer QUIET_MAX = 2 * OP_MAX + WAKE_MAX + 2 * VF_STEP + 3;
  localparam integer ENTRY_MAX = QUIET_MAX + 2 * OP_MAX + 7;
  localparam integer EXIT_MAX = 2 * OP_MAX + WAKE_MAX + 2 * VF_STEP + 6;
  localparam integer CNT_W = 6;

  input logic clk;
  input logic rst_n;
  input logic pwr_req;
  input logic [NUM_CS-1:0] rg_pwr_mode;
  input logic [NUM_CS-1:0] rg_cs_en;
  input logic [NUM_CS*WAKE_TIME_W-1:0] rg_cs_wake_time;
  input logic sp_idle;
  input logic xp_idle;
  input logic [NUM_CH-1:0] ch_idle;
  input logic [NUM_CS-1:0] tr_busy;
  input logic [NUM_CH-1:0] rg_hold;
  input logic [NUM_CH-1:0] pm_op_ready;
  input logic [NUM_CH-1:0] pm_op_done;
  input logic [NUM_CS-1:0] dt_applied;
  input logic [NUM_CS-1:0] tr_vf_done;
  input logic [NUM_CS-1:0] tr_vf_fail;
  input logic [NUM_CS-1:0] tr_vf_bad;
  input logic [NUM_CS-1:0] cm_wake_req;
  input logic [NUM_CS-1:0] cm_wake_verify;
  input logic [NUM_CH-1:0] rg_mt_valid;
  input logic [NUM_CH-1:0] ch_mt_ready;
  input logic [NUM_CH*OP_KIND_W-1:0] rg_mt_kind;
  input logic [NUM_CH-1:0] rg_mt_cs;
  input logic [NUM_CH-1:0] ch_mt_done;

  // DESIGN
  logic pwr_ack;
  logic pm_close;
  logic [NUM_CH-1:0] pm_hold;
  logic [NUM_CS-1:0] pm_block;
  logic pm_xip_flush;
  logic [NUM_CH-1:0] pm_op_valid;
  logic [NUM_CH*OP_KIND_W-1:0] pm_op_kind;
  logic [NUM_CH-1:0] pm_op_cs;
  logic [NUM_CH*TMPL_IDX_W-1:0] pm_op_tmpl;
  logic [NUM_CS-1:0] pm_apply;
  logic [NUM_CS-1:0] pm_vf_req;
  logic [NUM_CS-1:0] pm_wake_done;
  logic [NUM_CS*PWR_STATE_W-1:0] pm_state;
  logic [NUM_CS-1:0] pm_retrained;
  logic [NUM_CS-1:0] pm_vf_fail_evt;
  logic [NUM_CS-1:0] pm_wake_err_evt;

  els_pwr u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pwr_req        (pwr_req),
      .pwr_ack        (pwr_ack),
      .rg_pwr_mode    (rg_pwr_mode),
      .rg_cs_en       (rg_cs_en),
      .rg_cs_wake_time(rg_cs_wake_time),
      .sp_idle        (sp_idle),
      .xp_idle        (xp_idle),
      .ch_idle        (ch_idle),
      .tr_busy        (tr_busy),
      .rg_hold        (rg_hold),
      .pm_close       (pm_close),
      .pm_hold        (pm_hold),
      .pm_block       (pm_block),
      .pm_xip_flush   (pm_xip_flush),
      .pm_op_valid    (pm_op_valid),
      .pm_op_ready    (pm_op_ready),
      .pm_op_kind     (pm_op_kind),
      .pm_op_cs       (pm_op_cs),
      .pm_op_tmpl     (pm_op_tmpl),
      .pm_op_done     (pm_op_done),
      .pm_apply       (pm_apply),
      .pm_vf_req      (pm_vf_req),
      .dt_applied     (dt_applied),
      .tr_vf_done     (tr_vf_done),
      .tr_vf_fail     (tr_vf_fail),
      .tr_vf_bad      (tr_vf_bad),
      .cm_wake_req    (cm_wake_req),
      .cm_wake_verify (cm_wake_verify),
      .pm_wake_done   (pm_wake_done),
      .rg_mt_valid    (rg_mt_valid),
      .ch_mt_ready    (ch_mt_ready),
      .rg_mt_kind     (rg_mt_kind),
      .rg_mt_cs       (rg_mt_cs),
      .ch_mt_done     (ch_mt_done),
      .pm_state       (pm_state),
      .pm_retrained   (pm_retrained),
      .pm_vf_fail_evt (pm_vf_fail_evt),
      .pm_wake_err_evt(pm_wake_err_evt)
  );

  // RESET IN THE FIRST CYCLE ONLY
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (rst_n == !init_q);
  wire run = !init_q;

  // CONFIGURATION
  // A commit applies only outside the sleep cycle.
  logic [NUM_CS-1:0] en_q;
  logic [NUM_CS-1:0] mode_q;
  logic [NUM_CS*WAKE_TIME_W-1:0] time_q;
  logic ack_q;
  logic close_q;
  always_ff @(posedge clk) begin
    en_q <= rg_cs_en;
    mode_q <= rg_pwr_mode;
    time_q <= rg_cs_wake_time;
    ack_q <= pwr_ack;
    close_q <= pm_close;
  end

  for (genvar cs = 0; cs < NUM_CS; cs++) begin : g_cfg
    always_comb begin
      assume (rg_cs_wake_time[cs*WAKE_TIME_W+:WAKE_TIME_W] <= WAKE_TIME_W'(WAKE_MAX));
    end
  end

  always_comb begin
    if (run && (close_q || ack_q)) begin
      assume (rg_cs_en == en_q);
      assume (rg_pwr_mode == mode_q);
      assume (rg_cs_wake_time == time_q);
    end
  end

  // CHANNEL OP PORTS
  // Each channel takes one op at a time and ends it once, at the earliest in
  // the cycle it is taken.
  logic [NUM_CH-1:0] op_flight_q;
  logic [NUM_CH-1:0] op_cs_q;
  logic [NUM_CH-1:0] op_wake_q;
  logic [CNT_W-1:0] op_refuse_q[NUM_CH];
  logic [CNT_W-1:0] op_run_q[NUM_CH];
  wire [NUM_CH-1:0] op_take = pm_op_valid & pm_op_ready;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_op
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        op_flight_q[ch] <= 1'b0;
        op_cs_q[ch] <= 1'b0;
        op_wake_q[ch] <= 1'b0;
        op_refuse_q[ch] <= '0;
        op_run_q[ch] <= '0;
      end else begin
        if (op_take[ch]) begin
          op_cs_q[ch]   <= pm_op_cs[ch];
          op_wake_q[ch] <= pm_op_kind[ch*OP_KIND_W+:OP_KIND_W] == OP_WAKE;
        end
        op_flight_q[ch] <= (op_flight_q[ch] || op_take[ch]) && !pm_op_done[ch];
        op_refuse_q[ch] <= (pm_op_valid[ch] && !pm_op_ready[ch]) ? op_refuse_q[ch] + 1'b1 : '0;
        op_run_q[ch] <= (op_flight_q[ch] && !pm_op_done[ch]) ? op_run_q[ch] + 1'b1 : '0;
      end
    end

    always_comb begin
      assume (!pm_op_ready[ch] || pm_op_valid[ch]);
      assume (!pm_op_done[ch] || op_flight_q[ch] || op_take[ch]);
    end
  end

  // MNT OPS
  // Firmware sends MNT only to a disabled CS, the arbiter never grants one to
  // a blocked CS, and each channel runs one at a time.
  logic [NUM_CH-1:0] mt_flight_q;
  wire  [NUM_CH-1:0] mt_take = rg_mt_valid & ch_mt_ready;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mt_flight_q <= '0;
    else mt_flight_q <= (mt_flight_q | mt_take) & ~ch_mt_done;
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_mt
    wire [CS_IDX_W-1:0] cs = {1'(ch), rg_mt_cs[ch]};
    always_comb begin
      assume (!rg_mt_valid[ch] || !rg_cs_en[cs]);
      assume (!ch_mt_ready[ch] || (rg_mt_valid[ch] && !pm_block[cs] && !mt_flight_q[ch]));
      assume (!ch_mt_done[ch] || mt_flight_q[ch]);
    end
  end

  // VERIFY AND COMMIT
  // A verify answers only its own request. A commit starts a wake request
  // only outside the sleep cycle, for one CS at a time, and holds it with its
  // verify flag until the answer.
  logic [NUM_CS-1:0] cm_req_q;
  logic [NUM_CS-1:0] cm_verify_q;
  logic [NUM_CS-1:0] cm_done_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_req_q <= '0;
      cm_verify_q <= '0;
      cm_done_q <= '0;
    end else begin
      cm_req_q <= cm_wake_req;
      cm_verify_q <= cm_wake_verify;
      cm_done_q <= pm_wake_done;
    end
  end

  always_comb begin
    assume ((tr_vf_done & ~pm_vf_req) == '0);
    assume ((cm_wake_req & (cm_wake_req - 1'b1)) == '0);
    assume ((cm_wake_req & ~cm_req_q) == '0 || (!pm_close && !pwr_ack && cm_req_q == '0));
    assume ((cm_req_q & ~cm_done_q & ~cm_wake_req) == '0);
    assume ((cm_wake_req & cm_done_q) == '0);
    assume (((cm_wake_verify ^ cm_verify_q) & cm_wake_req & cm_req_q) == '0);
  end

  // HANDSHAKE
  // Taken on the request after its synchronizer. The acknowledge rises only
  // after a request and falls only after the request was seen low with the
  // acknowledge up. A request that returns while the acknowledge is still up
  // after a release counts for the next entry, and an entry once started
  // always reaches the acknowledge.
  wire  req_s = u_dut.pm_req_s;
  logic req_seen_q;
  logic released_q;
  logic acked_q;
  logic seen_prev_q;
  logic released_prev_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_seen_q <= 1'b0;
      released_q <= 1'b0;
      acked_q <= 1'b0;
      seen_prev_q <= 1'b0;
      released_prev_q <= 1'b0;
    end else begin
      if (pwr_ack && !ack_q) req_seen_q <= 1'b0;
      else if (req_s && (!pwr_ack || released_q)) req_seen_q <= 1'b1;
      if (pwr_ack && !req_s) released_q <= 1'b1;
      else if (!pwr_ack) released_q <= 1'b0;
      if (!pm_close) acked_q <= 1'b0;
      else if (pwr_ack) acked_q <= 1'b1;
      seen_prev_q <= req_seen_q;
      released_prev_q <= released_q;
    end
  end

  wire ack_rise = pwr_ack && !ack_q;
  wire ack_fall = !pwr_ack && ack_q;
  wire close_rise = pm_close && !close_q;
  wire close_fall = !pm_close && close_q;

  always_comb begin
    if (run) begin
      `PWR_SAFE(!ack_rise || seen_prev_q);
      `PWR_SAFE(!ack_fall || released_prev_q);
      `PWR_SAFE(!close_rise || req_seen_q);
      `PWR_SAFE(!close_fall || acked_q);
      `PWR_SAFE(!pwr_ack || pm_close);
    end
  end

  // PER CS
  // From the start of its entry to the end of its wake time a CS stays
  // blocked, and every op of the manager goes to a blocked CS. A disabled CS
  // can still be in the wake time of an MNT pulse when the acknowledge falls,
  // because MNT runs outside the handshake.
  logic [NUM_CS-1:0] cycle_q;
  logic [WAKE_TIME_W-1:0] left_q[NUM_CS];
  for (genvar cs = 0; cs < NUM_CS; cs++) begin : g_cs
    localparam integer CH = cs / CS_PER_CH;
    wire [PWR_STATE_W-1:0] state = pm_state[cs*PWR_STATE_W+:PWR_STATE_W];
    wire here = 1'(cs % CS_PER_CH);
    wire wake_run = op_flight_q[CH] && op_wake_q[CH] && op_cs_q[CH] == here;
    wire wake_take = op_take[CH] && pm_op_kind[CH*OP_KIND_W+:OP_KIND_W] == OP_WAKE &&
        pm_op_cs[CH] == here;
    wire wake_end = pm_op_done[CH] && (wake_run || wake_take);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cycle_q[cs] <= 1'b0;
        left_q[cs]  <= '0;
      end else begin
        if (u_dut.pm_go_sleep[cs]) cycle_q[cs] <= 1'b1;
        else if (cycle_q[cs] && wake_end) begin
          cycle_q[cs] <= 1'b0;
          left_q[cs]  <= rg_cs_wake_time[cs*WAKE_TIME_W+:WAKE_TIME_W];
        end else if (left_q[cs] != '0) left_q[cs] <= left_q[cs] - 1'b1;
      end
    end

    always_comb begin
      if (run) begin
        `PWR_SAFE(!cycle_q[cs] || pm_block[cs]);
        `PWR_SAFE(left_q[cs] == '0 || pm_block[cs]);
        `PWR_SAFE(!ack_rise || (state != PS_ENTER && (!rg_cs_en[cs] || state == PS_ASLEEP)));
        `PWR_SAFE(!ack_fall || state != PS_ENTER);
        `PWR_SAFE(!ack_fall || !rg_cs_en[cs] || (state != PS_WAKING && !pm_block[cs]));
        `PWR_SAFE(!u_dut.pm_go_sleep[cs] || (rg_cs_en[cs] && state == PS_AWAKE));
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_port
    wire [CS_IDX_W-1:0] cs = {1'(ch), pm_op_cs[ch]};
    always_comb begin
      if (run) begin
        `PWR_SAFE(!pm_op_valid[ch] || pm_block[cs]);
        `PWR_SAFE(!pm_op_valid[ch] || !op_flight_q[ch]);
        `PWR_SAFE(!pm_vf_req[2*ch] || !pm_vf_req[2*ch+1]);
      end
    end
  end

  // PROMPT STEPS
  // Whenever the manager waits on nothing outside it, it moves on in the next cycle.
  localparam [2:0] PhaseRun = 3'd0;
  localparam [2:0] PhaseDrain = 3'd1;
  localparam [2:0] PhaseEnter = 3'd2;
  localparam [2:0] PhaseSleep = 3'd3;
  localparam [2:0] PhaseExit = 3'd4;
  wire [2:0] phase = u_dut.pm_phase_q;
  wire [NUM_CS-1:0] quiet = u_dut.pm_quiet;
  wire [NUM_CS-1:0] cs_req = u_dut.pm_cs_op_req;
  wire [NUM_CS-1:0] vf_want = u_dut.pm_vf_want;
  logic go_drain_q;
  logic go_enter_q;
  logic go_ack_q;
  logic go_exit_q;
  logic go_fall_q;
  logic [NUM_CH-1:0] go_op_q;
  logic [NUM_CH-1:0] go_vf_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_drain_q <= 1'b0;
      go_enter_q <= 1'b0;
      go_ack_q <= 1'b0;
      go_exit_q <= 1'b0;
      go_fall_q <= 1'b0;
      go_op_q <= '0;
      go_vf_q <= '0;
    end else begin
      go_drain_q <= phase == PhaseRun && req_s;
      go_enter_q <= phase == PhaseDrain && u_dut.pm_idle_seen_q && u_dut.pm_all_idle;
      go_ack_q   <= phase == PhaseEnter && u_dut.pm_entering == '0;
      go_exit_q  <= phase == PhaseSleep && !req_s;
      go_fall_q  <= phase == PhaseExit && &quiet;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        go_op_q[ch] <= |cs_req[2*ch+:CS_PER_CH] && !pm_op_valid[ch] && !op_flight_q[ch];
        go_vf_q[ch] <= |vf_want[2*ch+:CS_PER_CH] && !(|pm_vf_req[2*ch+:CS_PER_CH]);
      end
    end
  end

  always_comb begin
    if (run) begin
      `PWR_SAFE(!go_drain_q || (phase == PhaseDrain && pm_close));
      `PWR_SAFE(!go_enter_q || phase == PhaseEnter);
      `PWR_SAFE(!go_ack_q || pwr_ack);
      `PWR_SAFE(!go_exit_q || phase == PhaseExit);
      `PWR_SAFE(!go_fall_q || !pwr_ack);
      `PWR_SAFE((go_op_q & ~pm_op_valid & ~op_flight_q) == '0);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        `PWR_SAFE(!go_vf_q[ch] || |pm_vf_req[2*ch+:CS_PER_CH]);
      end
    end
  end

`ifdef PWR_PROGRESS
  // ENVIRONMENT BOUNDS
  logic [CNT_W-1:0] drain_q;
  logic [CNT_W-1:0] vf_q[NUM_CS];
  logic [CNT_W-1:0] mt_run_q[NUM_CH];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_q <= '0;
    else drain_q <= (pm_close && pm_hold == '0) ? drain_q + 1'b1 : '0;
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_mt_run
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) mt_run_q[ch] <= '0;
      else mt_run_q[ch] <= (mt_flight_q[ch] && !ch_mt_done[ch]) ? mt_run_q[ch] + 1'b1 : '0;
    end
    always_comb assume (mt_run_q[ch] < CNT_W'(RUN_MAX) || !mt_flight_q[ch] || ch_mt_done[ch]);
  end

  // Only channel 0 is in use, so its two CS go through the sleep cycle and
  // channel 1 keeps its CS disabled and asleep since reset.
  always_comb begin
    assume (rg_cs_en[3:2] == 2'b00 && cm_wake_req[3:2] == 2'b00 && !rg_mt_valid[1]);
  end

  always_comb begin
    if (drain_q >= CNT_W'(DRAIN_MAX)) begin
      assume (sp_idle && xp_idle && &ch_idle && tr_busy == '0 && rg_hold == '0);
    end
    assume (!pm_close || mt_take == '0);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      assume (op_refuse_q[ch] < CNT_W'(TAKE_MAX) || !pm_op_valid[ch] || pm_op_ready[ch]);
      assume (op_run_q[ch] < CNT_W'(RUN_MAX) || !op_flight_q[ch] || pm_op_done[ch]);
    end
  end

  for (genvar cs = 0; cs < NUM_CS; cs++) begin : g_vf
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) vf_q[cs] <= '0;
      else vf_q[cs] <= (pm_vf_req[cs] && !tr_vf_done[cs]) ? vf_q[cs] + 1'b1 : '0;
    end
    always_comb assume (vf_q[cs] < CNT_W'(VF_MAX) || !pm_vf_req[cs] || tr_vf_done[cs]);
  end

  logic [CNT_W-1:0] apply_q[NUM_CS];
  for (genvar cs = 0; cs < NUM_CS; cs++) begin : g_apply
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) apply_q[cs] <= '0;
      else if (pm_apply[cs]) apply_q[cs] <= 1;
      else apply_q[cs] <= (apply_q[cs] != '0 && !dt_applied[cs]) ? apply_q[cs] + 1'b1 : '0;
    end
    always_comb assume (apply_q[cs] <= CNT_W'(APPLY_MAX) || dt_applied[cs]);
  end

  // PROGRESS
  // A request is acknowledged within ENTRY_MAX cycles, and once the request
  // is seen low with the acknowledge up, the acknowledge falls within
  // EXIT_MAX cycles. A request that rises and falls again while the
  // acknowledge is still up from the last cycle starts no entry, so only a
  // request still high after the synchronizer is counted.
  logic [CNT_W-1:0] entry_q;
  logic [CNT_W-1:0] exit_q;
  logic leaving_q;
  wire leaving = pwr_ack && (leaving_q || !req_s);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      exit_q <= '0;
      leaving_q <= 1'b0;
    end else begin
      entry_q <= (!pwr_ack && (req_s || pm_close)) ? entry_q + 1'b1 : '0;
      exit_q <= leaving ? exit_q + 1'b1 : '0;
      leaving_q <= leaving;
    end
  end

  always_comb begin
    if (run) begin
      assert (entry_q <= CNT_W'(ENTRY_MAX));
      assert (exit_q <= CNT_W'(EXIT_MAX));
    end
  end
`endif

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (run) begin
      cover (ack_rise && !pwr_req);
      cover (ack_fall && pwr_req);
      cover (ack_rise && u_dut.pm_asleep[1:0] == 2'b11);
      cover (ack_fall && rg_cs_en == 4'b1111 && pm_retrained != '0);
      cover (u_dut.pm_mnt_wake != '0 && pm_close);
      cover (ack_fall && pm_block != '0);
      cover (pm_wake_done != '0 && cm_wake_verify != '0);
      cover (u_dut.g_cs[0].u_cs.cs_st_q == 4'd9 && u_dut.g_cs[0].u_cs.cs_timer_q == 24'd60 &&
             dt_applied[0]);
    end
  end

endmodule
