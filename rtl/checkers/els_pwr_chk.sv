// Assertions on the power manager: handshake order, drain before entry, op port, wake time and verify.
// Assertions sample the asynchronous reset on the clock, which is intended here
/* verilator lint_off SYNCASYNCNET */
module els_pwr_chk (
    clk,
    rst_n,
    pwr_req,
    pwr_ack,
    rg_cs_en,
    rg_cs_wake_time,
    sp_idle,
    xp_idle,
    ch_idle,
    tr_busy,
    pm_close,
    pm_hold,
    pm_block,
    pm_op_valid,
    pm_op_ready,
    pm_op_kind,
    pm_op_cs,
    pm_op_tmpl,
    pm_op_done,
    pm_apply,
    pm_vf_req,
    dt_applied,
    tr_vf_done,
    cm_wake_req,
    cm_wake_verify,
    pm_wake_done,
    pm_state,
    pm_req_s,
    pm_phase_q,
    pm_all_idle,
    pm_idle_seen_q,
    pm_go_sleep,
    pm_mnt_wake,
    pm_vf_want,
    pm_quiet,
    pm_cs_op_req,
    pm_entering
);

  `include "els_defs.vh"

  localparam logic [2:0] PhaseRun = 3'd0;
  localparam logic [2:0] PhaseDrain = 3'd1;
  localparam logic [2:0] PhaseEnter = 3'd2;
  localparam logic [2:0] PhaseSleep = 3'd3;
  localparam logic [2:0] PhaseExit = 3'd4;

  // Bounds on the channel and the training engine, not on this unit. A pm op has the top
  // priority in the maintenance slot, so it waits for one burst at most, and a burst or
  // a wake pulse stays under the 12-bit CS# limit. A verify that retrains runs a full training.
  localparam int unsigned OP_WAIT_MAX = 8192;
  localparam int unsigned OP_RUN_MAX = 8192;
  localparam int unsigned VF_RUN_MAX = 262144;
  localparam int unsigned APPLY_WAIT_LIMIT = 64;  // cycles the verify waits for an offset
  localparam integer SINCE_W = WAKE_TIME_W + 1;

  input logic clk;
  input logic rst_n;
  input logic pwr_req;
  input logic pwr_ack;
  input logic [NUM_CS-1:0] rg_cs_en;
  input logic [NUM_CS*WAKE_TIME_W-1:0] rg_cs_wake_time;
  input logic sp_idle;
  input logic xp_idle;
  input logic [NUM_CH-1:0] ch_idle;
  input logic [NUM_CS-1:0] tr_busy;
  input logic pm_close;
  input logic [NUM_CH-1:0] pm_hold;
  input logic [NUM_CS-1:0] pm_block;
  input logic [NUM_CH-1:0] pm_op_valid;
  input logic [NUM_CH-1:0] pm_op_ready;
  input logic [NUM_CH*OP_KIND_W-1:0] pm_op_kind;
  input logic [NUM_CH-1:0] pm_op_cs;
  input logic [NUM_CH*TMPL_IDX_W-1:0] pm_op_tmpl;
  input logic [NUM_CH-1:0] pm_op_done;
  input logic [NUM_CS-1:0] pm_apply;
  input logic [NUM_CS-1:0] dt_applied;
  input logic [NUM_CS-1:0] pm_vf_req;
  input logic [NUM_CS-1:0] tr_vf_done;
  input logic [NUM_CS-1:0] cm_wake_req;
  input logic [NUM_CS-1:0] cm_wake_verify;
  input logic [NUM_CS-1:0] pm_wake_done;
  input logic [NUM_CS*PWR_STATE_W-1:0] pm_state;
  input logic pm_req_s;
  input logic [2:0] pm_phase_q;
  input logic pm_all_idle;
  input logic pm_idle_seen_q;
  input logic [NUM_CS-1:0] pm_go_sleep;
  input logic [NUM_CS-1:0] pm_mnt_wake;
  input logic [NUM_CS-1:0] pm_vf_want;
  input logic [NUM_CS-1:0] pm_quiet;
  input logic [NUM_CS-1:0] pm_cs_op_req;
  input logic [NUM_CS-1:0] pm_entering;

  function automatic logic [1:0] state_of(input logic [NUM_CS*PWR_STATE_W-1:0] states,
                                          input logic [CS_IDX_W-1:0] cs);
    return states[cs*PWR_STATE_W+:PWR_STATE_W];
  endfunction

  logic [NUM_CS-1:0] pm_awake_state;
  always_comb begin
    for (int cs = 0; cs < NUM_CS; cs++) begin
      pm_awake_state[cs] = pm_state[cs*PWR_STATE_W+:PWR_STATE_W] == PS_AWAKE;
    end
  end

  // HANDSHAKE
  // A request must arrive before pwr_ack rises and go away before it falls. A request that
  // returns while pwr_ack is still high after a release counts for the next entry, and an
  // entry once started always reaches pwr_ack.
  logic ack_q;
  logic req_seen_q;
  logic released_q;
  logic acked_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
      req_seen_q <= 1'b0;
      released_q <= 1'b0;
      acked_q <= 1'b0;
    end else begin
      ack_q <= pwr_ack;
      if (pwr_ack && !ack_q) req_seen_q <= 1'b0;
      else if (pm_req_s && (!pwr_ack || released_q)) req_seen_q <= 1'b1;
      if (pwr_ack && !pm_req_s) released_q <= 1'b1;
      else if (!pwr_ack) released_q <= 1'b0;
      if (!pm_close) acked_q <= 1'b0;
      else if (pwr_ack) acked_q <= 1'b1;
    end
  end

  a_close_requested :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(pm_close) |-> req_seen_q);

  a_entry_completes :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(pm_close) |-> acked_q);

  a_ack_closed :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_ack |-> pm_close);

  a_hold_closed :
  assert property (@(posedge clk) disable iff (!rst_n) |pm_hold |-> pm_close);

  a_ack_rise_requested :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(pwr_ack) |-> $past(req_seen_q));

  a_ack_fall_released :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(pwr_ack) |-> $past(released_q));

  a_exit_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm_phase_q == PhaseSleep && !pm_req_s |=> pm_phase_q == PhaseExit);

  a_ack_fall_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm_phase_q == PhaseExit && &pm_quiet |=> !pwr_ack);

  a_drain_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm_phase_q == PhaseRun && pm_req_s |=> pm_phase_q == PhaseDrain && pm_close);

  // The channels stop taking probes when pm_close rises, which the probe rule after pwr_req
  // counts as two cycles after the first edge that samples the request
  a_close_after_req :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm_phase_q == PhaseRun && !pm_req_s && $rose(pwr_req) ##1 pwr_req |-> !pm_close [*2] ##1 pm_close);

  a_ack_rise_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm_phase_q == PhaseEnter && pm_entering == '0 |=> pwr_ack);

  // DRAIN BEFORE ENTRY
  a_entry_drained :
  assert property (@(posedge clk) disable iff (!rst_n) |pm_go_sleep |-> pm_close && $past(
      pm_close
  ) && sp_idle && xp_idle && &ch_idle && !(|tr_busy) && $past(
      sp_idle && xp_idle && &ch_idle && !(|tr_busy)
  ));

  // The drain itself waits on the SoC taking its R and B beats; once idle, entry is prompt
  a_drain_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm_phase_q == PhaseDrain && pm_idle_seen_q && pm_all_idle |=> pm_phase_q == PhaseEnter);

  a_sleep_awake :
  assert property (@(posedge clk) disable iff (!rst_n)
    |pm_go_sleep |-> (pm_go_sleep & ~pm_awake_state) == '0);

  a_quiet_sleep :
  assert property (@(posedge clk) disable iff (!rst_n) pm_phase_q == PhaseSleep |-> pm_op_valid == '0);

  a_sleep_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (pm_go_sleep & ~rg_cs_en) == '0);

  // OP PORT
  // Under Verilator a name declared inside a generate loop shares its sampled value between the
  // iterations, so the terms that span a cycle are module-level vectors indexed by the channel.
  wire [NUM_CH-1:0] op_flight;
  wire [NUM_CH-1:0] op_finish;
  wire [NUM_CH-1:0] op_other;
  wire [NUM_CH-1:0] op_last_cs;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_op
    wire [OP_KIND_W-1:0] kind = pm_op_kind[ch*OP_KIND_W+:OP_KIND_W];
    wire [TMPL_IDX_W-1:0] tmpl = pm_op_tmpl[ch*TMPL_IDX_W+:TMPL_IDX_W];
    wire [CS_IDX_W-1:0] cs = CS_IDX_W'(ch * CS_PER_CH) + CS_IDX_W'(pm_op_cs[ch]);

    logic stall_q;
    logic [OP_KIND_W+TMPL_IDX_W:0] payload_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stall_q   <= 1'b0;
        payload_q <= '0;
      end else begin
        stall_q   <= pm_op_valid[ch] && !pm_op_ready[ch];
        payload_q <= {kind, tmpl, pm_op_cs[ch]};
      end
    end

    a_op_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      stall_q |-> pm_op_valid[ch] && {kind, tmpl, pm_op_cs[ch]} == payload_q);

    a_enter_ops :
    assert property (@(posedge clk) disable iff (!rst_n)
      pm_op_valid[ch] && pm_phase_q == PhaseEnter |-> kind == OP_REG);

    a_op_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      pm_op_valid[ch] |-> kind == OP_WAKE ||
        (kind == OP_REG && (tmpl == TMPL_DPD || tmpl == TMPL_HS)));

    a_sleep_op_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      pm_op_valid[ch] && kind == OP_REG |-> pm_block[cs] && pm_close &&
        state_of(
        pm_state, cs
    ) == PS_ENTER);

    a_wake_op_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      pm_op_valid[ch] && kind == OP_WAKE |-> pm_block[cs] && state_of(
        pm_state, cs
    ) == PS_WAKING);

    // One op at a time: after a handshake, no new valid until its done
    logic flight_q;
    int unsigned wait_q;
    int unsigned run_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flight_q <= 1'b0;
        wait_q <= '0;
        run_q <= '0;
      end else begin
        if (pm_op_valid[ch] && pm_op_ready[ch] && !pm_op_done[ch]) flight_q <= 1'b1;
        else if (pm_op_done[ch]) flight_q <= 1'b0;
        wait_q <= (pm_op_valid[ch] && !pm_op_ready[ch]) ? wait_q + 1 : '0;
        run_q  <= (flight_q && !pm_op_done[ch]) ? run_q + 1 : '0;
      end
    end

    assign op_flight[ch]  = flight_q;
    assign op_last_cs[ch] = payload_q[0];

    a_op_single :
    assert property (@(posedge clk) disable iff (!rst_n) flight_q |-> !pm_op_valid[ch]);

    a_op_prompt :
    assert property (@(posedge clk) disable iff (!rst_n)
      |pm_cs_op_req[2*ch+:CS_PER_CH] && !pm_op_valid[ch] && !op_flight[ch] |=>
        pm_op_valid[ch] || op_flight[ch]);

    a_op_ready_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q < OP_WAIT_MAX);

    a_op_done_bound :
    assert property (@(posedge clk) disable iff (!rst_n) run_q < OP_RUN_MAX);

    a_vf_turn :
    assert property (@(posedge clk) disable iff (!rst_n) !(pm_vf_req[2*ch] && pm_vf_req[2*ch+1]));

    // BACK TO BACK
    // The other CS's op follows in the cycle after the running one ends, and a waiting verify
    // starts in the cycle after the other CS's verify ends
    assign op_other[ch]  = !pm_op_cs[ch];
    assign op_finish[ch] = pm_op_done[ch] && (flight_q || (pm_op_valid[ch] && pm_op_ready[ch]));

    a_op_chain :
    assert property (@(posedge clk) disable iff (!rst_n)
      op_finish[ch] && pm_cs_op_req[2*ch+op_other[ch]] |=>
        pm_op_valid[ch] && pm_op_cs[ch] != op_last_cs[ch]);

    a_vf_prompt :
    assert property (@(posedge clk) disable iff (!rst_n)
      |pm_vf_want[2*ch+:CS_PER_CH] && !(|pm_vf_req[2*ch+:CS_PER_CH]) |=>
        |pm_vf_req[2*ch+:CS_PER_CH]);

    for (genvar side = 0; side < CS_PER_CH; side++) begin : g_side
      a_vf_handoff :
      assert property (@(posedge clk) disable iff (!rst_n)
        pm_vf_req[2*ch+side] && tr_vf_done[2*ch+side] && pm_vf_want[2*ch+1-side] |=>
          pm_vf_req[2*ch+1-side]);

      c_vf_handoff :
      cover property (@(posedge clk) disable iff (!rst_n)
        pm_vf_req[2*ch+side] && tr_vf_done[2*ch+side] && pm_vf_want[2*ch+1-side]);
    end

    c_op_chain :
    cover property (@(posedge clk) disable iff (!rst_n)
      op_finish[ch] && pm_cs_op_req[2*ch+op_other[ch]]);
  end

  // PER CS
  for (genvar cs = 0; cs < NUM_CS; cs++) begin : g_cs
    localparam int CH = cs / CS_PER_CH;
    wire [1:0] state = pm_state[cs*PWR_STATE_W+:PWR_STATE_W];
    wire op_here = pm_op_cs[CH] == 1'(cs % CS_PER_CH);
    wire [OP_KIND_W-1:0] kind = pm_op_kind[CH*OP_KIND_W+:OP_KIND_W];

    // Cycles since the end of the last wake pulse of this CS, from either source
    logic wake_op_q;
    logic timing_q;
    logic [SINCE_W-1:0] since_q;
    logic [WAKE_TIME_W-1:0] time_q;
    logic applied_q;
    int unsigned vf_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wake_op_q <= 1'b0;
        timing_q <= 1'b0;
        since_q <= '0;
        time_q <= '0;
        applied_q <= 1'b0;
        vf_q <= '0;
      end else begin
        if (pm_op_valid[CH] && pm_op_ready[CH] && op_here) wake_op_q <= (kind == OP_WAKE);
        if ((wake_op_q && pm_op_done[CH] && op_here) || pm_mnt_wake[cs]) begin
          timing_q <= 1'b1;
          since_q  <= 1;
          time_q   <= rg_cs_wake_time[cs*WAKE_TIME_W+:WAKE_TIME_W];
        end else begin
          if (!pm_block[cs]) timing_q <= 1'b0;
          if (!since_q[SINCE_W-1]) since_q <= since_q + 1'b1;
        end
        if (pm_apply[cs]) applied_q <= 1'b1;
        else if (pm_block[cs]) applied_q <= 1'b0;
        vf_q <= (pm_vf_req[cs] && !tr_vf_done[cs]) ? vf_q + 1 : '0;
      end
    end

    // The block covers every cycle of the wake time after the pulse, and ends right after it
    wire [SINCE_W-1:0] since_max = (time_q == '0) ? SINCE_W'(1) : {1'b0, time_q};

    a_wake_time_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      timing_q && !pm_block[cs] |-> since_q > {1'b0, time_q});

    a_wake_time_end :
    assert property (@(posedge clk) disable iff (!rst_n)
      timing_q && pm_block[cs] |-> since_q <= since_max);

    a_enter_blocked :
    assert property (@(posedge clk) disable iff (!rst_n) state == PS_ENTER |-> pm_block[cs]);

    // The previous state is kept here rather than taken with $past, so every simulator
    // compares the same two cycles
    logic [1:0] state_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) state_q <= PS_ASLEEP;
      else state_q <= state;
    end

    a_state_moves :
    assert property (@(posedge clk) disable iff (!rst_n)
      state == state_q || (state_q == PS_AWAKE && (state == PS_ENTER || state == PS_WAKING)) ||
        (state_q == PS_ENTER && state == PS_ASLEEP) ||
        (state_q == PS_ASLEEP && state == PS_WAKING) || (state_q == PS_WAKING && state == PS_AWAKE));

    a_apply_unblocked :
    assert property (@(posedge clk) disable iff (!rst_n)
      pm_apply[cs] |-> !pm_block[cs] && state == PS_WAKING);

    a_apply_once :
    assert property (@(posedge clk) disable iff (!rst_n) pm_apply[cs] |=> !pm_apply[cs]);

    a_verify_after_apply :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        pm_vf_req[cs]
    ) |-> applied_q && !pm_block[cs] && state == PS_WAKING);

    // The verify reads the codes only once the tracker has moved them by the whole offset,
    // or once the wait has run to its bound
    logic offset_in_q;
    int unsigned settle_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offset_in_q <= 1'b0;
        settle_q <= '0;
      end else if (pm_apply[cs]) begin
        offset_in_q <= 1'b0;
        settle_q <= 1;
      end else if (settle_q != 0) begin
        if (dt_applied[cs]) offset_in_q <= 1'b1;
        if (settle_q < APPLY_WAIT_LIMIT + 2) settle_q <= settle_q + 1;
      end
    end

    a_verify_after_offset :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        pm_vf_req[cs]
    ) |-> offset_in_q || settle_q > APPLY_WAIT_LIMIT);

    a_apply_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      state == PS_WAKING && !pm_block[cs] && !pm_apply[cs] && !pm_vf_want[cs] && !pm_vf_req[cs]
        |-> settle_q != 0 && settle_q <= APPLY_WAIT_LIMIT);

    c_verify_waits_offset :
    cover property (@(posedge clk) disable iff (!rst_n)
      $rose(pm_vf_req[cs]) && offset_in_q && settle_q > 8);

    a_verify_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      pm_vf_req[cs] && !tr_vf_done[cs] |=> pm_vf_req[cs]);

    a_verify_bound :
    assert property (@(posedge clk) disable iff (!rst_n) vf_q < VF_RUN_MAX);

    a_wake_done_awake :
    assert property (@(posedge clk) disable iff (!rst_n)
      pm_wake_done[cs] |-> cm_wake_req[cs] && state == PS_AWAKE);

    // ENABLE WITH VALID CODES
    // A commit request keeps its verify flag. With the flag set it is answered after a
    // verify, and without it after none
    logic enable_q;
    logic check_q;
    logic checked_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q  <= 1'b0;
        check_q   <= 1'b0;
        checked_q <= 1'b0;
      end else begin
        enable_q <= cm_wake_req[cs];
        check_q  <= cm_wake_verify[cs];
        if (!cm_wake_req[cs]) checked_q <= 1'b0;
        else if (pm_vf_req[cs] && tr_vf_done[cs]) checked_q <= 1'b1;
      end
    end

    a_wake_verify_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      cm_wake_req[cs] && enable_q |-> cm_wake_verify[cs] == check_q);

    a_wake_done_verified :
    assert property (@(posedge clk) disable iff (!rst_n)
      pm_wake_done[cs] |-> checked_q == cm_wake_verify[cs]);

    c_enable_verified :
    cover property (@(posedge clk) disable iff (!rst_n) pm_wake_done[cs] && cm_wake_verify[cs]);

    a_mnt_wake_unblocked :
    assert property (@(posedge clk) disable iff (!rst_n)
      pm_mnt_wake[cs] |-> !pm_block[cs] || state == PS_WAKING);

    // A disabled CS may still be in the wake time of an MNT pulse, which runs outside the
    // handshake
    a_ack_fall_awake :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        pwr_ack
    ) |-> state != PS_ENTER && (!rg_cs_en[cs] || (state != PS_WAKING && !pm_block[cs])));

    a_ack_rise_asleep :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        pwr_ack
    ) |-> state != PS_ENTER && (!rg_cs_en[cs] || state == PS_ASLEEP));

    // Blocked from the start of the entry to the end of the wake pulse, the wake time
    // following under a_wake_time_full
    logic sleep_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) sleep_q <= 1'b0;
      else if (pm_go_sleep[cs]) sleep_q <= 1'b1;
      else if (wake_op_q && pm_op_done[CH] && op_here) sleep_q <= 1'b0;
    end

    a_sleep_blocked :
    assert property (@(posedge clk) disable iff (!rst_n) sleep_q |-> pm_block[cs]);

    c_vf_waits_turn :
    cover property (@(posedge clk) disable iff (!rst_n) pm_vf_want[cs] && |pm_vf_req);
  end

  // COVERAGE OF THE CROSSINGS
  c_req_falls_before_ack :
  cover property (@(posedge clk) disable iff (!rst_n) pm_close && !pwr_ack && !pm_req_s);

  c_req_rises_before_ack_falls :
  cover property (@(posedge clk) disable iff (!rst_n) pm_phase_q == PhaseExit && pm_req_s);

  c_enable_wake :
  cover property (@(posedge clk) disable iff (!rst_n) |pm_wake_done);

  c_mnt_wake :
  cover property (@(posedge clk) disable iff (!rst_n) |pm_mnt_wake);

endmodule

bind els_pwr els_pwr_chk u_chk (.*);
